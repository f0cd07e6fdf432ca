// Assertions for lth_freq_tracker: queue occupancy, NCO word stability, events
module lth_freq_tracker_checker
  import lth_pkg::*;
#(
    parameter int LANES = 128,
    parameter bit HAS_TRACKER = 1'b1,
    parameter int LOCK_COUNT_W = 8,
    parameter int LOCK_SUM_W = 29
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the tracker's fields are checked
    input lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingress_tracker_valid_s1,
    input logic ingress_tracker_mark_s1,
    input logic tracker_stage1_valid_s2,
    input lth_nco_t tracker_stage1_nco_s2,
    input lth_nco_t tracker_ingress_nco_s2,
    input logic [FREQ_W-1:0] tracker_regs_freq_s2,
    input logic tracker_regs_lock_s2,
    input logic tracker_regs_sat_s2,
    input logic tracker_regs_unlock_s2,
    input logic queue_push,
    input logic [LOCK_COUNT_W-1:0] lock_count,
    input logic signed [LOCK_SUM_W-1:0] lock_sum
);

  localparam logic [4:0] KI_MIN = 5'($unsigned($clog2(LANES) + 3));
  localparam logic [4:0] KP_MIN = 5'($unsigned(($clog2(LANES) > 3) ? $clog2(LANES) - 2 : 1));
  localparam logic [4:0] GAIN_MAX = 24;
  localparam longint unsigned DEPTH = 64'($unsigned(TRK_DELAY));

  logic in_reset;
  logic beat_s1;
  logic marked_s1;

  assign in_reset  = !rst_n;
  assign beat_s1   = ingress_tracker_valid_s1;
  assign marked_s1 = ingress_tracker_valid_s1 & ingress_tracker_mark_s1;

  if (HAS_TRACKER) begin : g_queue
    // The head register is filled one cycle before the pop from the memory as
    // it stood then, so a slope counts as present only once its write lies two
    // cycles back.
    longint unsigned pushed;
    longint unsigned pushed_before;
    longint unsigned popped;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pushed <= 0;
        pushed_before <= 0;
        popped <= 0;
      end else begin
        pushed_before <= pushed;
        if (queue_push) begin
          pushed <= pushed + 1;
        end
        if (beat_s1) begin
          popped <= popped + 1;
        end
      end
    end

    // Beat k >= D pops the slope of beat k - D
    assert property (@(posedge clk) disable iff (in_reset)
        beat_s1 && popped >= DEPTH |-> pushed_before > popped - DEPTH);

    // Slope n overwrites the entry of slope n - D, which beat n must have popped
    assert property (@(posedge clk) disable iff (in_reset)
        queue_push |-> pushed < DEPTH || pushed < popped + {63'd0, beat_s1});

    // Only a beat that has a successor produces a slope
    assert property (@(posedge clk) disable iff (in_reset) queue_push |-> pushed + 1 < popped);
  end else begin : g_no_queue
    assert property (@(posedge clk) disable iff (in_reset) !queue_push);
  end

  // Valid timing
  assert property (@(posedge clk) disable iff (in_reset) tracker_stage1_valid_s2 == $past(
      ingress_tracker_valid_s1
  ));

  // NCO words and status move only with a beat
  assert property (@(posedge clk) disable iff (in_reset) !beat_s1 |=> $stable(
      tracker_stage1_nco_s2
  ));
  assert property (@(posedge clk) disable iff (in_reset) !beat_s1 |=> $stable(
      {tracker_regs_freq_s2, tracker_regs_lock_s2}
  ));
  assert property (@(posedge clk) disable iff (in_reset)
      tracker_ingress_nco_s2 == tracker_stage1_nco_s2);
  assert property (@(posedge clk) disable iff (in_reset) tracker_regs_freq_s2 == $unsigned(
      tracker_stage1_nco_s2.freq
  ));

  // Events belong to a beat
  assert property (@(posedge clk) disable iff (in_reset)
      tracker_regs_sat_s2 |-> tracker_stage1_valid_s2);
  assert property (@(posedge clk) disable iff (in_reset)
      tracker_regs_unlock_s2 |-> tracker_stage1_valid_s2);
  assert property (@(posedge clk) disable iff (in_reset) tracker_regs_unlock_s2 |-> $past(
      tracker_regs_lock_s2
  ) && !tracker_regs_lock_s2);

  // Lock detector
  // The running block sum and its count restart together, and both stay
  // at zero while the loop is off
  assert property (@(posedge clk) disable iff (in_reset) lock_count == '0 |-> lock_sum == '0);
  assert property (@(posedge clk) disable iff (in_reset)
      beat_s1 && !regs_all_cfg.trk_en |=> lock_count == '0 && !tracker_regs_lock_s2);
  assert property (@(posedge clk) disable iff (in_reset)
      marked_s1 && regs_all_cfg.preload_req |=> lock_count == '0 && !tracker_regs_lock_s2);

  // Lock moves only at the end of a block or when the loop is cleared
  assert property (@(posedge clk) disable iff (in_reset)
      beat_s1 && regs_all_cfg.trk_en && !(marked_s1 && regs_all_cfg.preload_req)
          && !(&lock_count) |=> $stable(
      tracker_regs_lock_s2
  ));

  // No slope is measured in the first D + 1 beats after reset
  if (HAS_TRACKER) begin : g_first_block
    longint unsigned beats;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats <= 0;
      end else if (beat_s1) begin
        beats <= beats + 1;
      end
    end

    assert property (@(posedge clk) disable iff (in_reset) beats <= DEPTH + 1 |-> lock_count == '0);
  end

  // The tracker reads the active configuration without a copy, so it may
  // only change in cycle 1 of a marked beat
  assert property (@(posedge clk) disable iff (in_reset) !marked_s1 |-> $stable(
      {
        regs_all_cfg.trk_en,
        regs_all_cfg.preload_req,
        regs_all_cfg.ki,
        regs_all_cfg.kp,
        regs_all_cfg.preload,
        regs_all_cfg.lock_thr
      }
  ));

  // A preload on the marked beat sets W of that beat
  if (HAS_TRACKER) begin : g_preload
    assert property (@(posedge clk) disable iff (in_reset)
        marked_s1 && regs_all_cfg.preload_req |=>
        tracker_stage1_nco_s2.freq == $past(
        regs_all_cfg.preload
    ));
  end

  // Loop gains of a committed configuration are legal
  assert property (@(posedge clk) disable iff (in_reset)
      marked_s1 |-> regs_all_cfg.ki >= KI_MIN && regs_all_cfg.ki <= GAIN_MAX);
  assert property (@(posedge clk) disable iff (in_reset)
      marked_s1 |-> regs_all_cfg.kp == '0
          || (regs_all_cfg.kp >= KP_MIN && regs_all_cfg.kp <= GAIN_MAX));

  // A build without the tracker has zero words and no events
  if (!HAS_TRACKER) begin : g_no_tracker
    assert property (@(posedge clk) disable iff (in_reset)
        tracker_stage1_nco_s2 == '0 && tracker_regs_freq_s2 == '0);
    assert property (@(posedge clk) disable iff (in_reset)
        !tracker_regs_lock_s2 && !tracker_regs_sat_s2 && !tracker_regs_unlock_s2);
  end

  // No unknowns
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {
        tracker_stage1_valid_s2,
        tracker_regs_lock_s2,
        tracker_regs_sat_s2,
        tracker_regs_unlock_s2,
        queue_push
      }
  ));
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {tracker_stage1_nco_s2, tracker_regs_freq_s2}
  ));

endmodule

bind lth_freq_tracker lth_freq_tracker_checker #(
    .LANES(LANES),
    .HAS_TRACKER(HAS_TRACKER),
    .LOCK_COUNT_W(LOCK_COUNT_W),
    .LOCK_SUM_W(LOCK_SUM_W)
) u_lth_freq_tracker_checker (
    .clk(clk),
    .rst_n(rst_n),
    .regs_all_cfg(regs_all_cfg),
    .ingress_tracker_valid_s1(ingress_tracker_valid_s1),
    .ingress_tracker_mark_s1(ingress_tracker_mark_s1),
    .tracker_stage1_valid_s2(tracker_stage1_valid_s2),
    .tracker_stage1_nco_s2(tracker_stage1_nco_s2),
    .tracker_ingress_nco_s2(tracker_ingress_nco_s2),
    .tracker_regs_freq_s2(tracker_regs_freq_s2),
    .tracker_regs_lock_s2(tracker_regs_lock_s2),
    .tracker_regs_sat_s2(tracker_regs_sat_s2),
    .tracker_regs_unlock_s2(tracker_regs_unlock_s2),
    .queue_push(queue_push),
    .lock_count(lock_count),
    .lock_sum(lock_sum)
);
