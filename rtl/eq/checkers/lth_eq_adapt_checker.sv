// Assertions of lth_eq_adapt: aligned inputs, one transform at a time, bank
// writes and swap ahead of the swap beat, and the initialization handshake
module lth_eq_adapt_checker
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    localparam int N = points(LANES),
    localparam int BIN_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,
    input logic tracker_adapt_valid,
    input logic ingress_adapt_valid,
    input logic period_end_s0,
    input logic marked_s0,
    input logic mark_init,
    input logic [BEAT_W-1:0] beat_q,
    input logic init_wait_q,
    input logic end_s5_valid,
    input logic end_s5_init,
    input logic end_s5_adapt_h,
    input logic start_s6,
    input logic dft_busy,
    input logic adapt_filter_write,
    input logic [BIN_W-1:0] adapt_filter_write_bin,
    input logic adapt_filter_swap,
    input logic [BEAT_W-1:0] adapt_filter_swap_beat,
    input logic adapt_regs_init_pending
);

  localparam int CYCLE_W = 32;
  localparam logic [BEAT_W-1:0] U = swap_delay(LANES);

  // Beat k + U reaches the filter no earlier than this many cycles after
  // beat k reached the engine
  localparam logic [CYCLE_W-1:0] DEADLINE = swap_delay(LANES) + t_filter_in(LANES) - t_error(LANES);

  // Cycle and beat of the period end in flight, open until its swap or until
  // the engine decides to transform nothing
  logic [CYCLE_W-1:0] cycle;
  logic [CYCLE_W-1:0] end_cycle;
  logic [BEAT_W-1:0] end_beat;
  logic open;
  logic [BIN_W-1:0] next_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      end_cycle <= '0;
      end_beat <= '0;
      open <= 1'b0;
      next_bin <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (period_end_s0) begin
        end_cycle <= cycle;
        end_beat <= beat_q;
        open <= 1'b1;
      end else if (adapt_filter_swap || (end_s5_valid && !end_s5_init && !end_s5_adapt_h)) begin
        open <= 1'b0;
      end
      if (adapt_filter_write) begin
        next_bin <= adapt_filter_write_bin + 1'b1;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_valids_coincide :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_adapt_valid == ingress_adapt_valid);

  a_one_transform :
  assert property (@(posedge clk) disable iff (!rst_n) start_s6 |-> !dft_busy);

  a_period_ends_apart :
  assert property (@(posedge clk) disable iff (!rst_n) period_end_s0 |-> !open);

  a_bins_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_filter_write |-> adapt_filter_write_bin == next_bin);

  a_write_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_filter_write |-> open && cycle - end_cycle < DEADLINE);

  a_swap_after_last_bin :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_filter_swap |-> $past(
      adapt_filter_write
  ) && next_bin == '0);

  a_swap_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_filter_swap |-> open && cycle - end_cycle < DEADLINE);

  a_swap_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_filter_swap |-> adapt_filter_swap_beat == end_beat + U);

  a_init_served_at_period_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(init_wait_q) |-> $past(period_end_s0));

  a_pending_is_the_wait :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_regs_init_pending == init_wait_q);

  a_pending_rises_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      init_wait_q
  ) |-> $past(
      marked_s0 && mark_init && !period_end_s0
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_adapt lth_eq_adapt_checker #(
    .LANES(LANES)
) u_adapt_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .tracker_adapt_valid    (tracker_adapt_valid),
    .ingress_adapt_valid    (ingress_adapt_valid),
    .period_end_s0          (period_end_s0),
    .marked_s0              (marked_s0),
    .mark_init              (in_cfg.init),
    .beat_q                 (beat_q),
    .init_wait_q            (init_wait_q),
    .end_s5_valid           (end_s5.valid),
    .end_s5_init            (end_s5.init),
    .end_s5_adapt_h         (end_s5.adapt_h),
    .start_s6               (start_s6),
    .dft_busy               (dft_busy),
    .adapt_filter_write     (adapt_filter_write),
    .adapt_filter_write_bin (adapt_filter_write_bin),
    .adapt_filter_swap      (adapt_filter_swap),
    .adapt_filter_swap_beat (adapt_filter_swap_beat),
    .adapt_regs_init_pending(adapt_regs_init_pending)
);
