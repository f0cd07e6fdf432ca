// Paired vectoring and rotation CORDIC of one lane between registers
module lth_lane_paired (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic signed [16:0] in_vec_re,
    input  logic signed [16:0] in_vec_im,
    input  logic signed [15:0] in_rot_re,
    input  logic signed [15:0] in_rot_im,
    output logic               out_valid,
    output logic        [23:0] out_angle,
    output logic signed [15:0] out_rot_re,
    output logic signed [15:0] out_rot_im
);

  logic               valid_q;
  logic signed [16:0] vec_re_q;
  logic signed [16:0] vec_im_q;
  logic signed [15:0] rot_re_q;
  logic signed [15:0] rot_im_q;

  always_ff @(posedge clk) begin
    valid_q  <= in_valid;
    vec_re_q <= in_vec_re;
    vec_im_q <= in_vec_im;
    rot_re_q <= in_rot_re;
    rot_im_q <= in_rot_im;
  end

  lth_cordic_paired #(
      .VEC_W     (17),
      .ROT_W     (16),
      .OUT_W     (16),
      .ITER      (15),
      .VEC_GUARD (3),
      .ROT_GUARD (2),
      .STAGE_ITER(2)
  ) u_cordic (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_q),
      .in_vec_re (vec_re_q),
      .in_vec_im (vec_im_q),
      .in_rot_re (rot_re_q),
      .in_rot_im (rot_im_q),
      .out_valid (out_valid),
      .out_angle (out_angle),
      .out_rot_re(out_rot_re),
      .out_rot_im(out_rot_im)
  );

endmodule
