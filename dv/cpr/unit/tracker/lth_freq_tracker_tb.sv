// Closed-loop unit testbench of the frequency tracker
module lth_freq_tracker_tb #(
    parameter int LANES = 128,
    parameter bit HAS_TRACKER = 1'b1
);

  import lth_pkg::*;

  localparam int D = TRK_DELAY;
  localparam int LOG2_LANES = $clog2(LANES);
  localparam int KI_MIN = LOG2_LANES + 3;
  localparam int KP_MIN = (LOG2_LANES - 2 > 1) ? LOG2_LANES - 2 : 1;
  localparam int GAIN_MAX = 24;
  localparam int TAPS = 4;
  localparam int PHASES_W = POLS * TAPS * 18;
  localparam int MAX_BEATS = 16384;
  localparam int PHASE_DELAY = 24;
  localparam int COMMIT_SPACING = 60;
  localparam int MIN_SLOPE_MARGIN = 3;
  localparam int PULL_IN_FREQ = 27340;
  localparam int LOCK_BLOCK = 256;
  localparam int LOCK_THR_RESET = 30000;
  localparam longint TURN24 = 64'sd1 << 24;
  localparam longint TURN18 = 64'sd1 << 18;
  localparam longint INTEG_MAX = (64'sd1 <<< 31) - 1;
  localparam longint INTEG_MIN = -(64'sd1 <<< 31);

  // DUT
  logic clk;
  logic rst_n;
  lth_cfg_t regs_all_cfg;
  logic ingress_tracker_valid_s1;
  logic ingress_tracker_mark_s1;
  logic unwrap_tracker_valid_s25;
  logic [POLS-1:0][TAPS-1:0][17:0] unwrap_tracker_phase_s25;
  logic tracker_stage1_valid_s2;
  lth_nco_t tracker_stage1_nco_s2;
  lth_nco_t tracker_ingress_nco_s2;
  logic [FREQ_W-1:0] tracker_regs_freq_s2;
  logic tracker_regs_lock_s2;
  logic tracker_regs_sat_s2;
  logic tracker_regs_unlock_s2;

  lth_freq_tracker #(
      .LANES(LANES),
      .HAS_TRACKER(HAS_TRACKER)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_tracker_valid_s1(ingress_tracker_valid_s1),
      .ingress_tracker_mark_s1(ingress_tracker_mark_s1),
      .unwrap_tracker_valid_s25(unwrap_tracker_valid_s25),
      .unwrap_tracker_phase_s25(unwrap_tracker_phase_s25),
      .tracker_stage1_valid_s2(tracker_stage1_valid_s2),
      .tracker_stage1_nco_s2(tracker_stage1_nco_s2),
      .tracker_ingress_nco_s2(tracker_ingress_nco_s2),
      .tracker_regs_freq_s2(tracker_regs_freq_s2),
      .tracker_regs_lock_s2(tracker_regs_lock_s2),
      .tracker_regs_sat_s2(tracker_regs_sat_s2),
      .tracker_regs_unlock_s2(tracker_regs_unlock_s2)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Traffic and configuration
  int cycle;
  int beats;
  int valid_percent;
  int long_gap_percent;
  int gap_left;
  lth_cfg_t cfg_active;
  lth_cfg_t cfg_next;
  bit commit_pending;
  int last_commit_cycle;
  int commit_beat;

  // Plant: carrier frequency per beat, NCO words seen, serial unwrapper
  int plant_freq;
  int noise_amp;
  int beat_freq[MAX_BEATS];
  bit nco_seen[MAX_BEATS];
  int nco_base[MAX_BEATS];
  int nco_freq[MAX_BEATS];
  longint carrier[POLS];
  int plant_next_beat;
  int unwrap_theta[POLS];
  int unwrap_quad[POLS];
  int due_cycle[$];
  int due_beat[$];
  int phase_cycle[MAX_BEATS];

  // Reference loop
  longint ref_integ;
  int ref_freq;
  int ref_base;
  longint ref_lock_sum;
  int ref_lock_count;
  bit ref_lock;
  int ref_delta[MAX_BEATS];
  int ref_delta_known;
  int ref_prev_phase[POLS][TAPS];
  int min_margin;

  // Expectation for the next sample
  bit exp_valid;
  int exp_beat;
  int exp_base;
  int exp_freq;
  bit exp_lock;
  bit exp_sat;
  bit exp_unlock;
  int held_base;
  int held_freq;
  bit held_lock;

  // Observed per beat
  int obs_freq[MAX_BEATS];
  bit obs_lock[MAX_BEATS];
  bit obs_sat[MAX_BEATS];
  bit obs_unlock[MAX_BEATS];

  // Results
  string test_name;
  string prefix;
  int test_errors;
  int tests_passed;
  int tests_failed;

  function automatic int wrap(longint value, longint modulus);
    longint reduced;
    reduced = value % modulus;
    if (reduced < 0) reduced += modulus;
    if (reduced >= modulus / 2) reduced -= modulus;
    return int'(reduced);
  endfunction

  function automatic int modulo(longint value, longint modulus);
    longint reduced;
    reduced = value % modulus;
    if (reduced < 0) reduced += modulus;
    return int'(reduced);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic void error(string message);
    test_errors++;
    if (test_errors <= 10) $display("ERROR: %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic lth_cfg_t loop_cfg(bit trk_en, int ki, int kp);
    lth_cfg_t cfg;
    cfg = CFG_RESET;
    cfg.trk_en = trk_en;
    cfg.ki = 5'(ki);
    cfg.kp = 5'(kp);
    cfg.lock_thr = 16'(LOCK_THR_RESET);
    return cfg;
  endfunction

  // Spec reference: slope of a beat from the phases handed to the tracker
  function automatic void reference_slope(int beat, logic [POLS-1:0][TAPS-1:0][17:0] phase);
    int sum;
    sum = 0;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        sum += wrap(longint'(phase[pol][tap]) - ref_prev_phase[pol][tap], TURN18);
        ref_prev_phase[pol][tap] = int'(phase[pol][tap]);
      end
    end
    if (beat != ref_delta_known) error($sformatf("slope of beat %0d out of order", beat));
    ref_delta[beat] = (beat == 0) ? 0 : sum;
    ref_delta_known = beat + 1;
  endfunction

  // Spec reference: loop update of one beat
  function automatic void reference_beat(int beat, bit marked, lth_cfg_t cfg);
    int delta;
    longint proportional;
    longint word;
    bit old_lock;
    exp_base = ref_base;
    exp_sat = 1'b0;
    old_lock = ref_lock;
    delta = 0;
    if (beat >= D) begin
      if (beat - D >= ref_delta_known) begin
        error($sformatf("slope of beat %0d missing when beat %0d pops", beat - D, beat));
      end else begin
        delta = ref_delta[beat-D];
        if (cycle - phase_cycle[beat-D] < min_margin) min_margin = cycle - phase_cycle[beat-D];
      end
    end
    if (!HAS_TRACKER) begin
      ref_freq = 0;
    end else if (marked && cfg.preload_req) begin
      ref_integ = longint'($signed(cfg.preload)) * 65536;
      ref_freq  = int'($signed(cfg.preload));
    end else begin
      if (cfg.trk_en) begin
        ref_integ = ref_integ + ((longint'(delta) * 65536) >>> cfg.ki);
        if (ref_integ > INTEG_MAX) begin
          ref_integ = INTEG_MAX;
          exp_sat   = 1'b1;
        end else if (ref_integ < INTEG_MIN) begin
          ref_integ = INTEG_MIN;
          exp_sat   = 1'b1;
        end
      end
      proportional = (cfg.trk_en && cfg.kp != 0) ? (longint'(delta) * 65536) >>> cfg.kp : 0;
      word = (ref_integ + proportional) >>> 16;
      if (word > 32767) begin
        word = 32767;
        exp_sat = 1'b1;
      end else if (word < -32768) begin
        word = -32768;
        exp_sat = 1'b1;
      end
      ref_freq = int'(word);
    end

    // Lock detector over blocks of measured slopes
    if (!HAS_TRACKER || !cfg.trk_en || (marked && cfg.preload_req)) begin
      ref_lock_sum = 0;
      ref_lock_count = 0;
      ref_lock = 1'b0;
    end else if (beat - D >= 1) begin
      ref_lock_sum += longint'(delta);
      ref_lock_count++;
      if (ref_lock_count == LOCK_BLOCK) begin
        longint average;
        average = ref_lock_sum >>> 8;
        ref_lock = (average < 0 ? -average : average) <= longint'(cfg.lock_thr);
        ref_lock_sum = 0;
        ref_lock_count = 0;
      end
    end
    exp_freq   = ref_freq;
    exp_lock   = ref_lock;
    exp_unlock = old_lock && !ref_lock;
    ref_base   = modulo(longint'(ref_base) + longint'(LANES) * ref_freq, TURN24);
  endfunction

  // Plant: unwrapped stage-1 phase of the tap lanes of one beat
  function automatic logic [POLS-1:0][TAPS-1:0][17:0] plant_phase(int beat);
    logic [POLS-1:0][TAPS-1:0][17:0] phase;
    if (!nco_seen[beat]) error($sformatf("plant needs the NCO words of beat %0d", beat));
    if (beat != plant_next_beat) error($sformatf("plant skipped to beat %0d", beat));
    plant_next_beat = beat + 1;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint residual;
        int theta;
        int step;
        residual = carrier[pol] + longint'(lane) * beat_freq[beat]
            - nco_base[beat] - longint'(lane) * nco_freq[beat];
        residual = modulo(residual, TURN24);
        theta = int'((residual + 32) >>> 6);
        if (noise_amp > 0) theta += random_range(-noise_amp, noise_amp);
        theta = wrap(theta, 65536);
        step  = theta - unwrap_theta[pol];
        if (step < -32768) unwrap_quad[pol] = (unwrap_quad[pol] + 1) % 4;
        else if (step >= 32768) unwrap_quad[pol] = (unwrap_quad[pol] + 3) % 4;
        unwrap_theta[pol] = theta;
        if (lane % (LANES / 4) == 0) begin
          phase[pol][lane/(LANES/4)] = 18'(modulo(theta + unwrap_quad[pol] * 65536, TURN18));
        end
      end
      carrier[pol] = modulo(carrier[pol] + longint'(LANES) * beat_freq[beat], TURN24);
    end
    return phase;
  endfunction

  // Sample the outputs of the last edge
  function automatic void check_outputs();
    if (tracker_stage1_valid_s2 !== exp_valid) begin
      error($sformatf("valid %b, expected %b", tracker_stage1_valid_s2, exp_valid));
    end
    if (exp_valid) begin
      if (tracker_stage1_nco_s2.base !== ANGLE_W'(exp_base)
          || tracker_stage1_nco_s2.freq !== FREQ_W'(exp_freq)) begin
        error($sformatf(
              "beat %0d NCO base %0d W %0d, expected %0d %0d",
              exp_beat,
              tracker_stage1_nco_s2.base,
              int'($signed(
                  tracker_stage1_nco_s2.freq
              )),
              exp_base,
              exp_freq
              ));
      end
      if (tracker_regs_lock_s2 !== exp_lock || tracker_regs_sat_s2 !== exp_sat
          || tracker_regs_unlock_s2 !== exp_unlock) begin
        error($sformatf(
              "beat %0d lock %b sat %b unlock %b, expected %b %b %b",
              exp_beat,
              tracker_regs_lock_s2,
              tracker_regs_sat_s2,
              tracker_regs_unlock_s2,
              exp_lock,
              exp_sat,
              exp_unlock
              ));
      end
      nco_seen[exp_beat] = 1'b1;
      nco_base[exp_beat] = int'(tracker_stage1_nco_s2.base);
      nco_freq[exp_beat] = int'($signed(tracker_stage1_nco_s2.freq));
      obs_freq[exp_beat] = int'($signed(tracker_regs_freq_s2));
      obs_lock[exp_beat] = tracker_regs_lock_s2;
      obs_sat[exp_beat] = tracker_regs_sat_s2;
      obs_unlock[exp_beat] = tracker_regs_unlock_s2;
      held_base = exp_base;
      held_freq = exp_freq;
      held_lock = exp_lock;
    end else begin
      if (tracker_regs_sat_s2 !== 1'b0 || tracker_regs_unlock_s2 !== 1'b0) begin
        error("event without a beat");
      end
      if (tracker_stage1_nco_s2.base !== ANGLE_W'(held_base)
          || tracker_stage1_nco_s2.freq !== FREQ_W'(held_freq)
          || tracker_regs_lock_s2 !== held_lock) begin
        error("NCO words or lock moved without a beat");
      end
    end
    if (tracker_ingress_nco_s2 !== tracker_stage1_nco_s2) error("NCO words differ between ports");
    if (tracker_regs_freq_s2 !== tracker_stage1_nco_s2.freq) error("FREQ differs from W");
  endfunction

  // Drive the inputs of the coming edge
  function automatic void drive_inputs(bit allow_beat);
    bit beat_now;
    unwrap_tracker_valid_s25 = 1'b0;
    unwrap_tracker_phase_s25 = PHASES_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (due_cycle.size() > 0 && due_cycle[0] == cycle) begin
      int beat;
      beat = due_beat.pop_front();
      void'(due_cycle.pop_front());
      unwrap_tracker_valid_s25 = 1'b1;
      unwrap_tracker_phase_s25 = plant_phase(beat);
      phase_cycle[beat] = cycle;
      reference_slope(beat, unwrap_tracker_phase_s25);
    end

    if (gap_left > 0) begin
      gap_left--;
      beat_now = 1'b0;
    end else if (allow_beat && random_range(0, 99) < long_gap_percent) begin
      gap_left = random_range(1, 80);
      beat_now = 1'b0;
    end else begin
      beat_now = allow_beat && random_range(0, 99) < valid_percent;
    end

    ingress_tracker_valid_s1 = beat_now;
    ingress_tracker_mark_s1 = beat_now ? 1'b0 : 1'($urandom);
    exp_valid = beat_now;
    if (beat_now) begin
      if (commit_pending && cycle - last_commit_cycle >= COMMIT_SPACING) begin
        commit_pending = 1'b0;
        last_commit_cycle = cycle;
        cfg_active = cfg_next;
        commit_beat = beats;
        ingress_tracker_mark_s1 = 1'b1;
      end
      regs_all_cfg = cfg_active;
      beat_freq[beats] = plant_freq;
      exp_beat = beats;
      reference_beat(beats, ingress_tracker_mark_s1, cfg_active);
      if (beats > 0) begin
        due_cycle.push_back(cycle + PHASE_DELAY);
        due_beat.push_back(beats - 1);
      end
      beats++;
    end
  endfunction

  task automatic tick(bit allow_beat);
    @(negedge clk);
    check_outputs();
    cycle++;
    drive_inputs(allow_beat);
  endtask

  // Run until the given number of beats has been issued and observed
  task automatic run_to(int target);
    while (beats < target) tick(1'b1);
    tick(1'b0);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick(1'b0);
  endtask

  task automatic commit(lth_cfg_t cfg);
    cfg_next = cfg;
    commit_pending = 1'b1;
  endtask

  // Run until the pending commit has been taken; returns its beat
  task automatic run_commit(lth_cfg_t cfg, output int beat);
    commit(cfg);
    while (commit_pending) tick(1'b1);
    beat = commit_beat;
  endtask

  function automatic void clear_state();
    cycle = 0;
    beats = 0;
    gap_left = 0;
    cfg_active = CFG_RESET;
    commit_pending = 1'b0;
    last_commit_cycle = -COMMIT_SPACING;
    commit_beat = -1;
    plant_next_beat = 0;
    due_cycle.delete();
    due_beat.delete();
    for (int pol = 0; pol < POLS; pol++) begin
      unwrap_theta[pol] = 0;
      unwrap_quad[pol]  = 0;
      for (int tap = 0; tap < TAPS; tap++) ref_prev_phase[pol][tap] = 0;
    end
    for (int beat = 0; beat < MAX_BEATS; beat++) begin
      nco_seen[beat] = 1'b0;
      obs_freq[beat] = 0;
      obs_lock[beat] = 1'b0;
      obs_sat[beat] = 1'b0;
      obs_unlock[beat] = 1'b0;
    end
    ref_integ = 0;
    ref_freq = 0;
    ref_base = 0;
    ref_lock_sum = 0;
    ref_lock_count = 0;
    ref_lock = 1'b0;
    ref_delta_known = 0;
    exp_valid = 1'b0;
    held_base = 0;
    held_freq = 0;
    held_lock = 1'b0;
  endfunction

  // Asynchronous reset between edges; the outputs must sit at their reset values
  task automatic apply_reset(int cycles);
    @(negedge clk);
    #2 rst_n = 1'b0;
    ingress_tracker_valid_s1 = 1'b0;
    ingress_tracker_mark_s1 = 1'b0;
    unwrap_tracker_valid_s25 = 1'b0;
    regs_all_cfg = CFG_RESET;
    #1;
    repeat (cycles) begin
      if (tracker_stage1_valid_s2 !== 1'b0 || tracker_stage1_nco_s2 !== '0
          || tracker_ingress_nco_s2 !== '0 || tracker_regs_freq_s2 !== '0
          || tracker_regs_lock_s2 !== 1'b0 || tracker_regs_sat_s2 !== 1'b0
          || tracker_regs_unlock_s2 !== 1'b0) begin
        error("outputs not at reset values during reset");
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
    clear_state();
    drive_inputs(1'b1);
  endtask

  task automatic start_test(string name, int carrier_freq, int noise, int percent);
    test_name = {prefix, name};
    test_errors = 0;
    plant_freq = carrier_freq;
    noise_amp = noise;
    valid_percent = percent;
    long_gap_percent = 0;
    carrier[0] = random_range(0, (1 << 24) - 1);
    carrier[1] = random_range(0, (1 << 24) - 1);
    apply_reset(3);
  endtask

  task automatic end_test();
    idle(PHASE_DELAY + 4);
    if (test_errors == 0) begin
      $display("PASS: %s", test_name);
      tests_passed++;
    end else begin
      $display("FAIL: %s (%0d errors)", test_name, test_errors);
      tests_failed++;
    end
  endtask

  // Behaviour of a pull-in from W = 0 towards the carrier frequency
  function automatic void check_pull_in(int first, int last, int target, int overshoot_percent,
                                        int settle_beats, int max_swings);
    int peak;
    int band;
    int side;
    int swings;
    band = (target < 0 ? -target : target) / 100;
    if (band < 100) band = 100;
    peak   = 0;
    side   = 0;
    swings = 0;
    for (int beat = first; beat < last; beat++) begin
      int error_now;
      error_now = (target > 0) ? obs_freq[beat] - target : target - obs_freq[beat];
      if (error_now > peak) peak = error_now;
      if (error_now > band || error_now < -band) begin
        if (side != 0 && (error_now > 0 ? 1 : -1) != side) swings++;
        side = error_now > 0 ? 1 : -1;
        if (beat >= first + settle_beats) begin
          error($sformatf("W %0d at beat %0d outside %0d of %0d", obs_freq[beat], beat, band, target
                ));
        end
      end
    end
    if (peak * 100 > overshoot_percent * (target < 0 ? -target : target)) begin
      error($sformatf("overshoot %0d above %0d%% of %0d", peak, overshoot_percent, target));
    end
    if (swings > max_swings) error($sformatf("%0d swings across the band", swings));
    if (!obs_lock[last-1]) error("no lock at the end of the pull-in");
    $display("INFO: %s peak overshoot %0d, swings %0d, W %0d", test_name, peak, swings,
             obs_freq[last-1]);
  endfunction

  function automatic int count_events(int first, int last, bit unlock);
    int count;
    count = 0;
    for (int beat = first; beat < last; beat++)
    count += int'(unlock ? obs_unlock[beat] : obs_sat[beat]);
    return count;
  endfunction

  // Tests
  task automatic test_pull_in(string name, int target, int kp, int percent);
    int commit_at;
    start_test(name, target, 16, percent);
    run_commit(loop_cfg(1'b1, KI_MIN, kp), commit_at);
    run_to(commit_at + 1000);
    check_pull_in(commit_at, commit_at + 1000, target, kp == 0 ? 8 : 3, 450, kp == 0 ? 2 : 0);
    if (count_events(0, beats, 1'b0) != 0) error("saturation during a legal pull-in");
    end_test();
  endtask

  task automatic test_preload();
    lth_cfg_t cfg;
    int first;
    int second;
    int third;
    start_test("preload", 15000, 16, 70);
    cfg = loop_cfg(1'b1, KI_MIN, KP_MIN);
    cfg.preload_req = 1'b1;
    cfg.preload = 16'sd14000;
    run_commit(cfg, first);
    run_to(first + 700);
    if (obs_freq[first] != 14000) error($sformatf("preload gave W %0d", obs_freq[first]));
    if (obs_freq[first+700-1] < 14850 || obs_freq[first+700-1] > 15150) begin
      error("loop did not settle after the preload");
    end

    // Preload while locked, loop off
    cfg = loop_cfg(1'b0, KI_MIN, KP_MIN);
    cfg.preload_req = 1'b1;
    cfg.preload = -16'sd5000;
    run_commit(cfg, second);
    run_to(second + 300);
    if (!obs_lock[second-1]) error("not locked before the second preload");
    if (!obs_unlock[second] || obs_lock[second]) error("preload did not drop the lock");
    for (int beat = second; beat < second + 300; beat++) begin
      if (obs_freq[beat] != -5000)
        error($sformatf("W %0d at beat %0d, held -5000", obs_freq[beat], beat));
    end

    // Loop back on without a preload
    cfg = loop_cfg(1'b1, KI_MIN, KP_MIN);
    run_commit(cfg, third);
    run_to(third + 800);
    check_pull_in(third + 500, third + 800, 15000, 3, 0, 0);
    end_test();
  endtask

  task automatic test_hold();
    int first;
    int second;
    int third;
    int fourth;
    int held;
    start_test("trk_en_hold", 8000, 16, 80);
    run_commit(loop_cfg(1'b1, KI_MIN, 0), first);
    run_to(first + 700);

    // Loop off with the integral path only: W keeps its value exactly
    plant_freq = 12000;
    run_commit(loop_cfg(1'b0, KI_MIN, 0), second);
    run_to(second + 300);
    held = obs_freq[second-1];
    for (int beat = second; beat < second + 300; beat++) begin
      if (obs_freq[beat] != held)
        error($sformatf("W %0d at beat %0d, held %0d", obs_freq[beat], beat, held));
    end
    if (!obs_unlock[second]) error("turning the loop off did not drop the lock");
    if (count_events(second + 1, second + 300, 1'b1) != 0) error("unlock without a lock");

    // With the proportional path the first beat drops p, then W holds
    run_commit(loop_cfg(1'b1, KI_MIN, KP_MIN), third);
    run_to(third + 900);
    check_pull_in(third + 600, third + 900, 12000, 3, 0, 0);
    plant_freq = 9000;
    run_to(third + 900 + D + 8);
    run_commit(loop_cfg(1'b0, KI_MIN, KP_MIN), fourth);
    run_to(fourth + 200);
    held = obs_freq[fourth];
    for (int beat = fourth; beat < fourth + 200; beat++) begin
      if (obs_freq[beat] != held)
        error($sformatf("W %0d at beat %0d, held %0d", obs_freq[beat], beat, held));
    end
    end_test();
  endtask

  // The threshold is held low here, at a residual of 16 A24 units per symbol,
  // so that the step shows in the block average at every LANES.
  task automatic test_unlock();
    lth_cfg_t cfg;
    int first;
    int step;
    int unlocks;
    int drop;
    int first_end;
    start_test("lock_unlock", 5000, 16, 60);
    cfg = loop_cfg(1'b1, KI_MIN, KP_MIN);
    cfg.lock_thr = 16'(2 * LANES);
    run_commit(cfg, first);
    first_end = (first > D ? first : D + 1) + LOCK_BLOCK - 1;
    run_to(first + 1100);
    if (!obs_lock[first+1099]) error("no lock before the step");
    plant_freq = 8000;
    step = beats;
    run_to(step + 1000);
    unlocks = count_events(step, step + 1000, 1'b1);
    if (unlocks != 1) error($sformatf("%0d unlock events after the step", unlocks));

    // The lock can only drop at the end of a block
    drop = -1;
    for (int beat = step; beat < step + 1000 && drop < 0; beat++) if (!obs_lock[beat]) drop = beat;
    if (drop < 0) error("lock held through the step");
    else if ((drop - first_end) % LOCK_BLOCK != 0)
      error($sformatf("lock dropped at beat %0d, off the block ends", drop));
    else if (drop > step + D + 2 * LOCK_BLOCK)
      error($sformatf("lock dropped late, at beat %0d", drop));
    check_pull_in(step + 800, step + 1000, 8000, 3, 0, 0);
    end_test();
  endtask

  // The integral path alone clamps I, the proportional path clamps W
  task automatic test_saturation();
    lth_cfg_t cfg;
    int first;
    int second;
    start_test("saturation", 40000, 16, 70);
    cfg = loop_cfg(1'b1, KI_MIN, 0);
    cfg.preload_req = 1'b1;
    cfg.preload = 16'sd30000;
    run_commit(cfg, first);
    run_to(first + 400);
    if (count_events(first, first + 400, 1'b0) == 0) error("no saturation above the W range");
    if (obs_freq[first+399] != 32767)
      error($sformatf("W %0d, expected 32767", obs_freq[first+399]));

    apply_reset(2);
    plant_freq = -40000;
    cfg = loop_cfg(1'b1, KI_MIN, KP_MIN);
    cfg.preload_req = 1'b1;
    cfg.preload = -16'sd30000;
    run_commit(cfg, second);
    run_to(second + 400);
    if (count_events(second, second + 400, 1'b0) == 0) error("no saturation below the W range");
    if (obs_freq[second+399] != -32768)
      error($sformatf("W %0d, expected -32768", obs_freq[second+399]));
    end_test();
  endtask

  // With KI = 24 and no noise W stays put (at -1 for a negative carrier, as
  // the integrator floors), and a residual that is a multiple of 8 makes
  // every slope the same, so the block average is that slope. We read it from
  // the reference and put the lock threshold on it and just below it.
  // Slopes 1 to D pop the queue's zeros and Delta(0), which are not measured,
  // so the first block ends on beat D + 256 or 255 beats after the commit.
  task automatic test_lock_threshold(string name, int carrier_freq);
    lth_cfg_t cfg;
    int first;
    int second;
    int third;
    int slope;
    int first_end;
    int drop;
    start_test(name, carrier_freq, 0, 70);
    cfg = loop_cfg(1'b1, GAIN_MAX, 0);
    cfg.lock_thr = 16'hffff;
    run_commit(cfg, first);
    first_end = (first > D ? first : D + 1) + LOCK_BLOCK - 1;
    run_to(first_end + 2 * D);
    if (obs_lock[first_end-1] || !obs_lock[first_end])
      error($sformatf("lock not taken at the end of the first block, beat %0d", first_end));
    slope = ref_delta[ref_delta_known-1];
    for (int beat = ref_delta_known - D - 8; beat < ref_delta_known; beat++) begin
      if (ref_delta[beat] != slope)
        error($sformatf("slope %0d of beat %0d not steady", ref_delta[beat], beat));
    end
    if (slope < 0) slope = -slope;
    if (slope == 0 || slope > 65535) error($sformatf("slope %0d unusable", slope));

    cfg.lock_thr = 16'(slope);
    run_commit(cfg, second);
    run_to(second + LOCK_BLOCK + 8);
    for (int beat = second; beat < second + LOCK_BLOCK + 8; beat++) begin
      if (!obs_lock[beat])
        error($sformatf("no lock at beat %0d with the slope on the threshold", beat));
    end

    // Below the slope the lock drops at the next block end, and only there
    cfg.lock_thr = 16'(slope - 1);
    run_commit(cfg, third);
    run_to(third + LOCK_BLOCK + 8);
    drop = first_end + LOCK_BLOCK * ((third - first_end + LOCK_BLOCK - 1) / LOCK_BLOCK);
    if (count_events(third, third + LOCK_BLOCK + 8, 1'b1) != 1 || !obs_unlock[drop])
      error($sformatf("no single unlock at beat %0d with the threshold below the slope", drop));
    for (int beat = third; beat < third + LOCK_BLOCK + 8; beat++) begin
      if (obs_lock[beat] != (beat < drop))
        error($sformatf("lock %0d at beat %0d", obs_lock[beat], beat));
    end
    end_test();
  endtask

  // A block that spans a step of the carrier sums two slopes, so a negative
  // sum is off a multiple of 256 and its average is floored. We read the sum
  // from the reference before the block ends and put the threshold on the
  // floored average, then one below it, where a truncated average would pass.
  task automatic test_lock_floor();
    lth_cfg_t cfg;
    int first;
    int first_end;
    int block_end;
    int taken;
    longint sum;
    longint average;
    start_test("lock_floor", -505, 0, 100);
    cfg = loop_cfg(1'b1, GAIN_MAX, 0);
    cfg.lock_thr = 16'hffff;
    run_commit(cfg, first);
    first_end = (first > D ? first : D + 1) + LOCK_BLOCK - 1;
    block_end = first_end + LOCK_BLOCK;
    for (int round = 0; round < 2; round++) begin
      run_to(block_end - LOCK_BLOCK + 100 + 40 * round);
      plant_freq = plant_freq - 3;
      run_to(block_end - 8);
      idle(PHASE_DELAY + 4);
      if (ref_delta_known <= block_end - D) error("slopes of the block not known in time");
      sum = 0;
      for (int beat = block_end - LOCK_BLOCK + 1; beat <= block_end; beat++) begin
        sum += ref_delta[beat-D];
      end
      average = sum >>> 8;
      if (sum >= 0 || sum % 256 == 0)
        error($sformatf("block sum %0d does not test the floor", sum));
      cfg.lock_thr = 16'(-average - round);
      run_commit(cfg, taken);
      if (taken >= block_end) error("threshold committed after the block end");
      run_to(block_end + 4);
      if (obs_lock[block_end] != (round == 0))
        error($sformatf("sum %0d, LOCK_THR %0d: lock %0d", sum, cfg.lock_thr, obs_lock[block_end]));
      $display("INFO: %s block sum %0d, LOCK_THR %0d, lock %0d", test_name, sum, cfg.lock_thr,
               obs_lock[block_end]);
      block_end += LOCK_BLOCK;
    end
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    int first;
    start_test("reset_mid_traffic", 20000, 16, 100);
    run_commit(loop_cfg(1'b1, KI_MIN, KP_MIN), first);
    run_to(first + 150);
    apply_reset(3);
    valid_percent = 85;
    run_to(D + 10);
    for (int beat = 0; beat < D + 10; beat++) begin
      if (obs_freq[beat] != 0) error("W moved after reset without a commit");
    end
    run_commit(loop_cfg(1'b1, KI_MIN, KP_MIN), first);
    run_to(first + 900);
    check_pull_in(first, first + 900, 20000, 3, 450, 0);
    end_test();
  endtask

  task automatic test_random(int length);
    lth_cfg_t cfg;
    int next_change;
    start_test("random", random_range(-20000, 20000), 200, 60);
    long_gap_percent = 1;
    next_change = 0;
    while (beats < length) begin
      if (beats >= next_change && !commit_pending) begin
        cfg = CFG_RESET;
        cfg.trk_en = random_range(0, 3) != 0;
        cfg.ki = 5'(random_range(KI_MIN, GAIN_MAX));
        cfg.kp = random_range(0, 1) != 0 ? 5'(random_range(KP_MIN, GAIN_MAX)) : 5'd0;
        cfg.lock_thr = random_range(0, 1) != 0 ? 16'($urandom) : 16'(random_range(0, 4096));
        cfg.preload_req = random_range(0, 2) == 0;
        cfg.preload = 16'($urandom);
        commit(cfg);
        next_change = beats + random_range(20, 300);
        if (random_range(0, 1) != 0) plant_freq = random_range(-30000, 30000);
        noise_amp = random_range(0, 2000);
        valid_percent = random_range(20, 100);
      end
      tick(1'b1);
    end
    $display("INFO: %s %0d beats, %0d saturations, %0d unlocks", test_name, beats, count_events(
             0, beats, 1'b0), count_events(0, beats, 1'b1));
    end_test();
  endtask

  task automatic test_no_tracker();
    lth_cfg_t cfg;
    int first;
    start_test("zero_words", 10000, 48, 70);
    long_gap_percent = 1;
    cfg = loop_cfg(1'b1, KI_MIN, KP_MIN);
    cfg.preload_req = 1'b1;
    cfg.preload = 16'sd9000;
    run_commit(cfg, first);
    run_to(first + 300);
    apply_reset(2);
    run_to(200);
    end_test();
  endtask

  initial begin
    int length;
    rst_n = 1'b0;
    regs_all_cfg = CFG_RESET;
    ingress_tracker_valid_s1 = 1'b0;
    ingress_tracker_mark_s1 = 1'b0;
    unwrap_tracker_valid_s25 = 1'b0;
    unwrap_tracker_phase_s25 = '0;
    tests_passed = 0;
    tests_failed = 0;
    min_margin = 1 << 30;
    prefix = HAS_TRACKER ? $sformatf("l%0d_", LANES) : $sformatf("l%0d_no_tracker_", LANES);
    if (!$value$plusargs("beats=%d", length)) length = 4000;

    if (HAS_TRACKER) begin
      test_pull_in("pull_in_pos_ki", PULL_IN_FREQ, 0, 100);
      test_pull_in("pull_in_neg_ki", -PULL_IN_FREQ, 0, 60);
      test_pull_in("pull_in_pos_ki_kp", PULL_IN_FREQ, KP_MIN, 60);
      test_pull_in("pull_in_neg_ki_kp", -PULL_IN_FREQ, KP_MIN, 100);
      test_preload();
      test_hold();
      test_unlock();
      test_saturation();
      test_lock_threshold("lock_threshold_pos", 504);
      test_lock_threshold("lock_threshold_neg", -505);
      test_lock_floor();
      test_reset_mid_traffic();
      test_random(length);
      $display("INFO: %sminimum slope margin %0d cycles from cycle 25 to the pop (at least %0d)",
               prefix, min_margin, MIN_SLOPE_MARGIN);
      if (min_margin < MIN_SLOPE_MARGIN) begin
        $display("FAIL: %sslope_margin", prefix);
        tests_failed++;
      end else begin
        $display("PASS: %sslope_margin", prefix);
        tests_passed++;
      end
    end else begin
      test_no_tracker();
    end
    $display("DONE: %0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
