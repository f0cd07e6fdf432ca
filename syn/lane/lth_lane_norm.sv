// Registered normalization slice for the one-lane timing check
module lth_lane_norm (
    input  logic               clk,
    input  logic signed [27:0] in_re,
    input  logic signed [27:0] in_im,
    output logic signed [16:0] out_re,
    output logic signed [16:0] out_im
);

  logic signed [27:0] in_re_q;
  logic signed [27:0] in_im_q;
  logic signed [16:0] norm_re;
  logic signed [16:0] norm_im;

  always_ff @(posedge clk) begin
    in_re_q <= in_re;
    in_im_q <= in_im;
    out_re  <= norm_re;
    out_im  <= norm_im;
  end

  lth_norm #(
      .IN_W(28),
      .SB  (16)
  ) u_norm (
      .in_re (in_re_q),
      .in_im (in_im_q),
      .out_re(norm_re),
      .out_im(norm_im)
  );

endmodule
