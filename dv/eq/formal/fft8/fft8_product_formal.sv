// Formal harness: the twiddle products of the last inverse column at M = 8
module fft8_product_formal
  import lth_eq_pkg::*;
#(
    parameter int PART = 0,
    localparam int N = 16,
    localparam int POINTS = N / 2,
    localparam int COLUMN = 2,
    localparam int HALF_SPAN = 1 << COLUMN
) (
    input logic                      clk,
    input logic                      rst_n,
    input lth_eq_cplx_t [POINTS-1:0] in_data
);

  localparam int PART_SUM = 0;
  localparam int PART_SINGLE = 1;
  localparam int PART_WHOLE = 2;

  typedef logic signed [63:0] value_t;

  typedef struct packed {
    value_t re;
    value_t im;
  } wide_t;

  typedef logic signed [41:0] product_t;

  typedef struct packed {
    product_t re;
    product_t im;
  } product_cplx_t;

  // TW(m) from cos and sin, halves away from zero
  function automatic value_t round_away(real value);
    return (value < 0.0) ? -value_t'($rtoi(-value + 0.5)) : value_t'($rtoi(value + 0.5));
  endfunction

  function automatic wide_t twiddle(int m);
    wide_t result;
    real angle;

    angle = 2.0 * 3.14159265358979323846 * real'(m) / real'(N);
    result.re = round_away(65536.0 * $cos(angle));
    result.im = round_away(-65536.0 * $sin(angle));
    return result;
  endfunction

  // Reference product b conj(TW), exact in 42 bits because |b conj(TW)| < 2**37
  function automatic product_cplx_t reference(lth_eq_cplx_t b, wide_t tw);
    wide_t result;

    result.re = value_t'(b.re) * tw.re + value_t'(b.im) * tw.im;
    result.im = value_t'(b.im) * tw.re - value_t'(b.re) * tw.im;
    return {result.re[41:0], result.im[41:0]};
  endfunction

  // Four copies of the column. Copy 0 takes the free input, copy 1 the same
  // with the imaginary part of every bottom input cleared, copy 2 with the
  // real part cleared and copy 3 with both.
  localparam int COPIES = 4;

  lth_eq_cplx_t [COPIES-1:0][POINTS-1:0] copy_data;

  always_comb begin
    copy_data = {COPIES{in_data}};
    for (int j = 0; j < HALF_SPAN; j++) begin
      copy_data[1][j+HALF_SPAN].im = '0;
      copy_data[2][j+HALF_SPAN].re = '0;
      copy_data[3][j+HALF_SPAN] = '0;
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic                      out_valid;
    logic                      out_mark;
    lth_eq_cplx_t [POINTS-1:0] out_data;

    lth_eq_fft_column #(
        .POINTS (POINTS),
        .INVERSE(1'b1),
        .COLUMN (COLUMN),
        .HALVE  (1'b1)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (1'b0),
        .in_mark  (1'b0),
        .in_data  (copy_data[copy]),
        .out_valid(out_valid),
        .out_mark (out_mark),
        .out_data (out_data)
    );
  end

  // Design and reference products of every butterfly and copy
  product_cplx_t [COPIES-1:0][HALF_SPAN-1:0] actual;
  product_cplx_t [COPIES-1:0][HALF_SPAN-1:0] expected;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_products
    for (genvar j = 0; j < HALF_SPAN; j++) begin : g_butterfly
      assign actual[copy][j].re = g_copy[copy].dut.g_butterfly[j].u_butterfly.g_inverse.product.re;
      assign actual[copy][j].im = g_copy[copy].dut.g_butterfly[j].u_butterfly.g_inverse.product.im;
      assign expected[copy][j] = reference(copy_data[copy][j+HALF_SPAN], twiddle(j * N / (2 * HALF_SPAN)));
    end
  end

  // A product of one free part stays below 2**37 and a whole one below 2**38,
  // so it fits the 39 bits that the butterfly keeps
  localparam product_t SINGLE_MAX = product_t'(1) <<< 37;
  localparam product_t WHOLE_MAX = product_t'(1) <<< 38;

  function automatic logic bounded(product_cplx_t value, product_t limit);
    return value.re < limit && value.re > -limit && value.im < limit && value.im > -limit;
  endfunction

  // Z3 does not decide a product of two free parts against the reference,
  // but it quickly decides each part alone and that the design's product
  // adds up over the parts. The whole product follows from those facts, which
  // the last part assumes with the products cut to free values.
  for (genvar j = 0; j < HALF_SPAN; j++) begin : g_check
    always_comb begin
      if (PART == PART_SUM) begin
        assert (actual[0][j].re + actual[3][j].re == actual[1][j].re + actual[2][j].re);
        assert (actual[0][j].im + actual[3][j].im == actual[1][j].im + actual[2][j].im);
      end

      if (PART == PART_SINGLE) begin
        for (int copy = 1; copy < COPIES; copy++) begin
          assert (actual[copy][j] == expected[copy][j]);
          assert (bounded(expected[copy][j], SINGLE_MAX));
        end
      end

      if (PART == PART_WHOLE) begin
        assume (actual[0][j].re + actual[3][j].re == actual[1][j].re + actual[2][j].re);
        assume (actual[0][j].im + actual[3][j].im == actual[1][j].im + actual[2][j].im);
        for (int copy = 1; copy < COPIES; copy++) begin
          assume (actual[copy][j] == expected[copy][j]);
          assume (bounded(expected[copy][j], SINGLE_MAX));
        end
        assert (actual[0][j] == expected[0][j]);
        assert (bounded(expected[0][j], WHOLE_MAX));
      end
    end
  end

endmodule
