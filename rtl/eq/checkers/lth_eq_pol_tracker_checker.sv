// Assertions of the polarization tracker: stage timing, events, saturation, unknowns
module lth_eq_pol_tracker_checker
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    parameter int SAT_COUNT_W = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    in_valid,
    input logic                                    in_mark,
    input logic                                    out_valid,
    input lth_eq_smp_t [POLS-1:0][      LANES-1:0] out_sym,
    input logic                                    tracker_adapt_valid,
    input logic                                    tracker_adapt_mark,
    input lth_eq_err_t [POLS-1:0][ GRAD_LANES-1:0] tracker_adapt_err,
    input lth_eq_j_t                               tracker_adapt_j,
    input lth_eq_j_t                               tracker_regs_j,
    input logic        [POLS-1:0][SAT_COUNT_W-1:0] tracker_regs_sat_count,
    input logic                                    tracker_regs_out_sat,
    input logic                                    tracker_regs_j_sat,
    input logic                                    tracker_regs_mon_valid,
    input logic                                    tracker_regs_xcorr_high
);

  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  localparam int HISTORY = L_ROTATE + L_ERROR;

  logic in_reset;
  logic [HISTORY-1:0] valid_history;
  logic [HISTORY-1:0] mark_history;

  assign in_reset = !rst_n;

  // Beats by cycle, cleared by reset as the DUT ignores in_valid there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history  <= '0;
    end else begin
      valid_history <= HISTORY'({valid_history, in_valid});
      mark_history  <= HISTORY'({mark_history, in_valid & in_mark});
    end
  end

  // A clamped symbol sits on a rail, so each count is at most the symbols on one
  logic [POLS-1:0][SAT_COUNT_W-1:0] rail_count;

  function automatic logic on_rail(lth_eq_smp_t sym);
    return sym.re == SYM_MAX || sym.re == SYM_MIN || sym.im == SYM_MAX || sym.im == SYM_MIN;
  endfunction

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      rail_count[pol] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        rail_count[pol] = rail_count[pol] + SAT_COUNT_W'(on_rail(out_sym[pol][lane]));
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset

  // Stage timing
  a_out_latency :
  assert property (@(posedge clk) disable iff (in_reset) out_valid == valid_history[L_ROTATE-1]);

  a_engine_latency :
  assert property (@(posedge clk) disable iff (in_reset) 
      tracker_adapt_valid == valid_history[HISTORY-1]);

  a_engine_mark :
  assert property (@(posedge clk) disable iff (in_reset) 
      tracker_adapt_mark == mark_history[HISTORY-1]);

  // Events belong to a beat
  a_sat_with_beat :
  assert property (@(posedge clk) disable iff (in_reset)
      !out_valid |-> tracker_regs_sat_count == '0 && !tracker_regs_out_sat && !tracker_regs_j_sat);

  a_out_sat_is_count :
  assert property (@(posedge clk) disable iff (in_reset)
      tracker_regs_out_sat == (|tracker_regs_sat_count));

  a_high_with_block :
  assert property (@(posedge clk) disable iff (in_reset)
      tracker_regs_xcorr_high |-> tracker_regs_mon_valid);

  // Saturation bounds of out_sym
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    a_sat_on_rail :
    assert property (@(posedge clk) disable iff (in_reset)
        out_valid |-> tracker_regs_sat_count[pol] <= rail_count[pol]);
  end

  // No unknowns
  a_control_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {
        out_valid,
        tracker_adapt_valid,
        tracker_adapt_mark,
        tracker_regs_sat_count,
        tracker_regs_out_sat,
        tracker_regs_j_sat,
        tracker_regs_mon_valid,
        tracker_regs_xcorr_high
      }
  ));

  a_j_readback_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(tracker_regs_j));

  a_out_known :
  assert property (@(posedge clk) disable iff (in_reset) out_valid |-> !$isunknown(out_sym));

  a_engine_known :
  assert property (@(posedge clk) disable iff (in_reset) tracker_adapt_valid |-> !$isunknown(
      {tracker_adapt_err, tracker_adapt_j}
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_pol_tracker lth_eq_pol_tracker_checker #(
    .LANES      (LANES),
    .SAT_COUNT_W(SAT_COUNT_W)
) u_pol_tracker_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .in_valid               (in_valid),
    .in_mark                (in_mark),
    .out_valid              (out_valid),
    .out_sym                (out_sym),
    .tracker_adapt_valid    (tracker_adapt_valid),
    .tracker_adapt_mark     (tracker_adapt_mark),
    .tracker_adapt_err      (tracker_adapt_err),
    .tracker_adapt_j        (tracker_adapt_j),
    .tracker_regs_j         (tracker_regs_j),
    .tracker_regs_sat_count (tracker_regs_sat_count),
    .tracker_regs_out_sat   (tracker_regs_out_sat),
    .tracker_regs_j_sat     (tracker_regs_j_sat),
    .tracker_regs_mon_valid (tracker_regs_mon_valid),
    .tracker_regs_xcorr_high(tracker_regs_xcorr_high)
);
