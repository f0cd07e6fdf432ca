// 2x2 frequency-domain filter with the fold of bins k and k + N/2, in three
// cycles: input register, tap products, sums with rounding and saturation. The
// tap engine writes the bank not in use one natural bin at a time, then arms a
// swap for a beat number, and from that beat on the filter reads the other
// bank. Beats are counted at the input from 0 after reset. The banks exchange
// as soon as the next beat to come is the armed one, a cycle later in the bins.
module lth_eq_filter
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    localparam int N = points(LANES),
    localparam int BIN_W = $clog2(N)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic                                in_mark,
    input  lth_eq_cplx_t [   POLS-1:0][  N-1:0] in_bins,
    input  logic                                adapt_filter_write,
    input  logic         [  BIN_W-1:0]          adapt_filter_write_bin,
    input  lth_eq_ftap_t [FILTERS-1:0]          adapt_filter_write_taps,
    input  logic                                adapt_filter_swap,
    input  logic         [ BEAT_W-1:0]          adapt_filter_swap_beat,
    output logic                                out_valid,
    output logic                                out_mark,
    output lth_eq_cplx_t [   POLS-1:0][N/2-1:0] out_bins
);

  if (LANES < 4 || LANES > 128 || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("lth_eq_filter takes LANES as a power of two from 4 to 128");
  end

  // Valid and mark
  logic [L_FILTER-1:0] valid_q;
  logic [L_FILTER-1:0] mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      mark_q  <= '0;
    end else begin
      valid_q <= {valid_q[L_FILTER-2:0], in_valid};
      mark_q  <= {mark_q[L_FILTER-2:0], in_valid & in_mark};
    end
  end

  assign out_valid = valid_q[L_FILTER-1];
  assign out_mark  = mark_q[L_FILTER-1];

  // Beat count and swap
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] beat_after_q;
  logic [BEAT_W-1:0] beat_next;
  logic [BEAT_W-1:0] swap_beat_q;
  logic armed_q;
  logic armed_next;
  logic due_q;
  logic due_next;
  logic swap_taken;
  logic exchange;

  // The beat count is kept with its successor, so that the compare that
  // raises the exchange starts from flops.
  assign swap_taken = in_valid & due_q;
  assign beat_next  = in_valid ? beat_after_q : beat_q;
  assign armed_next = adapt_filter_swap | (armed_q & ~swap_taken);

  always_comb begin
    if (adapt_filter_swap) begin
      due_next = adapt_filter_swap_beat == beat_next;
    end else begin
      due_next = armed_q && !swap_taken && swap_beat_q == beat_next;
    end
  end

  // A new due swap exchanges the banks, also when the last one is taken in the same cycle
  assign exchange = due_next && (!due_q || swap_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      beat_after_q <= BEAT_W'(1);
      swap_beat_q  <= '0;
      armed_q      <= 1'b0;
      due_q        <= 1'b0;
    end else begin
      if (in_valid) begin
        beat_q       <= beat_after_q;
        beat_after_q <= beat_after_q + BEAT_W'(1);
      end
      if (adapt_filter_swap) begin
        swap_beat_q <= adapt_filter_swap_beat;
      end
      armed_q <= armed_next;
      due_q   <= due_next;
    end
  end

  // Tap writes wait a cycle, as the bins and the exchange do
  logic write_q;
  logic [BIN_W-1:0] write_bin_q;
  lth_eq_ftap_t [FILTERS-1:0] write_taps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= adapt_filter_write;
    end
  end

  always_ff @(posedge clk) begin
    if (adapt_filter_write) begin
      write_bin_q  <= adapt_filter_write_bin;
      write_taps_q <= adapt_filter_write_taps;
    end
  end

  // Bin pairs
  for (genvar pair = 0; pair < N / 2; pair++) begin : g_pair
    lth_eq_cplx_t [POLS-1:0][1:0] pair_bins;
    lth_eq_cplx_t [POLS-1:0] pair_out;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign pair_bins[pol][0]   = in_bins[pol][2*pair];
      assign pair_bins[pol][1]   = in_bins[pol][2*pair+1];
      assign out_bins[pol][pair] = pair_out[pol];
    end

    lth_eq_filter_bin #(
        .LANES(LANES),
        .PAIR (pair)
    ) u_bin (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (in_valid),
        .product_valid(valid_q[0]),
        .sum_valid    (valid_q[1]),
        .in_exchange  (exchange),
        .in_bins      (pair_bins),
        .write_enable (write_q),
        .write_bin    (write_bin_q),
        .write_taps   (write_taps_q),
        .out_bins     (pair_out)
    );
  end

endmodule
