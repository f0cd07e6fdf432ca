// Cross-capable slicer of one lane between registers
module lth_lane_slicer (
    input  logic                           clk,
    input  logic signed       [15:0]       in_re,
    input  logic signed       [15:0]       in_im,
    input  logic              [ 4:0][19:0] in_threshold,
    input  lth_pkg::lth_mod_e              in_mod,
    output lth_pkg::lth_dec_t              out_dec
);

  logic signed       [15:0]       re_q;
  logic signed       [15:0]       im_q;
  logic              [ 4:0][19:0] threshold_q;
  lth_pkg::lth_mod_e              mod_q;
  lth_pkg::lth_dec_t              dec;

  always_ff @(posedge clk) begin
    re_q        <= in_re;
    im_q        <= in_im;
    threshold_q <= in_threshold;
    mod_q       <= in_mod;
    out_dec     <= dec;
  end

  lth_slicer #(
      .HAS_CROSS(1'b1),
      .IN_W     (16),
      .TH_W     (20)
  ) u_slicer (
      .in_re       (re_q),
      .in_im       (im_q),
      .in_threshold(threshold_q),
      .in_mod      (mod_q),
      .out_dec     (dec)
  );

endmodule
