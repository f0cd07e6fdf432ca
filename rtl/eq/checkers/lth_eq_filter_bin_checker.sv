// Assertions of one bin pair's banks, bound into every instance
module lth_eq_filter_bin_checker
  import lth_eq_pkg::*;
#(
    parameter int TAPS_W = 2 * FILTERS * 2 * HF_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_exchange,
    input logic              exchange,
    input logic              write_hit,
    input logic [TAPS_W-1:0] active_taps,
    input logic [TAPS_W-1:0] idle_taps,
    input logic [TAPS_W-1:0] idle_written
);

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  // The banks exchange one cycle after the filter asks, as the beats arrive
  a_exchange_registered :
  assert property (@(posedge clk) disable iff (!rst_n) in_exchange |=> exchange);

  a_no_exchange_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) !in_exchange |=> !exchange);

  // The taps in use change only when the banks exchange
  a_active_held :
  assert property (@(posedge clk) disable iff (!rst_n) !exchange |=> $stable(active_taps));

  a_idle_held :
  assert property (@(posedge clk) disable iff (!rst_n) !exchange && !write_hit |=> $stable(
      idle_taps
  ));

  a_exchange_brings_idle :
  assert property (@(posedge clk) disable iff (!rst_n) exchange |=> active_taps == $past(
      idle_written
  ));

  a_taps_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({active_taps, idle_taps}));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_filter_bin lth_eq_filter_bin_checker u_filter_bin_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_exchange (in_exchange),
    .exchange    (exchange),
    .write_hit   (write_hit),
    .active_taps (active_q),
    .idle_taps   (idle_q),
    .idle_written(idle_written)
);
