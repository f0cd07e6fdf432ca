// Formal harness: lth_freq_tracker takes its configuration in cycle 1 of a beat only, and
// the preload request only from the marked beat
module tracker_copy_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic mark,
    input lth_cfg_t cfg,
    input lth_cfg_t other_cfg,
    input logic unwrap_valid,
    input logic [POLS-1:0][3:0][17:0] unwrap_phase
);

  localparam logic [4:0] KI_MIN = 5'($clog2(LANES) + 3);
  localparam logic [4:0] KP_MIN = 5'(($clog2(LANES) > 3) ? $clog2(LANES) - 2 : 1);
  localparam logic [4:0] GAIN_MAX = 5'd24;

  typedef struct packed {
    logic valid;
    lth_nco_t nco;
    lth_nco_t ingress_nco;
    logic [FREQ_W-1:0] freq;
    logic lock;
    logic sat;
    logic unlock;
  } outputs_t;

  function automatic logic legal_gains(lth_cfg_t value);
    return value.ki >= KI_MIN && value.ki <= GAIN_MAX &&
        (value.kp == '0 || (value.kp >= KP_MIN && value.kp <= GAIN_MAX));
  endfunction

  // Start in reset
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Two trackers see the same beats. Their configurations agree on a marked
  // beat, differ only in the preload on any other beat, and are free between
  // beats.
  always_comb begin
    assume (!mark || valid);
    if (valid) begin
      assume (legal_gains(cfg) && legal_gains(other_cfg));
      assume (other_cfg.trk_en == cfg.trk_en && other_cfg.ki == cfg.ki && other_cfg.kp == cfg.kp &&
              other_cfg.lock_thr == cfg.lock_thr);
    end
    if (valid && mark) begin
      assume (other_cfg.preload_req == cfg.preload_req && other_cfg.preload == cfg.preload);
    end
  end

  outputs_t first;
  outputs_t second;

  lth_freq_tracker #(
      .LANES(LANES),
      .HAS_TRACKER(1'b1)
  ) u_first (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(cfg),
      .ingress_tracker_valid_s1(valid),
      .ingress_tracker_mark_s1(mark),
      .unwrap_tracker_valid_s25(unwrap_valid),
      .unwrap_tracker_phase_s25(unwrap_phase),
      .tracker_stage1_valid_s2(first.valid),
      .tracker_stage1_nco_s2(first.nco),
      .tracker_ingress_nco_s2(first.ingress_nco),
      .tracker_regs_freq_s2(first.freq),
      .tracker_regs_lock_s2(first.lock),
      .tracker_regs_sat_s2(first.sat),
      .tracker_regs_unlock_s2(first.unlock)
  );

  lth_freq_tracker #(
      .LANES(LANES),
      .HAS_TRACKER(1'b1)
  ) u_second (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(other_cfg),
      .ingress_tracker_valid_s1(valid),
      .ingress_tracker_mark_s1(mark),
      .unwrap_tracker_valid_s25(unwrap_valid),
      .unwrap_tracker_phase_s25(unwrap_phase),
      .tracker_stage1_valid_s2(second.valid),
      .tracker_stage1_nco_s2(second.nco),
      .tracker_ingress_nco_s2(second.ingress_nco),
      .tracker_regs_freq_s2(second.freq),
      .tracker_regs_lock_s2(second.lock),
      .tracker_regs_sat_s2(second.sat),
      .tracker_regs_unlock_s2(second.unlock)
  );

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (first == second);
    end
  end

  // Lemmas for the induction: the two trackers hold the same state
  always_comb begin
    if (started && rst_n) begin
      assert (u_first.g_tracker.integ == u_second.g_tracker.integ);
      assert (u_first.g_tracker.freq == u_second.g_tracker.freq);
      assert (u_first.g_tracker.base == u_second.g_tracker.base);
      assert (u_first.g_tracker.lock == u_second.g_tracker.lock);
      assert (u_first.lock_sum == u_second.lock_sum);
      assert (u_first.lock_count == u_second.lock_count);
      assert (u_first.g_tracker.valid_s2 == u_second.g_tracker.valid_s2);
      assert (u_first.g_tracker.sat_s2 == u_second.g_tracker.sat_s2);
      assert (u_first.g_tracker.unlock_s2 == u_second.g_tracker.unlock_s2);
      assert (u_first.g_tracker.queue_head == u_second.g_tracker.queue_head);
      assert (u_first.g_tracker.queue_head_measured == u_second.g_tracker.queue_head_measured);
      assert (u_first.g_tracker.queue_read_ptr == u_second.g_tracker.queue_read_ptr);
      assert (u_first.g_tracker.queue_write_ptr == u_second.g_tracker.queue_write_ptr);
      assert (u_first.g_tracker.queue_primed == u_second.g_tracker.queue_primed);
      assert (u_first.g_tracker.queue_measured == u_second.g_tracker.queue_measured);
      assert (u_first.g_tracker.previous_phase == u_second.g_tracker.previous_phase);
      assert (u_first.g_tracker.slope_first == u_second.g_tracker.slope_first);
      assert (u_first.g_tracker.slope_valid_s26 == u_second.g_tracker.slope_valid_s26);
    end
    if (started) begin
      assert (u_first.g_tracker.pair_sum_s26 == u_second.g_tracker.pair_sum_s26);
    end
  end

  // The queue memory and the slope register have no reset. Both copies start
  // with the same contents, so that only the configuration can set them apart.
  always_comb begin
    if (!started) begin
      assume (u_first.g_tracker.pair_sum_s26 == u_second.g_tracker.pair_sum_s26);
    end
  end

  for (genvar entry = 0; entry < TRK_DELAY; entry++) begin : g_queue_lemma
    always_comb begin
      if (!started) begin
        assume (u_first.g_tracker.queue_mem[entry] == u_second.g_tracker.queue_mem[entry]);
      end else begin
        assert (u_first.g_tracker.queue_mem[entry] == u_second.g_tracker.queue_mem[entry]);
      end
    end
  end

  // Reachability: a preload on the marked beat, then a beat whose request differs
  logic preloaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preloaded <= 1'b0;
    end else if (valid && mark && cfg.preload_req) begin
      preloaded <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (preloaded && valid && !mark && cfg.preload_req != other_cfg.preload_req);
    end
  end

endmodule
