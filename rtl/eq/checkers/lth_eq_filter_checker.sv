// Assertions of the filter and its bank swap, bound into every instance
module lth_eq_filter_checker
  import lth_eq_pkg::*;
#(
    parameter int BIN_W = 9
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_mark,
    input logic                       adapt_filter_write,
    input logic         [  BIN_W-1:0] adapt_filter_write_bin,
    input lth_eq_ftap_t [FILTERS-1:0] adapt_filter_write_taps,
    input logic                       adapt_filter_swap,
    input logic         [ BEAT_W-1:0] adapt_filter_swap_beat,
    input logic                       out_valid,
    input logic                       out_mark,
    input logic         [ BEAT_W-1:0] beat_count,
    input logic                       swap_armed,
    input logic                       swap_taken,
    input logic                       exchange,
    input logic                       bank_write,
    input logic         [  BIN_W-1:0] bank_write_bin,
    input lth_eq_ftap_t [FILTERS-1:0] bank_write_taps
);

  // Valid and mark of the beats that entered since reset
  logic [L_FILTER-1:0] valid_history;
  logic [L_FILTER-1:0] mark_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history  <= '0;
    end else begin
      valid_history <= {valid_history[L_FILTER-2:0], in_valid};
      mark_history  <= {mark_history[L_FILTER-2:0], in_valid & in_mark};
    end
  end

  // Distance from the beats accepted so far to the armed beat; a swap for the
  // beat accepted in the arming cycle counts as past
  logic signed [BEAT_W-1:0] swap_ahead;

  assign swap_ahead = adapt_filter_swap_beat - (beat_count + BEAT_W'(in_valid));

  // The armed swap beat and whether the banks have exchanged for it
  logic pending;
  logic exchanged;
  logic [BEAT_W-1:0] armed_beat;
  logic [BEAT_W-1:0] next_beat;
  logic reaches_armed;

  assign next_beat = beat_count + BEAT_W'(in_valid);
  assign reaches_armed = in_valid && pending && beat_count == armed_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      exchanged <= 1'b0;
      armed_beat <= '0;
    end else begin
      if (adapt_filter_swap) begin
        pending <= 1'b1;
        exchanged <= exchange;
        armed_beat <= adapt_filter_swap_beat;
      end else begin
        if (reaches_armed) begin
          pending <= 1'b0;
        end
        if (exchange) begin
          exchanged <= 1'b1;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  // A new bank is read from the armed beat on, and never while it is written.
  // The bins take the beat, the exchange and the writes one cycle late, so the
  // checks at the filter's input hold for the banks too.
  a_new_bank_at_armed_beat :
  assert property (@(posedge clk) disable iff (!rst_n) reaches_armed |-> exchanged);

  a_old_bank_before_armed_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && pending && beat_count != armed_beat |-> !exchanged);

  a_exchange_for_armed_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      exchange |-> (adapt_filter_swap ? adapt_filter_swap_beat : armed_beat) == next_beat &&
      (pending || adapt_filter_swap));

  a_write_registered :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_filter_write |=> bank_write);

  a_write_bin_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_filter_write |=> bank_write_bin == $past(
      adapt_filter_write_bin
  ));

  a_write_taps_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_filter_write |=> bank_write_taps == $past(
      adapt_filter_write_taps
  ));

  a_no_write_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) !adapt_filter_write |=> !bank_write);

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[L_FILTER-1]);

  a_mark_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_mark == mark_history[L_FILTER-1]);

  a_mark_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_mark |-> out_valid);

  a_no_write_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_filter_write |-> !swap_armed);

  a_swap_not_past :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_filter_swap |-> swap_ahead >= 0);

  a_one_swap_armed :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_filter_swap |-> !swap_armed || swap_taken);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_filter_write |-> !$isunknown(
      {adapt_filter_write_bin, adapt_filter_write_taps}
  ));

  a_swap_known :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_filter_swap |-> !$isunknown(
      adapt_filter_swap_beat
  ));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, adapt_filter_write, adapt_filter_swap, out_valid, out_mark}
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_filter lth_eq_filter_checker #(
    .BIN_W(BIN_W)
) u_filter_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .in_valid               (in_valid),
    .in_mark                (in_mark),
    .adapt_filter_write     (adapt_filter_write),
    .adapt_filter_write_bin (adapt_filter_write_bin),
    .adapt_filter_write_taps(adapt_filter_write_taps),
    .adapt_filter_swap      (adapt_filter_swap),
    .adapt_filter_swap_beat (adapt_filter_swap_beat),
    .out_valid              (out_valid),
    .out_mark               (out_mark),
    .beat_count             (beat_q),
    .swap_armed             (armed_q),
    .swap_taken             (swap_taken),
    .exchange               (exchange),
    .bank_write             (write_q),
    .bank_write_bin         (write_bin_q),
    .bank_write_taps        (write_taps_q)
);
