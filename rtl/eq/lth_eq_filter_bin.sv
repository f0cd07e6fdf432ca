// Filter and fold of one bin pair. Bins K and K + N/2 arrive at positions 2i
// and 2i + 1 of the forward output and are registered. Their eight tap
// products are registered next, then summed into each output polarization,
// rounded and saturated. The taps sit in an active and an idle register, and a
// swap exchanges the two before the first beat that needs it, so the products
// never wait for a bank select.
module lth_eq_filter_bin
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    parameter int PAIR = 0,
    localparam int N = points(LANES),
    localparam int BIN_W = $clog2(N)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            product_valid,
    input  logic                            sum_valid,
    input  logic                            in_exchange,
    input  lth_eq_cplx_t [   POLS-1:0][1:0] in_bins,
    input  logic                            write_enable,
    input  logic         [  BIN_W-1:0]      write_bin,
    input  lth_eq_ftap_t [FILTERS-1:0]      write_taps,
    output lth_eq_cplx_t [   POLS-1:0]      out_bins
);

  localparam int SHIFT = HF_FRAC + filter_shift(LANES);
  localparam int PRODUCT_W = HF_W + FFT_W + 1;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int ROUNDED_W = SUM_W - SHIFT;
  localparam int CENTRE = centre(LANES);

  function automatic int bit_reverse(int value);
    int result;

    result = 0;
    for (int b = 0; b < BIN_W; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

  localparam int LOW_BIN = bit_reverse(2 * PAIR);

  // Identity filter's transform, passing x to x and y to y
  typedef lth_eq_ftap_t [1:0][FILTERS-1:0] pair_taps_t;

  function automatic lth_eq_ftap_t identity_tap(int bin);
    lth_eq_tw_t   twiddle;
    lth_eq_ftap_t tap;

    twiddle = lth_eq_twiddle_pkg::TWIDDLE[((CENTRE*bin)%N)*(TW_POINTS/N)];
    tap.re  = HF_W'(twiddle.re);
    tap.im  = HF_W'(twiddle.im);
    return tap;
  endfunction

  function automatic pair_taps_t identity_taps();
    pair_taps_t result;

    result = '0;
    for (int half = 0; half < 2; half++) begin
      result[half][0] = identity_tap(LOW_BIN + half * N / 2);
      result[half][FILTERS-1] = identity_tap(LOW_BIN + half * N / 2);
    end
    return result;
  endfunction

  localparam pair_taps_t IDENTITY = identity_taps();

  // Input register. The exchange is registered with the bins, so the banks
  // change one cycle after the filter decides, as the beats do. Each bin pair
  // keeps its own copy, because one flop could not drive every bank register.
  lth_eq_cplx_t [POLS-1:0][1:0] bins_q;
  logic exchange;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      bins_q <= in_bins;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exchange <= 1'b0;
    end else begin
      exchange <= in_exchange;
    end
  end

  // Banks. A write in the cycle of an exchange goes with the idle taps into
  // the active register.
  pair_taps_t active_q;
  pair_taps_t idle_q;
  pair_taps_t idle_written;
  logic write_hit;

  assign write_hit = write_enable && write_bin[BIN_W-2:0] == (BIN_W - 1)'(LOW_BIN);

  always_comb begin
    idle_written = idle_q;
    if (write_hit) begin
      idle_written[write_bin[BIN_W-1]] = write_taps;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= IDENTITY;
      idle_q   <= IDENTITY;
    end else if (exchange) begin
      active_q <= idle_written;
      idle_q   <= active_q;
    end else if (write_hit) begin
      idle_q <= idle_written;
    end
  end

  // Tap products
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  product_t product_re  [POLS][POLS][2];
  product_t product_im  [POLS][POLS][2];
  product_t product_re_q[POLS][POLS][2];
  product_t product_im_q[POLS][POLS][2];

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int q = 0; q < POLS; q++) begin
        for (int half = 0; half < 2; half++) begin
          lth_eq_ftap_t tap;
          lth_eq_cplx_t bin;

          tap = active_q[half][p*POLS+q];
          bin = bins_q[q][half];
          product_re[p][q][half] = PRODUCT_W'(tap.re) * PRODUCT_W'(bin.re) -
              PRODUCT_W'(tap.im) * PRODUCT_W'(bin.im);
          product_im[p][q][half] = PRODUCT_W'(tap.re) * PRODUCT_W'(bin.im) +
              PRODUCT_W'(tap.im) * PRODUCT_W'(bin.re);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      product_re_q <= product_re;
      product_im_q <= product_im;
    end
  end

  // Fold, rounding and saturation
  logic signed [POLS-1:0][ROUNDED_W-1:0] rounded_re;
  logic signed [POLS-1:0][ROUNDED_W-1:0] rounded_im;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      sum_t sum_re;
      sum_t sum_im;

      sum_re = sum_t'(1) <<< (SHIFT - 1);
      sum_im = sum_t'(1) <<< (SHIFT - 1);
      for (int q = 0; q < POLS; q++) begin
        for (int half = 0; half < 2; half++) begin
          sum_re = sum_re + SUM_W'(product_re_q[p][q][half]);
          sum_im = sum_im + SUM_W'(product_im_q[p][q][half]);
        end
      end
      rounded_re[p] = ROUNDED_W'(sum_re >>> SHIFT);
      rounded_im[p] = ROUNDED_W'(sum_im >>> SHIFT);
    end
  end

  localparam logic signed [ROUNDED_W-1:0] OUT_MAX = ROUNDED_W'((1 << (FFT_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] OUT_MIN = -ROUNDED_W'(1 << (FFT_W - 1));

  function automatic logic signed [FFT_W-1:0] saturate(logic signed [ROUNDED_W-1:0] value);
    logic signed [FFT_W-1:0] result;

    if (value > OUT_MAX) begin
      result = OUT_MAX[FFT_W-1:0];
    end else if (value < OUT_MIN) begin
      result = OUT_MIN[FFT_W-1:0];
    end else begin
      result = value[FFT_W-1:0];
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int p = 0; p < POLS; p++) begin
        out_bins[p].re <= saturate(rounded_re[p]);
        out_bins[p].im <= saturate(rounded_im[p]);
      end
    end
  end

endmodule
