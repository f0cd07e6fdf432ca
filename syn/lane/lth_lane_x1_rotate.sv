// Stage-2 rotation by theta1 of one lane between registers
module lth_lane_x1_rotate (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic signed [ 0:0][15:0] in_re,
    input  logic signed [ 0:0][15:0] in_im,
    input  logic        [23:0]       in_angle,
    output logic                     out_valid,
    output logic signed [ 0:0][15:0] out_re,
    output logic signed [ 0:0][15:0] out_im
);

  logic                     valid_q;
  logic signed [ 0:0][15:0] re_q;
  logic signed [ 0:0][15:0] im_q;
  logic        [23:0]       angle_q;

  always_ff @(posedge clk) begin
    valid_q <= in_valid;
    re_q    <= in_re;
    im_q    <= in_im;
    angle_q <= in_angle;
  end

  lth_cordic_rotate #(
      .IN_W         (16),
      .OUT_W        (16),
      .ITER         (12),
      .GUARD        (2),
      .FOLD         (1'b0),
      .STAGE_ITER   (2),
      .ROUND_SHIFT  (2),
      .VECTORS      (1),
      .ANGLE_NEGATED(1'b1)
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
