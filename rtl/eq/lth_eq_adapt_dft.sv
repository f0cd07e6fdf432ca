// Tap transform of the tap engine. After a start we step through the bins
// k = 0 .. N-1, one a cycle, and give H_pq[k] = sat(rnd(sum_t h_pq[t] TW(t*k),
// 20), 18) of all four filters. Tap t keeps its own twiddle phase t*k mod N,
// which grows by t every bin, and reads the twiddle table with it. The swap
// request follows the last bin.
module lth_eq_adapt_dft
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    localparam int N = points(LANES),
    localparam int BIN_W = $clog2(N),
    localparam int TAPS = taps_max(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic in_start,
    input logic [BEAT_W-1:0] in_swap_beat,
    input lth_eq_ttap_t [FILTERS-1:0][TAPS-1:0] in_taps,
    output logic out_busy,
    output logic out_write,
    output logic [BIN_W-1:0] out_bin,
    output lth_eq_ftap_t [FILTERS-1:0] out_taps,
    output logic out_sat,
    output logic out_swap,
    output logic [BEAT_W-1:0] out_swap_beat
);

  localparam int TW_STEP = TW_POINTS / N;
  localparam int PRODUCT_W = HT_W + TW_W;
  localparam int GROUP = 8;
  localparam int GROUPS = (TAPS + GROUP - 1) / GROUP;
  localparam int PART_W = PRODUCT_W + $clog2(GROUP);
  localparam int SUM_W = PRODUCT_W + $clog2(TAPS);
  localparam int ROUND_SHIFT = HT_FRAC;
  localparam int ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(N - 1);

  localparam logic signed [ROUNDED_W-1:0] HF_HIGH = ROUNDED_W'((1 << (HF_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] HF_LOW = -ROUNDED_W'(1 << (HF_W - 1));
  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'(1) <<< (ROUND_SHIFT - 1);

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
  } product_t;

  typedef struct packed {
    logic signed [PART_W-1:0] re;
    logic signed [PART_W-1:0] im;
  } part_t;

  function automatic product_t multiply(lth_eq_ttap_t tap, lth_eq_tw_t twiddle);
    product_t result;

    result.re = PRODUCT_W'(tap.re) * PRODUCT_W'(twiddle.re) -
        PRODUCT_W'(tap.im) * PRODUCT_W'(twiddle.im);
    result.im = PRODUCT_W'(tap.re) * PRODUCT_W'(twiddle.im) +
        PRODUCT_W'(tap.im) * PRODUCT_W'(twiddle.re);
    return result;
  endfunction

  function automatic logic signed [HF_W-1:0] round_tap(logic signed [SUM_W-1:0] sum,
                                                       output logic clamped);
    logic signed [ROUNDED_W-1:0] rounded;

    rounded = ROUNDED_W'((sum + ROUND_BIAS) >>> ROUND_SHIFT);
    clamped = 1'b1;
    if (rounded > HF_HIGH) begin
      rounded = HF_HIGH;
    end else if (rounded < HF_LOW) begin
      rounded = HF_LOW;
    end else begin
      clamped = 1'b0;
    end
    return HF_W'(rounded);
  endfunction

  // A transform of N points reads every (512 / N)-th entry
  function automatic lth_eq_tw_t read_twiddle(logic [BIN_W-1:0] phase);
    return lth_eq_twiddle_pkg::TWIDDLE[int'(phase)*TW_STEP];
  endfunction

  // Bin counter and twiddle phases
  logic run_d0;
  logic [BIN_W-1:0] bin_d0;
  logic [TAPS-1:0][BIN_W-1:0] phase_d0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_d0   <= 1'b0;
      bin_d0   <= '0;
      phase_d0 <= '0;
    end else if (in_start) begin
      run_d0   <= 1'b1;
      bin_d0   <= '0;
      phase_d0 <= '0;
    end else if (run_d0) begin
      run_d0 <= bin_d0 != LAST_BIN;
      bin_d0 <= bin_d0 + 1'b1;
      for (int t = 0; t < TAPS; t++) begin
        phase_d0[t] <= phase_d0[t] + BIN_W'(t);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_start) begin
      out_swap_beat <= in_swap_beat;
    end
  end

  // Twiddle read
  logic run_d1;
  logic [BIN_W-1:0] bin_d1;
  lth_eq_tw_t [TAPS-1:0] twiddle_d1;

  always_ff @(posedge clk) begin
    if (run_d0) begin
      bin_d1 <= bin_d0;
      for (int t = 0; t < TAPS; t++) begin
        twiddle_d1[t] <= read_twiddle(phase_d0[t]);
      end
    end
  end

  // Products
  logic run_d2;
  logic [BIN_W-1:0] bin_d2;
  product_t [FILTERS-1:0][TAPS-1:0] product_d2;

  always_ff @(posedge clk) begin
    if (run_d1) begin
      bin_d2 <= bin_d1;
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int t = 0; t < TAPS; t++) begin
          product_d2[filter][t] <= multiply(in_taps[filter][t], twiddle_d1[t]);
        end
      end
    end
  end

  // Group sums
  logic run_d3;
  logic [BIN_W-1:0] bin_d3;
  part_t [FILTERS-1:0][GROUPS-1:0] part_d2;
  part_t [FILTERS-1:0][GROUPS-1:0] part_d3;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int group = 0; group < GROUPS; group++) begin
        part_d2[filter][group] = '0;
        for (int t = group * GROUP; t < TAPS && t < (group + 1) * GROUP; t++) begin
          part_d2[filter][group].re += PART_W'(product_d2[filter][t].re);
          part_d2[filter][group].im += PART_W'(product_d2[filter][t].im);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_d2) begin
      bin_d3  <= bin_d2;
      part_d3 <= part_d2;
    end
  end

  // Total, rounding and clamp
  logic [FILTERS-1:0][1:0] clamped_d3;
  lth_eq_ftap_t [FILTERS-1:0] taps_d3;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      logic signed [SUM_W-1:0] sum_re;
      logic signed [SUM_W-1:0] sum_im;

      sum_re = '0;
      sum_im = '0;
      for (int group = 0; group < GROUPS; group++) begin
        sum_re += SUM_W'(part_d3[filter][group].re);
        sum_im += SUM_W'(part_d3[filter][group].im);
      end
      taps_d3[filter].re = round_tap(sum_re, clamped_d3[filter][1]);
      taps_d3[filter].im = round_tap(sum_im, clamped_d3[filter][0]);
    end
  end

  logic run_d4;

  always_ff @(posedge clk) begin
    if (run_d3) begin
      out_bin  <= bin_d3;
      out_taps <= taps_d3;
    end
  end

  // Stage valids, clamp and swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_d1   <= 1'b0;
      run_d2   <= 1'b0;
      run_d3   <= 1'b0;
      run_d4   <= 1'b0;
      out_sat  <= 1'b0;
      out_swap <= 1'b0;
    end else begin
      run_d1   <= run_d0;
      run_d2   <= run_d1;
      run_d3   <= run_d2;
      run_d4   <= run_d3;
      out_sat  <= run_d3 & (|clamped_d3);
      out_swap <= run_d4 && out_bin == LAST_BIN;
    end
  end

  assign out_write = run_d4;
  assign out_busy  = run_d0 | run_d1 | run_d2 | run_d3 | run_d4;

endmodule
