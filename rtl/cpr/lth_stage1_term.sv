// Stage-1 term of one symbol, w * exp(j * 4 * (a - nco)), from cycle 1 to cycle 11
module lth_stage1_term #(
    // Only the angle modulo a quarter turn matters after the x4
    localparam int NCO_W = lth_pkg::ANGLE_W - 2
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            in_valid,    // cycle 1
    input  lth_pkg::lth_sym_t                                               in_sym,      // cycle 1
    input  logic              [           NCO_W-1:0]                        in_nco,      // cycle 7
    input  logic              [                 2:0]                        in_rshift,   // cycle 8
    input  logic              [lth_pkg::WEIGHTS-1:0][lth_pkg::WEIGHT_W-1:0] in_weights,  // cycle 8
    output logic signed       [lth_pkg::TERM1_W-1:0]                        out_re,      // cycle 11
    output logic signed       [lth_pkg::TERM1_W-1:0]                        out_im
);

  import lth_pkg::*;

  localparam int INDEX_W = 10;
  localparam int POLAR_GUARD = 4;
  localparam int MAG_W = SYM_W + POLAR_GUARD + 2;
  localparam int RADIUS_FRAC = 4;

  logic polar_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the x4 drops the top two angle bits
  logic [ANGLE_W-1:0] polar_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [MAG_W-1:0] polar_mag;
  logic [INDEX_W-1:0] index;

  logic valid_s8;
  logic valid_s9;
  logic valid_s10;
  logic [INDEX_W-1:0] index_s8;
  logic [MAG_W-1:0] radius_s8;
  logic [MAG_W-1:0] radius_scaled;
  logic [WEIGHT_IDX_W-1:0] weight_index;
  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;
  logic signed [TRIG_W-1:0] cos_s9;
  logic signed [TRIG_W-1:0] sin_s9;
  logic signed [WEIGHT_W-1:0] weight_s9;
  logic signed [TERM1_W-1:0] term_re_s10;
  logic signed [TERM1_W-1:0] term_im_s10;

  // Polar form
  lth_cordic_vector #(
      .IN_W        (SYM_W),
      .ITER        (S1_POLAR_ITER),
      .GUARD       (POLAR_GUARD),
      .STAGE_ITER  (2),
      .ZERO_RULE   (1'b1),
      .ANGLE_OFFSET(0)
  ) u_polar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_re    (in_sym.re),
      .in_im    (in_sym.im),
      .out_valid(polar_valid),
      .out_angle(polar_angle),
      .out_mag  (polar_mag)
  );

  // NCO removal, x4 and table index
  assign index = INDEX_W'((polar_angle[NCO_W-1:0] - in_nco) >> (NCO_W - INDEX_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
    end else begin
      valid_s8  <= polar_valid;
      valid_s9  <= valid_s8;
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (polar_valid) begin
      index_s8  <= index;
      radius_s8 <= polar_mag;
    end
  end

  // Radius index and weight
  assign radius_scaled = radius_s8 >> ({1'b0, in_rshift} + 4'(RADIUS_FRAC));
  assign weight_index = (|radius_scaled[MAG_W-1:WEIGHT_IDX_W]) ? '1 :
      radius_scaled[WEIGHT_IDX_W-1:0];

  lth_trig_rom u_trig (
      .in_index(index_s8),
      .out_cos (cos_value),
      .out_sin (sin_value)
  );

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      cos_s9    <= cos_value;
      sin_s9    <= sin_value;
      weight_s9 <= in_weights[weight_index];
    end
  end

  // Weight products
  always_ff @(posedge clk) begin
    if (valid_s9) begin
      term_re_s10 <= weight_s9 * cos_s9;
      term_im_s10 <= weight_s9 * sin_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      out_re <= term_re_s10;
      out_im <= term_im_s10;
    end
  end

endmodule
