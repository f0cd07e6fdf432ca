// Formal harness: a commit changes every stage's copy of the configuration
// from its marked beat on, and earlier beats keep the old one. The registers,
// the tracker and the tap engine are the real ones, and a delay line stands in
// for the transforms and the filter.
module commit_formal
  import lth_eq_pkg::*;
  import lth_eq_tracker_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        in_valid,
    input logic [RING_IDX_W-1:0] pick_entry
);

  localparam int T_TRACKER = t_tracker_in(LANES);
  localparam int T_ENGINE = t_error(LANES);
  localparam int SPAN = grad_span(LANES);

  // Stage copies: the cycle after acceptance in which the marked beat loads them
  localparam int T_LOOP = T_TRACKER;
  localparam int T_RING = T_TRACKER + 2;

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

  // Registers
  lth_eq_cfg_t cfg;
  logic mark;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic load_write;
  logic [1:0] load_filter;
  logic [TAP_INDEX_W-1:0] load_index;
  logic load_imag;
  logic signed [HT_W-1:0] load_value;
  logic tap_set;
  logic [1:0] tap_filter;
  logic [TAP_INDEX_W-1:0] tap_index;
  lth_eq_ttap_t engine_tap;
  logic init_pending;
  logic update;
  logic tap_sat;

  lth_eq_regs #(
      .LANES(LANES)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_valid               (in_valid),
      .paddr                  (paddr),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .irq                    (irq),
      .regs_all_cfg           (cfg),
      .regs_ingress_mark_s0   (mark),
      .regs_adapt_load_write  (load_write),
      .regs_adapt_load_filter (load_filter),
      .regs_adapt_load_index  (load_index),
      .regs_adapt_load_imag   (load_imag),
      .regs_adapt_load_value  (load_value),
      .regs_adapt_tap_set     (tap_set),
      .regs_adapt_tap_filter  (tap_filter),
      .regs_adapt_tap_index   (tap_index),
      .adapt_regs_tap         (engine_tap),
      .adapt_regs_init_pending(init_pending),
      .adapt_regs_update      (update),
      .adapt_regs_tap_sat     (tap_sat),
      .tracker_regs_j         ('0),
      .tracker_regs_valid     (1'b0),
      .tracker_regs_sat_count ('0),
      .tracker_regs_out_sat   (1'b0),
      .tracker_regs_j_sat     (1'b0),
      .tracker_regs_mon_valid (1'b0),
      .tracker_regs_mon_pow   ('0),
      .tracker_regs_mon_err   ('0),
      .tracker_regs_mon_xcorr ('0),
      .tracker_regs_xcorr_high(1'b0)
  );

  // Beats by cycle since acceptance, with the mark
  logic [T_ENGINE+1:1] valid_history;
  logic [T_ENGINE+1:1] mark_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history <= '0;
    end else begin
      valid_history <= {valid_history[T_ENGINE:1], in_valid};
      mark_history <= {mark_history[T_ENGINE:1], mark};
    end
  end

  // Tracker and engine
  logic out_valid;
  lth_eq_smp_t [POLS-1:0][LANES-1:0] out_sym;
  logic adapt_valid;
  logic adapt_mark;
  lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] adapt_err;
  lth_eq_j_t adapt_j;
  lth_eq_j_t regs_j;
  logic [POLS-1:0][$clog2(LANES+1)-1:0] sat_count;
  logic out_sat;
  logic j_sat;
  logic mon_valid;
  logic [POLS-1:0][CNT_W-1:0] mon_pow;
  logic [POLS-1:0][CNT_W-1:0] mon_err;
  logic [CNT_W-1:0] mon_xcorr;
  logic xcorr_high;

  lth_eq_pol_tracker #(
      .LANES(LANES)
  ) u_tracker (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (cfg),
      .in_valid               (valid_history[T_TRACKER]),
      .in_mark                (mark_history[T_TRACKER]),
      .in_z                   ('0),
      .out_valid              (out_valid),
      .out_sym                (out_sym),
      .tracker_adapt_valid    (adapt_valid),
      .tracker_adapt_mark     (adapt_mark),
      .tracker_adapt_err      (adapt_err),
      .tracker_adapt_j        (adapt_j),
      .tracker_regs_j         (regs_j),
      .tracker_regs_sat_count (sat_count),
      .tracker_regs_out_sat   (out_sat),
      .tracker_regs_j_sat     (j_sat),
      .tracker_regs_mon_valid (mon_valid),
      .tracker_regs_mon_pow   (mon_pow),
      .tracker_regs_mon_err   (mon_err),
      .tracker_regs_mon_xcorr (mon_xcorr),
      .tracker_regs_xcorr_high(xcorr_high)
  );

  logic filter_write;
  logic [$clog2(4*LANES)-1:0] filter_write_bin;
  lth_eq_ftap_t [FILTERS-1:0] filter_write_taps;
  logic filter_swap;
  logic [BEAT_W-1:0] filter_swap_beat;

  lth_eq_adapt #(
      .LANES(LANES)
  ) u_adapt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (cfg),
      .tracker_adapt_valid    (adapt_valid),
      .tracker_adapt_mark     (adapt_mark),
      .tracker_adapt_err      (adapt_err),
      .tracker_adapt_j        (adapt_j),
      .ingress_adapt_valid    (adapt_valid),
      .ingress_adapt_smp      ('0),
      .regs_adapt_load_write  (load_write),
      .regs_adapt_load_filter (load_filter),
      .regs_adapt_load_index  (load_index),
      .regs_adapt_load_imag   (load_imag),
      .regs_adapt_load_value  (load_value),
      .regs_adapt_tap_set     (tap_set),
      .regs_adapt_tap_filter  (tap_filter),
      .regs_adapt_tap_index   (tap_index),
      .adapt_regs_tap         (engine_tap),
      .adapt_filter_write     (filter_write),
      .adapt_filter_write_bin (filter_write_bin),
      .adapt_filter_write_taps(filter_write_taps),
      .adapt_filter_swap      (filter_swap),
      .adapt_filter_swap_beat (filter_swap_beat),
      .adapt_regs_init_pending(init_pending),
      .adapt_regs_update      (update),
      .adapt_regs_tap_sat     (tap_sat)
  );

  // The fields that some stage copies, with one ring entry that the solver
  // picks for the whole run
  typedef struct packed {
    logic adapt_h;
    logic adapt_j;
    logic phase_en;
    logic [MU_W-1:0] mu_h;
    logic [MU_W-1:0] mu_j;
    logic [MU_P_W-1:0] mu_p;
    logic [RING_SHIFT_W-1:0] ring_shift;
    logic [NTAPS_W-1:0] ntaps;
    logic [PERIOD_W-1:0] period;
    logic [MON_BLOCK_W-1:0] mon_block;
    logic [CNT_W-1:0] xcorr_thr;
    logic [R2_W-1:0] ring_entry;
  } view_t;

  logic [RING_IDX_W-1:0] entry;

  always_ff @(posedge clk) begin
    entry <= entry;
  end

  always_comb begin
    assume (pick_entry == entry);
  end

  function automatic view_t view(lth_eq_cfg_t value, logic [RING_IDX_W-1:0] index);
    view_t result;

    result.adapt_h = value.adapt_h;
    result.adapt_j = value.adapt_j;
    result.phase_en = value.phase_en;
    result.mu_h = value.mu_h;
    result.mu_j = value.mu_j;
    result.mu_p = value.mu_p;
    result.ring_shift = value.ring_shift;
    result.ntaps = value.ntaps;
    result.period = value.period;
    result.mon_block = value.mon_block;
    result.xcorr_thr = value.xcorr_thr;
    result.ring_entry = value.ring[index];
    return result;
  endfunction

  // A beat's configuration is the active one, unless a marked beat accepted
  // after it has changed that, in which case it is the one before
  view_t active_cfg;
  view_t previous_cfg;
  logic [T_ENGINE+1:1] mark_behind;

  assign active_cfg = view(cfg, entry);

  always_ff @(posedge clk) begin
    if (mark) begin
      previous_cfg <= active_cfg;
    end
  end

  always_comb begin
    for (int age = 1; age <= T_ENGINE + 1; age++) begin
      mark_behind[age] = 1'b0;
      for (int other = 1; other < age; other++) begin
        if (mark_history[other]) begin
          mark_behind[age] = 1'b1;
        end
      end
    end
  end

  function automatic view_t beat_cfg(int age);
    return mark_behind[age] ? previous_cfg : active_cfg;
  endfunction

  // Properties: the copy that a beat reads at each stage. One copy of the
  // ring table serves the lanes of both polarizations, and one tap window all
  // four filters. A free entry stands for the whole ring table.
  always_comb begin
    if (started && rst_n) begin
      if (valid_history[T_LOOP+1]) begin
        assert (u_tracker.u_loop.cfg_s1.adapt_j == beat_cfg(T_LOOP + 1).adapt_j);
        assert (u_tracker.u_loop.cfg_s1.phase_en == beat_cfg(T_LOOP + 1).phase_en);
        assert (u_tracker.u_loop.cfg_s1.mu_j == beat_cfg(T_LOOP + 1).mu_j);
        assert (u_tracker.u_loop.cfg_s1.mu_p == beat_cfg(T_LOOP + 1).mu_p);
      end
      for (int stage = 2; stage < S_GRAD; stage++) begin
        if (valid_history[T_LOOP+stage]) begin
          assert (u_tracker.u_loop.cfg_pipe[stage].adapt_j == beat_cfg(T_LOOP + stage).adapt_j);
          assert (u_tracker.u_loop.cfg_pipe[stage].phase_en == beat_cfg(T_LOOP + stage).phase_en);
          assert (u_tracker.u_loop.cfg_pipe[stage].mu_j == beat_cfg(T_LOOP + stage).mu_j);
          assert (u_tracker.u_loop.cfg_pipe[stage].mu_p == beat_cfg(T_LOOP + stage).mu_p);
        end
      end
      if (valid_history[T_RING+1]) begin
        assert (u_tracker.ring_s3[entry] == beat_cfg(T_RING + 1).ring_entry);
        assert (u_tracker.ring_shift_s3 == beat_cfg(T_RING + 1).ring_shift);
        assert (u_tracker.u_monitor.cfg_s3.block == beat_cfg(T_RING + 1).mon_block);
        assert (u_tracker.u_monitor.cfg_s3.threshold == beat_cfg(T_RING + 1).xcorr_thr);
      end
      if (valid_history[T_ENGINE]) begin
        assert (adapt_valid);
        assert (u_adapt.cfg_s0.adapt_h == beat_cfg(T_ENGINE).adapt_h);
        assert (u_adapt.cfg_s0.mu_h == beat_cfg(T_ENGINE).mu_h);
        assert (u_adapt.cfg_s0.ntaps == beat_cfg(T_ENGINE).ntaps);
        assert (u_adapt.cfg_s0.period == beat_cfg(T_ENGINE).period);
      end
    end
  end

  // Lemmas for the induction. At most one marked beat is inside, the
  // registers count it, and a copy holds the previous configuration until
  // the marked beat reaches it.
  always_comb begin
    if (started && rst_n) begin
      assert ($countones(mark_history[T_ENGINE:1]) <= 1);
      assert ((mark_history & ~valid_history) == '0);
      for (int age = 1; age <= T_ENGINE; age++) begin
        if (mark_history[age]) begin
          assert (u_regs.mark_count == 5'(T_ENGINE + 1 - age));
        end
      end
      if (mark_history[T_ENGINE:1] == '0) begin
        assert (u_regs.mark_count == '0);
      end
      for (int stage = 1; stage <= S_ENGINE; stage++) begin
        assert (u_tracker.beat_valid[stage] == valid_history[T_TRACKER+stage]);
        assert (u_tracker.beat_mark[stage] == mark_history[T_TRACKER+stage]);
      end
      assert (u_tracker.u_loop.cfg_s1.adapt_j == beat_cfg(T_LOOP + 1).adapt_j);
      assert (u_tracker.u_loop.cfg_s1.phase_en == beat_cfg(T_LOOP + 1).phase_en);
      assert (u_tracker.u_loop.cfg_s1.mu_j == beat_cfg(T_LOOP + 1).mu_j);
      assert (u_tracker.u_loop.cfg_s1.mu_p == beat_cfg(T_LOOP + 1).mu_p);
      assert (u_tracker.ring_s3[entry] == beat_cfg(T_RING + 1).ring_entry);
      assert (u_tracker.ring_shift_s3 == beat_cfg(T_RING + 1).ring_shift);
      assert (u_tracker.u_monitor.cfg_s3.block == beat_cfg(T_RING + 1).mon_block);
      assert (u_tracker.u_monitor.cfg_s3.threshold == beat_cfg(T_RING + 1).xcorr_thr);
      assert (u_adapt.cfg_q.adapt_h == beat_cfg(T_ENGINE + 1).adapt_h);
      assert (u_adapt.cfg_q.mu_h == beat_cfg(T_ENGINE + 1).mu_h);
      assert (u_adapt.cfg_q.ntaps == beat_cfg(T_ENGINE + 1).ntaps);
      assert (u_adapt.cfg_q.period == beat_cfg(T_ENGINE + 1).period);
    end
  end

  // Reachability: a beat that reaches the engine ahead of a commit
  always_comb begin
    if (started && rst_n) begin
      cover (valid_history[T_ENGINE] && mark_behind[T_ENGINE] && active_cfg != previous_cfg);
    end
  end

endmodule
