// Radix-2 butterfly of one transform column, with its twiddle as a constant.
// A general butterfly takes two cycles. The forward one adds and subtracts,
// then multiplies the difference by the twiddle, and the inverse one
// multiplies first and adds after. A fast butterfly, whose twiddle is 1 or
// a quarter turn, does everything in one cycle.
module lth_eq_fft_butterfly
  import lth_eq_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter bit FAST = 1'b0,
    parameter bit HALVE = 1'b0,
    parameter lth_eq_tw_t TWIDDLE = '{re: 18'sd65536, im: 18'sd0}
) (
    input  logic         clk,
    input  logic         in_valid,
    input  logic         mid_valid,
    input  lth_eq_cplx_t in_a,
    input  lth_eq_cplx_t in_b,
    output lth_eq_cplx_t out_a,
    output lth_eq_cplx_t out_b
);

  localparam int WIDE_W = 42;
  localparam int SUM_W = FFT_W + 1;
  localparam int SCALE = HALVE ? 1 : 0;

  // Inverse products keep their bits from TW_FRAC - 1 up, and a sticky bit below
  localparam int PRODUCT_W = FFT_W + TW_W + 1;
  localparam int HIGH_W = PRODUCT_W - (TW_FRAC - 1);

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct packed {
    wide_t re;
    wide_t im;
  } wide_cplx_t;

  localparam wide_t TW_RE = WIDE_W'(TWIDDLE.re);
  localparam wide_t TW_IM = WIDE_W'(TWIDDLE.im);
  localparam wide_t FFT_MAX = WIDE_W'((1 << (FFT_W - 1)) - 1);
  localparam wide_t FFT_MIN = -WIDE_W'(1 << (FFT_W - 1));

  function automatic wide_t round_shift(wide_t value, int shift);
    wide_t result;

    if (shift == 0) begin
      result = value;
    end else begin
      result = (value + (wide_t'(1) <<< (shift - 1))) >>> shift;
    end
    return result;
  endfunction

  function automatic logic signed [FFT_W-1:0] saturate(wide_t value);
    logic signed [FFT_W-1:0] result;

    if (value > FFT_MAX) begin
      result = FFT_MAX[FFT_W-1:0];
    end else if (value < FFT_MIN) begin
      result = FFT_MIN[FFT_W-1:0];
    end else begin
      result = value[FFT_W-1:0];
    end
    return result;
  endfunction

  function automatic lth_eq_cplx_t round_saturate(wide_cplx_t value, int shift);
    lth_eq_cplx_t result;

    result.re = saturate(round_shift(value.re, shift));
    result.im = saturate(round_shift(value.im, shift));
    return result;
  endfunction

  function automatic wide_cplx_t widen(lth_eq_cplx_t value);
    wide_cplx_t result;

    result.re = WIDE_W'(value.re);
    result.im = WIDE_W'(value.im);
    return result;
  endfunction

  function automatic wide_cplx_t add(wide_cplx_t left, wide_cplx_t right);
    wide_cplx_t result;

    result.re = left.re + right.re;
    result.im = left.im + right.im;
    return result;
  endfunction

  function automatic wide_cplx_t subtract(wide_cplx_t left, wide_cplx_t right);
    wide_cplx_t result;

    result.re = left.re - right.re;
    result.im = left.im - right.im;
    return result;
  endfunction

  function automatic wide_cplx_t unity_product(wide_cplx_t value);
    wide_cplx_t result;

    result.re = value.re <<< TW_FRAC;
    result.im = value.im <<< TW_FRAC;
    return result;
  endfunction

  // Product with the constant twiddle, conjugated in the inverse
  function automatic wide_cplx_t twiddle_product(wide_cplx_t value);
    wide_cplx_t result;

    if (INVERSE) begin
      result.re = value.re * TW_RE + value.im * TW_IM;
      result.im = value.im * TW_RE - value.re * TW_IM;
    end else begin
      result.re = value.re * TW_RE - value.im * TW_IM;
      result.im = value.im * TW_RE + value.re * TW_IM;
    end
    return result;
  endfunction

  // The general multiplies read their operand as offset binary, its sign bit
  // inverted, and take the offset back in a constant. No row of a constant
  // product then repeats the sign bit, which would load that one flop with
  // hundreds of gates.
  function automatic wide_cplx_t offset_binary(wide_cplx_t value, int width);
    wide_cplx_t result;

    result.re = value.re ^ (wide_t'(1) <<< (width - 1));
    result.im = value.im ^ (wide_t'(1) <<< (width - 1));
    result.re = result.re & ((wide_t'(1) <<< width) - 1);
    result.im = result.im & ((wide_t'(1) <<< width) - 1);
    return result;
  endfunction

  function automatic wide_cplx_t offset_product(wide_cplx_t value, int width);
    wide_cplx_t offset;

    offset.re = wide_t'(1) <<< (width - 1);
    offset.im = offset.re;
    return subtract(twiddle_product(offset_binary(value, width)), twiddle_product(offset));
  endfunction

  if (FAST) begin : g_fast
    if (!(TWIDDLE.re == 18'sd65536 && TWIDDLE.im == 18'sd0) &&
        !(TWIDDLE.re == 18'sd0 && TWIDDLE.im == -18'sd65536)) begin : g_twiddle_check
      $error("lth_eq_fft_butterfly: a one-cycle butterfly takes only the twiddles 1 and -j");
    end

    wide_cplx_t top;
    wide_cplx_t bottom;
    logic unused_mid_valid;

    assign unused_mid_valid = mid_valid;

    // The constant product reduces to wiring and a negation
    always_comb begin
      if (INVERSE) begin
        top = add(unity_product(widen(in_a)), twiddle_product(widen(in_b)));
        bottom = subtract(unity_product(widen(in_a)), twiddle_product(widen(in_b)));
      end else begin
        top = add(widen(in_a), widen(in_b));
        bottom = twiddle_product(subtract(widen(in_a), widen(in_b)));
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid) begin
        out_a <= round_saturate(top, INVERSE ? TW_FRAC + SCALE : SCALE);
        out_b <= round_saturate(bottom, TW_FRAC + SCALE);
      end
    end

  end else if (!INVERSE) begin : g_forward

    // Sum and difference
    logic signed [SUM_W-1:0] sum_re_q;
    logic signed [SUM_W-1:0] sum_im_q;
    logic signed [SUM_W-1:0] diff_re_q;
    logic signed [SUM_W-1:0] diff_im_q;

    always_ff @(posedge clk) begin
      if (in_valid) begin
        sum_re_q  <= SUM_W'(in_a.re) + SUM_W'(in_b.re);
        sum_im_q  <= SUM_W'(in_a.im) + SUM_W'(in_b.im);
        diff_re_q <= SUM_W'(in_a.re) - SUM_W'(in_b.re);
        diff_im_q <= SUM_W'(in_a.im) - SUM_W'(in_b.im);
      end
    end

    // Twiddle product, rounding and saturation, with the offset and the
    // rounding folded into one constant
    localparam wide_t ROUND = wide_t'(1) <<< (TW_FRAC + SCALE - 1);
    localparam wide_t OFFSET = wide_t'(1) <<< (SUM_W - 1);
    localparam wide_t BIAS_RE = ROUND - OFFSET * (TW_RE - TW_IM);
    localparam wide_t BIAS_IM = ROUND - OFFSET * (TW_RE + TW_IM);

    wide_cplx_t sum_wide;
    wide_cplx_t diff_wide;
    wide_cplx_t product;

    assign sum_wide.re  = WIDE_W'(sum_re_q);
    assign sum_wide.im  = WIDE_W'(sum_im_q);
    assign diff_wide.re = WIDE_W'(diff_re_q);
    assign diff_wide.im = WIDE_W'(diff_im_q);
    assign product      = twiddle_product(offset_binary(diff_wide, SUM_W));

    always_ff @(posedge clk) begin
      if (mid_valid) begin
        out_a <= round_saturate(sum_wide, SCALE);
        out_b <= {
          saturate((product.re + BIAS_RE) >>> (TW_FRAC + SCALE)),
          saturate((product.im + BIAS_IM) >>> (TW_FRAC + SCALE))
        };
      end
    end

  end else begin : g_inverse

    // Twiddle product of b, cut down to the bits the rounding needs
    wide_cplx_t product;
    logic signed [FFT_W-1:0] a_re_q;
    logic signed [FFT_W-1:0] a_im_q;
    logic signed [HIGH_W-1:0] high_re_q;
    logic signed [HIGH_W-1:0] high_im_q;
    logic sticky_re_q;
    logic sticky_im_q;

    assign product = offset_product(widen(in_b), FFT_W);

    always_ff @(posedge clk) begin
      if (in_valid) begin
        a_re_q      <= in_a.re;
        a_im_q      <= in_a.im;
        high_re_q   <= product.re[PRODUCT_W-1:TW_FRAC-1];
        high_im_q   <= product.im[PRODUCT_W-1:TW_FRAC-1];
        sticky_re_q <= |product.re[TW_FRAC-2:0];
        sticky_im_q <= |product.im[TW_FRAC-2:0];
      end
    end

    // Sum and difference at one bit below the output LSB. The difference
    // takes one more off when the dropped product bits were not all zero, so
    // that both outputs round exactly as the full-width sum would.
    wide_cplx_t top;
    wide_cplx_t bottom;
    wide_t round_bit;

    assign round_bit = wide_t'(1) <<< SCALE;

    always_comb begin
      top.re = (WIDE_W'(a_re_q) <<< 1) + WIDE_W'(high_re_q) + round_bit;
      top.im = (WIDE_W'(a_im_q) <<< 1) + WIDE_W'(high_im_q) + round_bit;
      bottom.re = (WIDE_W'(a_re_q) <<< 1) - WIDE_W'(high_re_q) - WIDE_W'(sticky_re_q) + round_bit;
      bottom.im = (WIDE_W'(a_im_q) <<< 1) - WIDE_W'(high_im_q) - WIDE_W'(sticky_im_q) + round_bit;
    end

    always_ff @(posedge clk) begin
      if (mid_valid) begin
        out_a <= {saturate(top.re >>> (1 + SCALE)), saturate(top.im >>> (1 + SCALE))};
        out_b <= {saturate(bottom.re >>> (1 + SCALE)), saturate(bottom.im >>> (1 + SCALE))};
      end
    end
  end

endmodule
