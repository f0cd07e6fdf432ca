// Stage-2 NCO rotation of one lane (both polarizations) between registers
module lth_lane_nco_rotate (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic signed [ 1:0][ 9:0] in_re,
    input  logic signed [ 1:0][ 9:0] in_im,
    input  logic        [23:0]       in_angle,
    output logic                     out_valid,
    output logic signed [ 1:0][15:0] out_re,
    output logic signed [ 1:0][15:0] out_im
);

  logic                    valid_q;
  logic signed [ 1:0][9:0] re_q;
  logic signed [ 1:0][9:0] im_q;
  logic        [23:0]      angle_q;

  always_ff @(posedge clk) begin
    valid_q <= in_valid;
    re_q    <= in_re;
    im_q    <= in_im;
    angle_q <= in_angle;
  end

  lth_cordic_rotate #(
      .IN_W       (10),
      .OUT_W      (16),
      .ITER       (16),
      .GUARD      (10),
      .FOLD       (1'b1),
      .STAGE_ITER (1),
      .ROUND_SHIFT(6),
      .VECTORS    (2)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q),
      .in_re    (re_q),
      .in_im    (im_q),
      .in_angle (angle_q),
      .out_valid(out_valid),
      .out_re   (out_re),
      .out_im   (out_im)
  );

endmodule
