// Frequency tracker and NCO. We take the beat-to-beat advance of the unwrapped
// stage-1 phase on four tap lanes per polarization, sum it into a slope and
// push it into a D-deep queue. At cycle 1 of every beat the PI loop pops the
// slope of D beats earlier, updates the integrator and forms W, and the beat
// base advances by LANES * W of the previous beat, so back-to-back beats chain.
module lth_freq_tracker #(
    parameter int LANES = 128,
    parameter bit HAS_TRACKER = 1'b1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // few fields used, none without the tracker
    input lth_pkg::lth_cfg_t regs_all_cfg,
    input logic ingress_tracker_valid_s1,
    input logic ingress_tracker_mark_s1,
    input logic unwrap_tracker_valid_s25,
    input logic [lth_pkg::POLS-1:0][3:0][17:0] unwrap_tracker_phase_s25,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic tracker_stage1_valid_s2,
    output lth_pkg::lth_nco_t tracker_stage1_nco_s2,
    output lth_pkg::lth_nco_t tracker_ingress_nco_s2,
    output logic [lth_pkg::FREQ_W-1:0] tracker_regs_freq_s2,
    output logic tracker_regs_lock_s2,
    output logic tracker_regs_sat_s2,
    output logic tracker_regs_unlock_s2
);

  import lth_pkg::*;

  localparam int TAPS = 4;
  localparam int TAP_PHASE_W = THETA1_W + QUAD_W;
  localparam int PAIR_W = TAP_PHASE_W + 1;
  localparam int PAIRS = POLS * TAPS / 2;
  localparam int FRAC_W = INTEG_W - FREQ_W;
  localparam int SCALED_W = SLOPE_W + FRAC_W;
  localparam int KI_MIN = $clog2(LANES) + 3;
  localparam int KP_MIN = ($clog2(LANES) > 3) ? $clog2(LANES) - 2 : 1;
  localparam int INTEG_STEP_W = SCALED_W - KI_MIN;
  localparam int PROP_STEP_W = SCALED_W - KP_MIN;
  localparam int STEP_W = (INTEG_STEP_W > PROP_STEP_W) ? INTEG_STEP_W : PROP_STEP_W;
  localparam int SUM_W = ((STEP_W > INTEG_W) ? STEP_W : INTEG_W) + 2;
  localparam int LOG2_LANES = $clog2(LANES);
  localparam int QUEUE_PTR_W = $clog2(TRK_DELAY);
  localparam int LOCK_BLOCK = 256;
  localparam int LOCK_SHIFT = $clog2(LOCK_BLOCK);
  localparam int LOCK_COUNT_W = LOCK_SHIFT;
  localparam int LOCK_SUM_W = SLOPE_W + LOCK_SHIFT;
  localparam int LOCK_BOUND_W = LOCK_SUM_W + 2;

  localparam int SPLIT_W = SUM_W / 2;
  localparam int FREQ_TOP_W = SUM_W - FRAC_W - FREQ_W + 1;
  localparam int INTEG_TOP_W = SUM_W - INTEG_W + 1;
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = $signed({1'b1, {(INTEG_W - 1) {1'b0}}});
  localparam logic signed [FREQ_W-1:0] FREQ_MAX = {1'b0, {(FREQ_W - 1) {1'b1}}};
  localparam logic signed [FREQ_W-1:0] FREQ_MIN = $signed({1'b1, {(FREQ_W - 1) {1'b0}}});

  typedef struct packed {
    logic clamped;
    logic signed [FREQ_W-1:0] word;
  } freq_candidate_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the fraction bits only carry into W
  function automatic freq_candidate_t freq_clamp(logic signed [SUM_W-1:0] sum);
    logic [FREQ_TOP_W-1:0] top;
    freq_candidate_t candidate;
    top = sum[SUM_W-1:FRAC_W+FREQ_W-1];
    candidate.clamped = !((&top) | (~|top));
    if (candidate.clamped) begin
      candidate.word = top[FREQ_TOP_W-1] ? FREQ_MIN : FREQ_MAX;
    end else begin
      candidate.word = $signed(sum[FRAC_W+FREQ_W-1:FRAC_W]);
    end
    return candidate;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Both loop adds are carry selects, with the two upper halves formed while
  // the lower half resolves its carry, to fit the loop into one cycle
  /* verilator lint_off UNUSEDSIGNAL */  // the low bit of high_carry only injects the carry
  function automatic logic signed [SUM_W-1:0] carry_select_add(logic signed [SUM_W-1:0] left,
                                                               logic signed [SUM_W-1:0] right);
    logic [SPLIT_W:0] low;
    logic [SUM_W-SPLIT_W-1:0] high;
    logic [SUM_W-SPLIT_W:0] high_carry;
    low = {1'b0, left[SPLIT_W-1:0]} + {1'b0, right[SPLIT_W-1:0]};
    high = left[SUM_W-1:SPLIT_W] + right[SUM_W-1:SPLIT_W];
    high_carry = {left[SUM_W-1:SPLIT_W], 1'b1} + {right[SUM_W-1:SPLIT_W], 1'b1};
    return $signed({low[SPLIT_W] ? high_carry[SUM_W-SPLIT_W:1] : high, low[SPLIT_W-1:0]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  logic queue_push;
  logic [LOCK_COUNT_W-1:0] lock_count;
  logic signed [LOCK_SUM_W-1:0] lock_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  if (HAS_TRACKER) begin : g_tracker

    // Tap slopes, cycle 25
    logic [POLS-1:0][TAPS-1:0][TAP_PHASE_W-1:0] previous_phase;
    logic slope_first;
    logic slope_valid_s26;
    logic [PAIRS-1:0][PAIR_W-1:0] pair_sum_s26;
    logic [PAIRS-1:0][PAIR_W-1:0] pair_sum_s25;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pair_pol
      for (genvar half = 0; half < 2; half++) begin : g_pair_half
        logic signed [TAP_PHASE_W-1:0] advance_even;
        logic signed [TAP_PHASE_W-1:0] advance_odd;

        assign advance_even = $signed(
            unwrap_tracker_phase_s25[pol][2*half] - previous_phase[pol][2*half]
        );
        assign advance_odd = $signed(
            unwrap_tracker_phase_s25[pol][2*half+1] - previous_phase[pol][2*half+1]
        );
        assign pair_sum_s25[2*pol+half] = $unsigned(PAIR_W'(advance_even) + PAIR_W'(advance_odd));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        previous_phase <= '0;
        slope_first <= 1'b1;
        slope_valid_s26 <= 1'b0;
      end else begin
        slope_valid_s26 <= unwrap_tracker_valid_s25;
        if (unwrap_tracker_valid_s25) begin
          previous_phase <= unwrap_tracker_phase_s25;
          slope_first <= 1'b0;
        end
      end
    end

    // The first beat after reset has no predecessor, so its slope is zero
    always_ff @(posedge clk) begin
      if (unwrap_tracker_valid_s25 && slope_first) begin
        pair_sum_s26 <= '0;
      end else if (unwrap_tracker_valid_s25) begin
        pair_sum_s26 <= pair_sum_s25;
      end
    end

    // Slope sum, cycle 26
    logic signed [SLOPE_W-1:0] slope_s26;

    always_comb begin
      slope_s26 = '0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        slope_s26 = slope_s26 + SLOPE_W'($signed(pair_sum_s26[pair]));
      end
    end

    assign queue_push = slope_valid_s26;

    // Measurement queue
    logic [SLOPE_W-1:0] queue_mem[TRK_DELAY];
    logic [QUEUE_PTR_W-1:0] queue_write_ptr;
    logic [QUEUE_PTR_W-1:0] queue_read_ptr;
    logic [QUEUE_PTR_W-1:0] queue_read_next;
    logic queue_primed;
    logic queue_primed_next;
    logic queue_measured;
    logic queue_measured_next;
    logic queue_head_measured;
    logic queue_read_last;
    logic signed [SLOPE_W-1:0] queue_head;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_write_ptr <= '0;
      end else if (queue_push) begin
        queue_write_ptr <= queue_write_ptr + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_push) begin
        queue_mem[queue_write_ptr] <= $unsigned(slope_s26);
      end
    end

    // The first D pops return the preloaded zeros. Slope n sits in entry
    // n mod D, and beat k reads entry k mod D, which is the slope of k - D.
    assign queue_read_last = &queue_read_ptr;
    assign queue_read_next = queue_read_ptr + QUEUE_PTR_W'(ingress_tracker_valid_s1);
    assign queue_primed_next = queue_primed | (ingress_tracker_valid_s1 & queue_read_last);

    // Beat D pops the slope of beat 0, which has no predecessor, so only pops
    // from beat D + 1 on carry a measurement
    assign queue_measured_next = queue_measured | (ingress_tracker_valid_s1 & queue_primed);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_read_ptr <= '0;
        queue_primed   <= 1'b0;
        queue_measured <= 1'b0;
      end else if (ingress_tracker_valid_s1) begin
        queue_read_ptr <= queue_read_next;
        queue_primed   <= queue_primed_next;
        queue_measured <= queue_measured_next;
      end
    end

    // We refill the head from the memory every cycle, one beat ahead, to keep
    // the memory read out of the loop path. The slope is written at least
    // four cycles before the head picks it up, so no bypass is needed.
    logic [SLOPE_W-1:0] queue_next;

    assign queue_next = queue_mem[queue_read_next];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_head <= '0;
        queue_head_measured <= 1'b0;
      end else if (queue_primed_next) begin
        queue_head <= $signed(queue_next);
        queue_head_measured <= queue_measured_next;
      end else begin
        queue_head <= '0;
        queue_head_measured <= 1'b0;
      end
    end

    // Beat configuration
    // We read the active configuration directly. It changes only in cycle 1
    // of a marked beat, so here it always belongs to the beat at hand, and the
    // select of a captured copy stays out of the loop path.
    logic beat_preload;

    assign beat_preload = ingress_tracker_valid_s1 & ingress_tracker_mark_s1 &
        regs_all_cfg.preload_req;

    // Loop gains
    // The steps are only as wide as the smallest legal KI and KP need, as
    // lth_regs refuses smaller gains and the checker asserts it.
    logic signed [SCALED_W-1:0] delta_scaled;
    /* verilator lint_off UNUSEDSIGNAL */  // above the step width only sign copies remain
    logic signed [SCALED_W-1:0] integ_shifted;
    logic signed [SCALED_W-1:0] prop_shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [SUM_W-1:0] integ_step;
    logic signed [SUM_W-1:0] prop_step;

    assign delta_scaled  = $signed({queue_head, FRAC_W'(0)});
    assign integ_shifted = delta_scaled >>> regs_all_cfg.ki;
    assign prop_shifted  = delta_scaled >>> regs_all_cfg.kp;

    always_comb begin
      integ_step = '0;
      prop_step  = '0;
      if (regs_all_cfg.trk_en) begin
        integ_step = SUM_W'($signed(integ_shifted[INTEG_STEP_W-1:0]));
      end
      if (regs_all_cfg.trk_en && regs_all_cfg.kp != '0) begin
        prop_step = SUM_W'($signed(prop_shifted[PROP_STEP_W-1:0]));
      end
    end

    // Integrator and frequency word
    // Both steps carry the sign of the slope, so whenever the integrator clamps,
    // W computed from the unclamped sum lands on the same rail as W from the
    // clamped one. We take W from the unclamped sum, which needs one add only.
    logic signed [INTEG_W-1:0] integ;
    logic signed [SUM_W-1:0] integ_sum;
    logic signed [SUM_W-1:0] carry_save_sum;
    logic signed [SUM_W-1:0] carry_save_carry;
    logic [INTEG_TOP_W-1:0] integ_top;
    logic integ_high;
    logic integ_low;
    logic signed [SUM_W-1:0] freq_sum;
    freq_candidate_t freq_loop;
    logic signed [INTEG_W-1:0] integ_next;
    logic signed [FREQ_W-1:0] freq_next;
    logic beat_sat;

    assign integ_sum = carry_select_add(SUM_W'(integ), integ_step);
    assign integ_top = integ_sum[SUM_W-1:INTEG_W-1];
    assign integ_high = !integ_top[INTEG_TOP_W-1] & (|integ_top);
    assign integ_low = integ_top[INTEG_TOP_W-1] & !(&integ_top);

    // Synthesis would otherwise chain a second adder behind integ_sum, so we
    // reduce the three terms of W to two by hand
    assign carry_save_sum = SUM_W'(integ) ^ integ_step ^ prop_step;
    assign carry_save_carry = ((SUM_W'(integ) & integ_step) | (SUM_W'(integ) & prop_step) |
        (integ_step & prop_step)) <<< 1;

    assign freq_sum = carry_select_add(carry_save_sum, carry_save_carry);
    assign freq_loop = freq_clamp(freq_sum);

    always_comb begin
      if (beat_preload) begin
        integ_next = $signed({regs_all_cfg.preload, FRAC_W'(0)});
      end else if (integ_high) begin
        integ_next = INTEG_MAX;
      end else if (integ_low) begin
        integ_next = INTEG_MIN;
      end else begin
        integ_next = INTEG_W'(integ_sum);
      end
    end

    assign freq_next = beat_preload ? regs_all_cfg.preload : freq_loop.word;

    assign beat_sat  = !beat_preload & (integ_high | integ_low | freq_loop.clamped);

    // Lock detector
    // The block average |sum >>> 8| <= LOCK_THR is the same as
    // -256 * LOCK_THR <= sum < 256 * (LOCK_THR + 1). We test both bounds on
    // the running sum that includes this beat's slope.
    logic lock_enable;
    logic lock_step;
    logic lock_block_end;
    logic signed [LOCK_BOUND_W-1:0] lock_sum_added;
    logic signed [LOCK_SUM_W-1:0] lock_sum_next;
    logic [LOCK_COUNT_W-1:0] lock_count_next;
    logic signed [LOCK_BOUND_W-1:0] lock_low_bound;
    logic signed [LOCK_BOUND_W-1:0] lock_high_bound;
    logic signed [LOCK_BOUND_W-1:0] lock_low_margin;
    logic signed [LOCK_BOUND_W-1:0] lock_high_margin;
    logic lock_in_band;
    logic lock;
    logic lock_next;
    logic beat_unlock;

    assign lock_enable = regs_all_cfg.trk_en & !beat_preload;
    assign lock_step = lock_enable & queue_head_measured;
    assign lock_block_end = lock_step & (&lock_count);

    assign lock_low_bound = LOCK_BOUND_W'($signed({1'b0, regs_all_cfg.lock_thr, LOCK_SHIFT'(0)}));
    assign lock_high_bound = lock_low_bound + LOCK_BOUND_W'(LOCK_BLOCK);
    assign lock_sum_added = LOCK_BOUND_W'(lock_sum) + LOCK_BOUND_W'(queue_head);
    assign lock_low_margin = lock_sum_added + lock_low_bound;
    assign lock_high_margin = lock_sum_added - lock_high_bound;
    assign lock_in_band = !lock_low_margin[LOCK_BOUND_W-1] & lock_high_margin[LOCK_BOUND_W-1];

    always_comb begin
      lock_sum_next = lock_sum;
      lock_count_next = lock_count;
      lock_next = lock;
      if (!lock_enable || lock_block_end) begin
        lock_sum_next   = '0;
        lock_count_next = '0;
      end else if (lock_step) begin
        lock_sum_next   = LOCK_SUM_W'(lock_sum_added);
        lock_count_next = lock_count + 1'b1;
      end
      if (!lock_enable) begin
        lock_next = 1'b0;
      end else if (lock_block_end) begin
        lock_next = lock_in_band;
      end
    end

    assign beat_unlock = lock & !lock_next;

    // Loop state and NCO words, cycle 2
    logic signed [FREQ_W-1:0] freq;
    logic [ANGLE_W-1:0] base;
    logic [ANGLE_W-1:0] base_step;
    logic valid_s2;
    logic sat_s2;
    logic unlock_s2;

    assign base_step = {{(ANGLE_W - FREQ_W) {freq[FREQ_W-1]}}, freq} << LOG2_LANES;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        integ <= '0;
        freq <= '0;
        base <= '0;
        lock_sum <= '0;
        lock_count <= '0;
        lock <= 1'b0;
      end else if (ingress_tracker_valid_s1) begin
        integ <= integ_next;
        freq <= freq_next;
        base <= base + base_step;
        lock_sum <= lock_sum_next;
        lock_count <= lock_count_next;
        lock <= lock_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s2 <= 1'b0;
        sat_s2 <= 1'b0;
        unlock_s2 <= 1'b0;
      end else begin
        valid_s2 <= ingress_tracker_valid_s1;
        sat_s2 <= ingress_tracker_valid_s1 & beat_sat;
        unlock_s2 <= ingress_tracker_valid_s1 & beat_unlock;
      end
    end

    assign tracker_stage1_valid_s2 = valid_s2;
    assign tracker_stage1_nco_s2.base = base;
    assign tracker_stage1_nco_s2.freq = freq;
    assign tracker_ingress_nco_s2 = tracker_stage1_nco_s2;
    assign tracker_regs_freq_s2 = $unsigned(freq);
    assign tracker_regs_lock_s2 = lock;
    assign tracker_regs_sat_s2 = sat_s2;
    assign tracker_regs_unlock_s2 = unlock_s2;

  end else begin : g_no_tracker

    logic valid_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s2 <= 1'b0;
      end else begin
        valid_s2 <= ingress_tracker_valid_s1;
      end
    end

    assign queue_push = 1'b0;
    assign lock_count = '0;
    assign lock_sum = '0;
    assign tracker_stage1_valid_s2 = valid_s2;
    assign tracker_stage1_nco_s2 = '0;
    assign tracker_ingress_nco_s2 = '0;
    assign tracker_regs_freq_s2 = '0;
    assign tracker_regs_lock_s2 = 1'b0;
    assign tracker_regs_sat_s2 = 1'b0;
    assign tracker_regs_unlock_s2 = 1'b0;

  end

endmodule
