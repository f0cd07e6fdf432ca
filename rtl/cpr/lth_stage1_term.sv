// Stage-1 term of one symbol, w * exp(j * 4 * (a - nco)), from cycle 1 to cycle 11.
// The top bits of the fourth-harmonic angle select a point of a 256-point
// table, and we turn that point by the remaining angle bits to first order, so
// the term angle resolves a fraction of an output LSB. The weight product is
// rounded to the term width.
module lth_stage1_term #(
    // Only the angle modulo a quarter turn matters after the x4
    localparam int NCO_W = lth_pkg::ANGLE_W - 2
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            in_valid,    // cycle 1
    input  lth_pkg::lth_sym_t                                               in_sym,      // cycle 1
    input  logic              [           NCO_W-1:0]                        in_nco,      // cycle 8
    input  logic              [                 2:0]                        in_rshift,   // cycle 8
    input  logic              [lth_pkg::WEIGHTS-1:0][lth_pkg::WEIGHT_W-1:0] in_weights,  // cycle 8
    output logic signed       [lth_pkg::TERM1_W-1:0]                        out_re,      // cycle 11
    output logic signed       [lth_pkg::TERM1_W-1:0]                        out_im
);

  import lth_pkg::*;

  localparam int MAG_W = SYM_W + S1_POLAR_GUARD + 2;
  localparam int RADIUS_FRAC = S1_POLAR_GUARD;
  localparam int REMAINDER_W = NCO_W - TRIG_INDEX_W;

  // Remainder in radians, d = (e * 201 + 2**9) >>> 10
  localparam int STEP_PRODUCT_W = REMAINDER_W + 8;
  localparam int STEP_SHIFT = 10;
  localparam logic signed [STEP_PRODUCT_W-1:0] PI_64 = STEP_PRODUCT_W'(201);
  localparam logic signed [STEP_PRODUCT_W-1:0] STEP_ROUND = STEP_PRODUCT_W'(1) <<< (STEP_SHIFT - 1);

  // Corrected table point, (t * 2**17 -/+ t' * d + 2**16) >>> 17
  localparam int FINE_SHIFT = 17;
  localparam int FINE_PRODUCT_W = TRIG_W + FINE_SHIFT + 1;
  localparam logic signed [FINE_PRODUCT_W-1:0] FINE_ROUND = FINE_PRODUCT_W'(1) <<< (FINE_SHIFT - 1);

  // Term, (w * C + 2) >>> 2
  localparam int TERM_SHIFT = 2;
  localparam int TERM_PRODUCT_W = WEIGHT_W + TRIG_W;
  localparam logic signed [TERM_PRODUCT_W-1:0] TERM_ROUND = TERM_PRODUCT_W'(1) <<< (TERM_SHIFT - 1);

  logic polar_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the x4 drops the top two angle bits
  logic [ANGLE_W-1:0] polar_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [MAG_W-1:0] polar_mag;

  logic [NCO_W-1:0] angle;
  logic [TRIG_INDEX_W-1:0] index;
  logic signed [REMAINDER_W-1:0] remainder;
  /* verilator lint_off UNUSEDSIGNAL */  // d keeps the bits above the rounding
  logic signed [STEP_PRODUCT_W-1:0] step_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAG_W-1:0] radius;
  logic [MAG_W-1:0] radius_scaled;
  logic [WEIGHT_IDX_W-1:0] weight_index;
  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;

  logic valid_s9;
  logic valid_s10;
  logic signed [TRIG_W-1:0] cos_s9;
  logic signed [TRIG_W-1:0] sin_s9;
  logic signed [TRIG_STEP_W-1:0] step_s9;
  logic signed [WEIGHT_W-1:0] weight_s9;

  /* verilator lint_off UNUSEDSIGNAL */  // the corrected point fits TRIG_W above the rounding
  logic signed [FINE_PRODUCT_W-1:0] fine_re;
  logic signed [FINE_PRODUCT_W-1:0] fine_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [TRIG_W-1:0] fine_re_s10;
  logic signed [TRIG_W-1:0] fine_im_s10;
  logic signed [WEIGHT_W-1:0] weight_s10;

  /* verilator lint_off UNUSEDSIGNAL */  // the term fits TERM1_W above the rounding
  logic signed [TERM_PRODUCT_W-1:0] term_re;
  logic signed [TERM_PRODUCT_W-1:0] term_im;
  /* verilator lint_on UNUSEDSIGNAL */

  // Polar form
  lth_cordic_vector #(
      .IN_W        (SYM_W),
      .ITER        (S1_POLAR_ITER),
      .GUARD       (S1_POLAR_GUARD),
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

  // NCO removal and x4. The lane NCO carries minus half a table step, so the
  // index is rounded and the remainder is centred on the table point.
  assign angle = polar_angle[NCO_W-1:0] - in_nco;
  assign index = angle[NCO_W-1-:TRIG_INDEX_W];
  assign remainder = {~angle[REMAINDER_W-1], angle[REMAINDER_W-2:0]};

  // Remainder in radians
  assign step_product = STEP_PRODUCT_W'(remainder) * PI_64 + STEP_ROUND;

  // Radius index and weight
  assign radius = polar_mag;
  assign radius_scaled = radius >> ({1'b0, in_rshift} + 4'(RADIUS_FRAC));
  assign weight_index = (|radius_scaled[MAG_W-1:WEIGHT_IDX_W]) ? '1 :
      radius_scaled[WEIGHT_IDX_W-1:0];

  lth_trig_rom u_trig (
      .in_index(index),
      .out_cos (cos_value),
      .out_sin (sin_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
    end else begin
      valid_s9  <= polar_valid;
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (polar_valid) begin
      cos_s9    <= cos_value;
      sin_s9    <= sin_value;
      step_s9   <= step_product[STEP_SHIFT+:TRIG_STEP_W];
      weight_s9 <= in_weights[weight_index];
    end
  end

  // First-order turn of the table point by d * 2**-17 radians
  assign fine_re = (FINE_PRODUCT_W'(cos_s9) <<< FINE_SHIFT) -
      FINE_PRODUCT_W'(sin_s9) * FINE_PRODUCT_W'(step_s9) + FINE_ROUND;
  assign fine_im = (FINE_PRODUCT_W'(sin_s9) <<< FINE_SHIFT) +
      FINE_PRODUCT_W'(cos_s9) * FINE_PRODUCT_W'(step_s9) + FINE_ROUND;

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      fine_re_s10 <= fine_re[FINE_SHIFT+:TRIG_W];
      fine_im_s10 <= fine_im[FINE_SHIFT+:TRIG_W];
      weight_s10  <= weight_s9;
    end
  end

  // Weight products
  assign term_re = TERM_PRODUCT_W'(weight_s10) * TERM_PRODUCT_W'(fine_re_s10) + TERM_ROUND;
  assign term_im = TERM_PRODUCT_W'(weight_s10) * TERM_PRODUCT_W'(fine_im_s10) + TERM_ROUND;

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      out_re <= term_re[TERM_SHIFT+:TERM1_W];
      out_im <= term_im[TERM_SHIFT+:TERM1_W];
    end
  end

endmodule
