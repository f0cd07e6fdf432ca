// Performance-target tests, included in lth_tb_top after lth_tests.sv

// One output beat as presented
class lth_perf_output;
  int sym_re[];
  int sym_im[];
  int dec_re[];
  int dec_im[];
  int phase[];

  function new(int lanes);
    sym_re = new[POLS * lanes];
    sym_im = new[POLS * lanes];
    dec_re = new[POLS * lanes];
    dec_im = new[POLS * lanes];
    phase = new[POLS * lanes];
  endfunction
endclass

// Decisions of the model's real-arithmetic path for one beat
class lth_perf_real;
  int dec[SYM_WORDS];
  real phase[LANE_WORDS];
endclass

class lth_perf_tests extends lth_tests;

  localparam real TURN14 = 16384.0;

  string perf_name;
  string figure_dir;
  string figure_tag;

  // Test names
  string kinds[5] = '{"ber_", "evm_", "const_phase_", "const_phase_zero_lw_", "zero_lw_ber_"};
  int slip_spacings[3] = '{16, 64, 256};

  // Operating point of the modulation under test
  real point_snr_db;
  real point_linewidth;
  int point_n1;

  // Everything sent, presented and decided, by beat
  lth_beat sent[$];
  lth_perf_output presented_beats[$];
  lth_perf_real real_beats[$];
  bit watching;
  int watched_accepts;

  // Slip injection on the plant
  real carrier_phase;
  longint step_at[$];
  int step_turns[$];

  function automatic string mod_name(int modulation);
    case (modulation)
      0: return "16qam";
      1: return "32qam";
      2: return "64qam";
      default: return "128qam";
    endcase
  endfunction

  function automatic void operating_point(int modulation);
    case (modulation)
      0: begin
        point_snr_db = 18.4;
        point_linewidth = 1.0e-4;
        point_n1 = 17;
      end
      1: begin
        point_snr_db = 20.8;
        point_linewidth = 2.3e-5;
        point_n1 = 61;
      end
      2: begin
        point_snr_db = 24.5;
        point_linewidth = 1.3e-5;
        point_n1 = 51;
      end
      default: begin
        point_snr_db = 26.6;
        point_linewidth = 1.7e-6;
        point_n1 = 221;
      end
    endcase
  endfunction

  // A 64QAM or 128QAM corner at the usual spacing leaves the ADC range once the
  // carrier turns it toward an axis, so we scale every grid to keep its outer
  // ring plus four noise sigmas within +/-511 at any phase.
  function automatic int point_spacing(int modulation);
    case (modulation)
      0: return 1520;
      1: return 1120;
      2: return 736;
      default: return 608;
    endcase
  endfunction

  function automatic real wrap_turn(real value, real turn);
    real wrapped;
    wrapped = value - turn * $floor(value / turn + 0.5);
    return wrapped;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Test outcome
  function automatic void figure(string text);
    $display("FIGURE %s %s", perf_name, text);
  endfunction

  function automatic void pass();
    $display("PASS %s", perf_name);
  endfunction

  function automatic void miss(string reason);
    $display("FAIL %s %s", perf_name, reason);
    fail_text(reason);
  endfunction

  //--------------------------------------------------------------------------
  // Recording
  // We sample the outputs on the falling edge, where they hold the beat the
  // monitor checks at the next rising edge. The model pops beat n when beat
  // n + 2 is accepted, so the real path of that beat is read on the falling
  // edge right after, before the next pop replaces it.
  task automatic watch();
    lth_perf_output out;
    lth_perf_real decided;
    watching = 1;
    watched_accepts = accepted;
    while (watching) begin
      @(negedge clk);
      if (rst_n !== 1'b1) continue;
      if (out_valid === 1'b1) begin
        out = new(LANES);
        for (int p = 0; p < POLS; p++) begin
          for (int i = 0; i < LANES; i++) begin
            out.sym_re[p*LANES+i] = int'(out_sym[p][i].re);
            out.sym_im[p*LANES+i] = int'(out_sym[p][i].im);
            out.dec_re[p*LANES+i] = int'(out_dec[p][i].re);
            out.dec_im[p*LANES+i] = int'(out_dec[p][i].im);
            out.phase[p*LANES+i] = int'(out_phase[p][i]);
          end
        end
        presented_beats.push_back(out);
      end
      if (accepted != watched_accepts) begin
        if (accepted != watched_accepts + 1) fail_text("perf recorder missed an accepted beat");
        watched_accepts = accepted;
        if (accepted >= 3) begin
          decided = new();
          if (lth_model_pop_real(decided.dec, decided.phase) == 0)
            fail_text("real path not ready");
          real_beats.push_back(decided);
        end
      end
    end
  endtask

  task automatic start_watch();
    sent.delete();
    presented_beats.delete();
    real_beats.delete();
    if (accepted != 0) fail_text("perf tests start from reset");
    fork
      watch();
    join_none
    @(negedge clk);
  endtask

  task automatic stop_watch();
    drain();
    watching = 0;
    @(negedge clk);
    @(negedge clk);
    if (commits_taken != 1 || commit_beats[0] != 0)
      miss($sformatf("configuration not taken by the first beat (%0d commits)", commits_taken));
  endtask

  task automatic send_recorded(lth_beat beat);
    sent.push_back(beat);
    queue_beat(beat);
  endtask

  //--------------------------------------------------------------------------
  // Link set-up
  function automatic cfg_t cfg_point(int modulation, int n2, real weight_snr_db, bit phase_noise);
    cfg_t c;
    int weights[32];
    c = cfg_reset();
    c.modulation = modulation;
    c.spacing = point_spacing(modulation);
    c.rshift = 5;
    c.n1 = point_n1;
    c.n2 = n2;
    c.vote = 2;
    lth_model_weights(modulation, weight_snr_db, c.spacing, c.rshift, HAS_ML, phase_noise,
                      weights);
    for (int i = 0; i < 32; i++) begin
      c.weight[i] = weights[i];
    end
    for (int i = 0; i < 64; i++) begin
      c.pilot_seq[i] = rng.range(0, 3);
    end
    return c;
  endfunction

  function automatic string weight_text(cfg_t c);
    string text;
    text = "";
    for (int i = 0; i < 32; i++) text = {text, $sformatf("%0d%s", c.weight[i], (i < 31) ? "," : "")};
    return text;
  endfunction

  task automatic bring_up(cfg_t c, int pilot_spacing, real snr_db, real linewidth);
    tx.pilot_spacing = pilot_spacing;
    tx.frame_beats = 16;
    tx.restart_frame();
    link_snr_db = snr_db;
    noise_on = snr_db < 200.0;
    laser.set_linewidth(linewidth * SYMBOL_RATE);
    laser.frequency = 0.0;
    laser.ramp = 0.0;
    program_cfg(c);
    plant_follow(c);
  endtask

  //--------------------------------------------------------------------------
  // Target 1: BER against the real-arithmetic path
  task automatic test_ber(int modulation, int beats);
    cfg_t c;
    lth_ber rtl;
    lth_ber ideal;
    int limit;
    longint difference;
    operating_point(modulation);
    c = cfg_point(modulation, min_int(point_n1, 63), point_snr_db, 1'b1);
    bring_up(c, 64, point_snr_db, point_linewidth);
    laser.phase = 0.0;
    start_watch();
    repeat (beats) send_recorded(make_beat());
    stop_watch();

    rtl = new();
    ideal = new();
    for (int b = 0; b < presented_beats.size(); b++) begin
      for (int k = 0; k < POLS * LANES; k++) begin
        rtl.count(modulation, sent[b].tx_bits[k], presented_beats[b].dec_re[k],
                  presented_beats[b].dec_im[k]);
        ideal.count(modulation, sent[b].tx_bits[k], real_beats[b].dec[2*k],
                    real_beats[b].dec[2*k+1]);
      end
    end

    difference = longint'(rtl.errors) - longint'(ideal.errors);
    if (difference < 0) difference = -difference;
    limit = int'($ceil(0.1 * real'(ideal.errors)));
    if (limit < 20) limit = 20;
    figure($sformatf({"rtl_ber=%0.3e real_ber=%0.3e rtl_errors=%0d real_errors=%0d bits=%0d ",
                      "symbols=%0d snr_db=%0.1f linewidth=%0.1e n1=%0d n2=%0d spacing=%0d"},
                     rtl.rate(), ideal.rate(), rtl.errors, ideal.errors, rtl.bits, rtl.symbols,
                     point_snr_db, point_linewidth, c.n1, c.n2, c.spacing));
    if (verbose) $display("  weights %s", weight_text(c));
    if (rtl.bits == 0) miss("no bits counted");
    if (difference > limit)
      miss($sformatf("rtl_errors=%0d real_errors=%0d differ by more than %0d", rtl.errors,
                     ideal.errors, limit));
    pass();
  endtask

  //--------------------------------------------------------------------------
  // Targets 2 and 3: zero linewidth, EVM and BER
  // The EVM tests start the carrier at 0.3 rad. The short BER runs draw it
  // from the seed, send their pilots on the inner ring and write their own
  // figure file. Stage 1 can start a quarter turn away, so they count from
  // beat 4, after the first pilots have outvoted it.
  task automatic test_evm(int modulation, int beats, bit short_ber);
    cfg_t c;
    lth_ber rtl;
    lth_ber ideal;
    real scale;
    real signal;
    real noise;
    real snr_evm;
    real err_re;
    real err_im;
    longint data_symbols;
    int fd;
    int pilot_spacing;
    real carrier_start;
    string figure_file;
    operating_point(modulation);
    // Without phase noise the longest windows leave the least estimator noise
    // and the fewest spurious stage-1 unwrap steps
    c = cfg_point(modulation, NMAX2, point_snr_db, 1'b0);
    c.n1 = NMAX1;
    void'($value$plusargs("N1=%d", c.n1));
    pilot_spacing = 64;
    void'($value$plusargs("PILOT_SPACING=%d", pilot_spacing));
    bring_up(c, pilot_spacing, point_snr_db, 0.0);
    if (short_ber) tx.pilot_level = 1;
    carrier_start = short_ber ? PI * (2.0 * rng.uniform() - 1.0) : 0.3;
    void'($value$plusargs("PHASE=%f", carrier_start));
    figure_file = {figure_dir, short_ber ? "/zero_lw_ber_" : "/zero_lw_", figure_tag,
                   mod_name(modulation), ".txt"};
    laser.phase = carrier_start;
    start_watch();
    repeat (beats) send_recorded(make_beat());
    stop_watch();

    rtl = new();
    ideal = new();
    scale = real'(c.spacing) / 16.0;
    signal = 0.0;
    noise = 0.0;
    data_symbols = 0;
    for (int b = short_ber ? 4 : 0; b < presented_beats.size(); b++) begin
      for (int k = 0; k < POLS * LANES; k++) begin
        if (sent[b].tx_bits[k] < 0) continue;
        err_re = real'(presented_beats[b].sym_re[k]) - real'(sent[b].tx_re[k]) * scale;
        err_im = real'(presented_beats[b].sym_im[k]) - real'(sent[b].tx_im[k]) * scale;
        signal += (real'(sent[b].tx_re[k] ** 2 + sent[b].tx_im[k] ** 2)) * scale * scale;
        noise += err_re * err_re + err_im * err_im;
        data_symbols++;
        rtl.count(modulation, sent[b].tx_bits[k], presented_beats[b].dec_re[k],
                  presented_beats[b].dec_im[k]);
        ideal.count(modulation, sent[b].tx_bits[k], real_beats[b].dec[2*k],
                    real_beats[b].dec[2*k+1]);
      end
    end
    if (data_symbols == 0 || noise <= 0.0) miss("no symbols measured");
    snr_evm = 10.0 * $log10(signal / noise);

    // The BER of the square grids goes to the erfc check
    if (modulation == 0 || modulation == 2) begin
      fd = $fopen(figure_file, "w");
      if (fd == 0) miss("cannot write the BER figure file");
      $fdisplay(fd, "modulation %0d", 1 << lth_mapper::bits_per_symbol(modulation));
      $fdisplay(fd, "snr_db %0.4f", point_snr_db);
      $fdisplay(fd, "spacing %0d", c.spacing);
      $fdisplay(fd, "bits %0d", rtl.bits);
      $fdisplay(fd, "errors %0d", rtl.errors);
      $fclose(fd);
    end

    figure($sformatf({"snr_evm_db=%0.3f snr_in_db=%0.1f delta_db=%0.3f rtl_ber=%0.3e errors=%0d ",
                      "real_ber=%0.3e real_errors=%0d bits=%0d symbols=%0d n1=%0d n2=%0d spacing=%0d ",
                      "phase=%0.4f pilot_spacing=%0d pilot_level=%0d"},
                     snr_evm, point_snr_db, snr_evm - point_snr_db, rtl.rate(), rtl.errors,
                     ideal.rate(), ideal.errors, rtl.bits, data_symbols, c.n1, c.n2, c.spacing,
                     carrier_start, pilot_spacing, tx.pilot_level));
    if (abs_real(snr_evm - point_snr_db) > 0.1)
      miss($sformatf("EVM SNR %0.3f dB against %0.1f dB", snr_evm, point_snr_db));
    pass();
  endtask

  //--------------------------------------------------------------------------
  // Target 4: injected quarter-turn slips
  // The carrier phase is ours here rather than the laser class's, so that a
  // step lands on an exact symbol of both polarizations.
  function automatic lth_beat make_stepped_beat(longint first_symbol);
    lth_beat beat;
    real turn_cos;
    real turn_sin;
    real re;
    beat = tx.next_beat();
    for (int i = 0; i < LANES; i++) begin
      if (step_at.size() > 0 && step_at[0] == first_symbol + i) begin
        void'(step_at.pop_front());
        carrier_phase += real'(step_turns.pop_front()) * PI / 2.0;
      end
      turn_cos = $cos(carrier_phase);
      turn_sin = $sin(carrier_phase);
      for (int p = 0; p < POLS; p++) begin
        int k;
        k = p * LANES + i;
        re = beat.value_re[k] * turn_cos - beat.value_im[k] * turn_sin;
        beat.value_im[k] = beat.value_re[k] * turn_sin + beat.value_im[k] * turn_cos;
        beat.value_re[k] = re;
      end
    end
    awgn.apply(beat);
    quant.apply(beat);
    return beat;
  endfunction

  function automatic int quadrant_of(int re, int im);
    if (re >= 0 && im >= 0) return 0;
    if (re < 0 && im >= 0) return 1;
    if (re < 0) return 2;
    return 3;
  endfunction

  task automatic test_slips(int pilot_spacing, int slips);
    cfg_t c;
    longint injected[$];
    int turns[$];
    longint at;
    longint total_symbols;
    int beats;
    int warmup;
    int gap;
    int in_time;
    int single;
    int events;
    int worst_delay;
    int early_turns;
    int fixed;
    longint delay_sum;
    logic [31:0] slip_count[POLS];

    operating_point(0);
    // Settings of the operating point, although the carrier here has no phase noise
    c = cfg_point(0, min_int(point_n1, 63), point_snr_db, 1'b1);
    bring_up(c, pilot_spacing, point_snr_db, 0.0);
    carrier_phase = 0.0;

    // Steps at random symbols, at least five pilot periods and a beat apart
    warmup = 4 * LANES;
    gap = 5 * pilot_spacing;
    if (gap < LANES) gap = LANES;
    at = warmup;
    for (int s = 0; s < slips; s++) begin
      at += gap + rng.range(0, 2 * pilot_spacing);
      injected.push_back(at);
      turns.push_back(rng.range(0, 1) ? 1 : -1);
    end
    total_symbols = at + gap + 4 * LANES;
    beats = int'((total_symbols + LANES - 1) / LANES);
    step_at = injected;
    step_turns = turns;

    start_watch();
    for (int b = 0; b < beats; b++) send_recorded(make_stepped_beat(longint'(b) * LANES));
    stop_watch();
    reg_read(ADDR_STATS0, slip_count[0]);
    reg_read(ADDR_STATS1, slip_count[1]);

    // Each step must turn the pilots once and be undone once
    in_time = 0;
    single = 0;
    events = 0;
    worst_delay = 0;
    delay_sum = 0;
    early_turns = 0;
    fixed = 0;
    for (int p = 0; p < POLS; p++) begin
      longint pilot_at[$];
      int pilot_turn[$];
      int next;
      pilot_at.delete();
      pilot_turn.delete();
      for (int b = 0; b < presented_beats.size(); b++) begin
        for (int i = 0; i < LANES; i++) begin
          int k;
          k = p * LANES + i;
          if (!sent[b].pilot[k]) continue;
          pilot_at.push_back(longint'(b) * LANES + i);
          pilot_turn.push_back((quadrant_of(presented_beats[b].sym_re[k],
                                            presented_beats[b].sym_im[k]) -
                                quadrant_of(sent[b].tx_re[k], sent[b].tx_im[k]) + 4) % 4);
        end
      end

      next = 0;
      while (next < pilot_at.size() && pilot_at[next] < injected[0]) begin
        if (pilot_turn[next] != 0) early_turns++;
        next++;
      end
      for (int s = 0; s < slips; s++) begin
        longint window_end;
        longint fixed_at;
        bit clean;
        window_end = (s + 1 < slips) ? injected[s+1] : longint'(presented_beats.size()) * LANES;
        if (injected[s] >= longint'(presented_beats.size()) * LANES) break;
        events++;
        fixed_at = -1;
        clean = 1;
        while (next < pilot_at.size() && pilot_at[next] < window_end) begin
          if (fixed_at < 0 && pilot_turn[next] == 0) fixed_at = pilot_at[next];
          else if (fixed_at < 0 && pilot_turn[next] != (turns[s] + 4) % 4) clean = 0;
          else if (fixed_at >= 0 && pilot_turn[next] != 0) clean = 0;
          next++;
        end
        if (fixed_at < 0) begin
          worst_delay = -1;
          continue;
        end
        if (fixed_at - injected[s] <= 4 * pilot_spacing) in_time++;
        if (clean) single++;
        fixed++;
        if (worst_delay >= 0 && fixed_at - injected[s] > worst_delay)
          worst_delay = int'(fixed_at - injected[s]);
        delay_sum += fixed_at - injected[s];
      end
    end

    figure($sformatf({"injected=%0d per_pol events=%0d in_time=%0d (%0.1f%%) single=%0d ",
                      "mean_delay=%0.1f worst_delay=%0d symbols early_turns=%0d slip_cnt0=%0d slip_cnt1=%0d ",
                      "pilot_spacing=%0d snr_db=%0.1f beats=%0d"}, slips, events, in_time,
                     100.0 * real'(in_time) / real'((events > 0) ? events : 1), single,
                     real'(delay_sum) / real'((fixed > 0) ? fixed : 1), worst_delay,
                     early_turns,
                     slip_count[0], slip_count[1], pilot_spacing, point_snr_db, beats));
    if (events != POLS * slips) miss($sformatf("%0d of %0d steps reached the output", events,
                                               POLS * slips));
    if (real'(in_time) < 0.95 * real'(events))
      miss($sformatf("%0d of %0d steps corrected within four pilot periods", in_time, events));
    if (early_turns != 0) miss($sformatf("%0d pilots turned before the first step", early_turns));
    if (single != events) miss($sformatf("%0d of %0d steps had exactly one correction", single,
                                         events));
    if (slip_count[0] != 32'(slips) || slip_count[1] != 32'(slips))
      miss($sformatf("SLIP_CNT %0d and %0d against %0d injected", slip_count[0], slip_count[1],
                     slips));
    pass();
  endtask

  //--------------------------------------------------------------------------
  // Target 5: constant phase, noiseless
  // With zero_lw set the windows are those of a link without phase noise,
  // otherwise those of the operating point.
  task automatic test_const_phase(int modulation, bit zero_lw);
    cfg_t c;
    int n1;
    int n2;
    real jumps[6] = '{0.61, -0.57, 0.93, -0.88, 0.5, -0.99};
    real angles[$];
    int holds[$];
    int settles[$];
    real step;
    int half;
    int reach;
    int settle_beats;
    int beat;
    int worst_lsb;
    real worst_ref;
    real worst_applied;
    real sum_applied;
    longint checked;
    int misses;
    string first_miss;
    int pilot_spacing;
    real offset;
    int hold_beats;

    // Sweeps outside the case list can change the windows, the pilots, the
    // vote and the angle of the whole schedule. With HOLD_BEATS they
    // replace the schedule by one angle held that long after it settles.
    operating_point(modulation);
    n1 = zero_lw ? NMAX1 : point_n1;
    void'($value$plusargs("N1=%d", n1));
    n2 = zero_lw ? NMAX2 : min_int(n1, 63);
    void'($value$plusargs("N2=%d", n2));
    pilot_spacing = 16;
    void'($value$plusargs("PILOT_SPACING=%d", pilot_spacing));
    offset = 0.0;
    void'($value$plusargs("PHASE_OFFSET=%f", offset));
    hold_beats = 0;
    void'($value$plusargs("HOLD_BEATS=%d", hold_beats));

    // The A4 table of 16QAM stays the one of the link SNR
    c = cfg_point(modulation, n2, (modulation == 0 && HAS_ML) ? point_snr_db : 1000.0, 1'b0);
    c.n1 = n1;
    void'($value$plusargs("VOTE=%d", c.vote));
    bring_up(c, pilot_spacing, 1000.0, 0.0);
    void'($value$plusargs("PILOT_LEVEL=%d", tx.pilot_level));

    // The reference sums over the estimate's own window, but an output also
    // depends on its neighbours' decisions, whose stage-1 windows reach h1
    // further. We check only symbols whose whole reach sits at one angle.
    half = HAS_ML ? (c.n2 - 1) / 2 : (c.n1 - 1) / 2;
    reach = HAS_ML ? half + (c.n1 - 1) / 2 : half;

    // A jump can leave the output whole quarter turns off until VOTE pilots
    // have outvoted it. With pilots sparser than every 64 symbols we let the
    // jumps settle for VOTE + 1 pilot periods, because two beats may hold only
    // one pilot.
    settle_beats = 2;
    if (pilot_spacing > 64) begin
      settle_beats = ((c.vote + 1) * pilot_spacing + LANES - 1) / LANES;
      if (settle_beats < 2) settle_beats = 2;
    end

    // One long hold at the offset
    if (hold_beats > 0) begin
      angles.push_back(offset);
      holds.push_back(settle_beats + hold_beats);
      settles.push_back(settle_beats * LANES);
    end else begin
      // A slow sweep over a quarter turn and past both ends, then jumps
      step = PI / 128.0;
      angles.push_back(offset - PI / 4.0 - 4.0 * step);
      holds.push_back(settle_beats + 3);
      settles.push_back(settle_beats * LANES);
      for (int a = -3; a < 68; a++) begin
        angles.push_back(offset - PI / 4.0 + real'(a) * step);
        holds.push_back(3);
        settles.push_back(0);
      end
      foreach (jumps[j]) begin
        angles.push_back(offset + PI * jumps[j]);
        holds.push_back(settle_beats + 3);
        settles.push_back(settle_beats * LANES);
      end
    end

    start_watch();
    foreach (angles[a]) begin
      laser.phase = angles[a];
      repeat (holds[a]) send_recorded(make_beat());
    end
    repeat (2) send_recorded(make_beat());
    stop_watch();

    // Reference over each symbol's window of correct decisions
    worst_lsb = 0;
    worst_ref = 0.0;
    worst_applied = 0.0;
    sum_applied = 0.0;
    checked = 0;
    misses = 0;
    first_miss = "";
    beat = 0;
    foreach (angles[a]) begin
      longint first;
      longint last;
      int angle_worst;
      first = longint'(beat) * LANES + settles[a] + reach;
      last = longint'(beat + holds[a]) * LANES - 1 - reach;
      beat += holds[a];
      angle_worst = 0;
      for (int p = 0; p < POLS; p++) begin
        for (longint n = first; n <= last; n++) begin
          real sum_re;
          real sum_im;
          real ref_lsb;
          real applied_lsb;
          real error;
          int b;
          int k;
          int lsb_error;
          sum_re = 0.0;
          sum_im = 0.0;
          for (longint m = n - half; m <= n + half; m++) begin
            int mb;
            int mk;
            mb = int'(m / LANES);
            mk = p * LANES + int'(m % LANES);
            sum_re += real'(sent[mb].tx_re[mk] * sent[mb].sym_re[mk] +
                            sent[mb].tx_im[mk] * sent[mb].sym_im[mk]);
            sum_im += real'(sent[mb].tx_re[mk] * sent[mb].sym_im[mk] -
                            sent[mb].tx_im[mk] * sent[mb].sym_re[mk]);
          end
          b = int'(n / LANES);
          k = p * LANES + int'(n % LANES);
          if (b >= presented_beats.size()) miss("output missing in the sweep");
          ref_lsb = $atan2(sum_im, sum_re) * TURN14 / (2.0 * PI);
          applied_lsb = angles[a] * TURN14 / (2.0 * PI);

          lsb_error = int'(wrap_turn(real'(presented_beats[b].phase[k]) - $floor(ref_lsb + 0.5),
                                     TURN14));
          if (lsb_error < 0) lsb_error = -lsb_error;
          if (lsb_error > worst_lsb) worst_lsb = lsb_error;
          if (lsb_error > angle_worst) angle_worst = lsb_error;
          error = wrap_turn(real'(presented_beats[b].phase[k]) - ref_lsb, TURN14);
          if (abs_real(error) > worst_ref) worst_ref = abs_real(error);
          if (lsb_error > 1) begin
            misses++;
            if (first_miss == "")
              first_miss = $sformatf("beat %0d pol %0d lane %0d angle %0.4f rad phase %0d ref %0.2f",
                                     b, p, n % LANES, angles[a], presented_beats[b].phase[k],
                                     ref_lsb);
          end

          error = wrap_turn(real'(presented_beats[b].phase[k]) - applied_lsb, TURN14);
          if (abs_real(error) > worst_applied) worst_applied = abs_real(error);
          sum_applied += error * error;
          checked++;
        end
      end
      if (verbose) $display("  angle %0.4f rad: worst %0d LSB", angles[a], angle_worst);
    end

    figure($sformatf({"worst_vs_samples_lsb=%0d (%0.2f) misses=%0d worst_vs_applied_lsb=%0.2f ",
                      "rms_vs_applied_lsb=%0.2f ",
                      "symbols=%0d angles=%0d window=%0d reach=%0d ml=%0d pilot_spacing=%0d ",
                      "offset=%0.4f n1=%0d n2=%0d vote=%0d hold_beats=%0d pilot_level=%0d"},
                     worst_lsb, worst_ref, misses, worst_applied,
                     $sqrt(sum_applied / real'((checked > 0) ? checked : 1)), checked,
                     angles.size(), 2 * half + 1, reach, HAS_ML, pilot_spacing, offset, c.n1,
                     c.n2, c.vote, (hold_beats > 0) ? hold_beats : 0, tx.pilot_level));
    if (checked == 0) miss("no symbols checked");
    if (misses > 0) miss($sformatf("%0d phases off by more than 1 LSB, first at %s", misses,
                                   first_miss));
    pass();
  endtask

  //--------------------------------------------------------------------------
  // A build's own tests carry its tag in their names, the default build's none
  function automatic string build_tag();
    if (!HAS_ML) return "noml_";
    if (!HAS_CROSS) return "nocross_";
    if (!HAS_TRACKER) return "notrk_";
    return "";
  endfunction

  task automatic run_perf(string name, output bit known);
    string tags[4] = '{"", "noml_", "nocross_", "notrk_"};
    string kind;
    string tag;
    int modulation;
    int pilot_spacing;
    perf_name = name;
    if (!$value$plusargs("FIGURE_DIR=%s", figure_dir)) figure_dir = ".";
    kind = "";
    modulation = -1;
    pilot_spacing = 0;
    foreach (tags[t]) begin
      for (int m = 0; m < 4; m++) begin
        foreach (kinds[k]) begin
          if (name == {kinds[k], tags[t], mod_name(m)}) begin
            kind = kinds[k];
            tag = tags[t];
            modulation = m;
          end
        end
      end
      foreach (slip_spacings[s]) begin
        if (name == {"slips_", tags[t], $sformatf("%0d", slip_spacings[s])}) begin
          kind = "slips_";
          tag = tags[t];
          pilot_spacing = slip_spacings[s];
        end
      end
    end
    known = kind != "";
    if (!known) return;

    figure_tag = tag;
    if (tag != build_tag()) begin
      miss(tag == "" ? "needs the default build" : {"needs the build ", tag.substr(0, tag.len() - 2)});
      return;
    end
    if ((modulation == 1 || modulation == 3) && !HAS_CROSS) begin
      miss("needs a build with HAS_CROSS");
      return;
    end

    if (kind == "ber_") test_ber(modulation, 512);
    else if (kind == "evm_")
      test_evm(modulation, (modulation == 0 || modulation == 2) ? 2048 : 512, 1'b0);
    else if (kind == "zero_lw_ber_") test_evm(modulation, 520, 1'b1);
    else if (kind == "const_phase_") test_const_phase(modulation, 1'b0);
    else if (kind == "const_phase_zero_lw_") test_const_phase(modulation, 1'b1);
    else test_slips(pilot_spacing, 200);
  endtask

endclass

task automatic perf_dispatch(string name, output bit known);
  lth_perf_tests perf;
  perf = new();
  perf.plant_init();
  perf.run_perf(name, known);
endtask
