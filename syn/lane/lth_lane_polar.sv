// Stage-1 polar CORDIC of one lane between registers
module lth_lane_polar (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic signed [ 9:0] in_re,
    input  logic signed [ 9:0] in_im,
    output logic               out_valid,
    output logic        [23:0] out_angle,
    output logic signed [19:0] out_mag
);

  logic              valid_q;
  logic signed [9:0] re_q;
  logic signed [9:0] im_q;

  always_ff @(posedge clk) begin
    valid_q <= in_valid;
    re_q    <= in_re;
    im_q    <= in_im;
  end

  lth_cordic_vector #(
      .IN_W        (10),
      .ITER        (14),
      .GUARD       (8),
      .STAGE_ITER  (2),
      .ZERO_RULE   (1'b1),
      .ANGLE_OFFSET(0)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q),
      .in_re    (re_q),
      .in_im    (im_q),
      .out_valid(out_valid),
      .out_angle(out_angle),
      .out_mag  (out_mag)
  );

endmodule
