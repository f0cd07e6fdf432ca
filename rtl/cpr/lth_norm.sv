// Block normalization of a vector: shifts both components by one amount so
// that the larger one has exactly SB magnitude bits. Only the direction of the
// result is used downstream.
module lth_norm #(
    parameter int IN_W = 27,
    parameter int SB   = 14
) (
    input  logic signed [IN_W-1:0] in_re,
    input  logic signed [IN_W-1:0] in_im,
    output logic signed [  SB:0]   out_re,
    output logic signed [  SB:0]   out_im
);

  localparam int WIDE_W = (IN_W > SB + 1) ? IN_W + SB + 1 : 2 * (SB + 1);
  localparam int COUNT_W = $clog2(WIDE_W + 1) + 1;

  logic [IN_W-1:0] mag_re;
  logic [IN_W-1:0] mag_im;
  logic [IN_W-1:0] mag_any;
  logic [COUNT_W-1:0] bits;
  logic signed [WIDE_W-1:0] wide_re;
  logic signed [WIDE_W-1:0] wide_im;

  // Magnitude bits of a two's complement value, sb(v)
  assign mag_re  = in_re[IN_W-1] ? ~in_re : in_re;
  assign mag_im  = in_im[IN_W-1] ? ~in_im : in_im;
  assign mag_any = mag_re | mag_im;

  always_comb begin
    bits = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (mag_any[b]) begin
        bits = COUNT_W'(b + 1);
      end
    end
  end

  // Left shift below SB bits, arithmetic right shift above
  always_comb begin
    wide_re = WIDE_W'(in_re);
    wide_im = WIDE_W'(in_im);
    if (bits > COUNT_W'(SB)) begin
      wide_re = wide_re >>> (bits - COUNT_W'(SB));
      wide_im = wide_im >>> (bits - COUNT_W'(SB));
    end else begin
      wide_re = wide_re <<< (COUNT_W'(SB) - bits);
      wide_im = wide_im <<< (COUNT_W'(SB) - bits);
    end
  end

  assign out_re = wide_re[SB:0];
  assign out_im = wide_im[SB:0];

endmodule
