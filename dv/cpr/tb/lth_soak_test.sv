  // Random soak test, included in class lth_tests

  // Traffic thread controls
  bit soak_running;
  bit soak_hold;
  bit soak_holding;
  bit soak_plant_pending;
  cfg_t soak_plant_cfg;
  real soak_plant_snr_db;
  bit soak_plant_noisy;
  real soak_plant_linewidth;
  real soak_plant_offset;

  // Scenario counts
  int soak_beats;
  int soak_slips;
  int soak_corrupted;
  int soak_long_gaps;
  int soak_single_gaps;
  int soak_commit_writes;
  int soak_preload_commits;
  int soak_resets;
  int soak_quiet_points;
  int soak_refused;
  int soak_counter_reads;

  // Scratch copy of the shadows
  cfg_t soak_scratch;

  // Model counters per beat
  typedef struct {
    longint cycle;
    int counts[8];
  } soak_counts_t;

  soak_counts_t soak_popped[$];
  soak_counts_t soak_presented[$];
  longint soak_transfer_cycle[int];

  localparam real SOAK_K12 = 1.64676;

  function automatic real soak_outer_ring(int modulation);
    case (modulation)
      0: return $sqrt(18.0);
      1: return $sqrt(34.0);
      2: return $sqrt(98.0);
      default: return $sqrt(170.0);
    endcase
  endfunction

  function automatic int soak_operating_n1(int modulation);
    case (modulation)
      0: return 17;
      1: return 61;
      2: return 51;
      default: return 221;
    endcase
  endfunction

  function automatic int soak_odd(int low, int high);
    return 2 * rng.range((low - 1) / 2, (high - 1) / 2) + 1;
  endfunction

  function automatic int soak_pick_modulation();
    if (HAS_CROSS) return rng.range(0, 3);
    return 2 * rng.range(0, 1);
  endfunction

  // Link configuration
  // We draw SPACING so that the outer ring lands between about 240 and 520
  // input LSBs, which saturates some of the noisy outer symbols.
  function automatic cfg_t soak_link(int modulation, output real snr_db, output bit noisy);
    cfg_t c;
    int weights[32];
    real outer;
    real ring;
    real sigma;
    real energy;
    int spacing_top;

    c = cfg_reset();
    c.modulation = modulation;
    outer = soak_outer_ring(modulation);
    spacing_top = int'(16.0 * 500.0 / outer);
    c.spacing = rng.range(spacing_top / 2, spacing_top * 21 / 20);
    noisy = rng.below(5) != 0;
    snr_db = nominal_snr(modulation) - 2.0 + 12.0 * rng.uniform();
    energy = lth_mapper::mean_energy(modulation) * (real'(c.spacing) / 16.0) ** 2;
    sigma = noisy ? $sqrt(energy / (2.0 * $pow(10.0, snr_db / 10.0))) : 0.0;
    ring = outer * real'(c.spacing) / 16.0;
    c.rshift = 7;
    for (int r = 7; r >= 0; r--) begin
      if ((ring + 4.0 * sigma) * SOAK_K12 < 31.0 * real'(1 << r)) c.rshift = r;
    end
    lth_model_weights(modulation, noisy ? snr_db : 40.0, c.spacing, c.rshift, HAS_ML, 1,
                      weights);
    for (int i = 0; i < 32; i++) begin
      c.weight[i] = weights[i];
    end

    // Windows
    if (rng.below(4) == 0) begin
      c.n1 = min_int(soak_operating_n1(modulation), NMAX1);
      c.n2 = min_int(c.n1, NMAX2);
    end else begin
      c.n1 = soak_odd(1, NMAX1);
      c.n2 = soak_odd(1, NMAX2);
    end

    c.joint = rng.range(0, 1);
    c.vote = rng.range(1, 4);
    for (int i = 0; i < 64; i++) begin
      c.pilot_seq[i] = rng.range(0, 3);
    end
    if (HAS_TRACKER) begin
      c.trk_en = rng.below(3) != 0;
      c.ki = (rng.below(2) == 0) ? rng.range(KI_MIN, KI_MIN + 3) : rng.range(KI_MIN, 24);
      c.kp = (rng.below(3) == 0) ? 0 : rng.range(KP_MIN, 24);
      c.preload = rng.range(-32768, 32767);
      c.lock_thr = (rng.below(2) == 0) ? 30000 : rng.range(0, 65535);
    end
    return c;
  endfunction

  // APB helpers
  task automatic soak_write(logic [11:0] addr, logic [31:0] data, bit expect_error = 1'b0,
                            logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb_wait(apb_post(1, addr, data, strb), rdata, err);
    if (err != expect_error)
      register_fail($sformatf("soak pslverr[0x%03h]w", addr), -1, expect_error, err);
    if (err) soak_refused++;
  endtask

  // Counter reads in traffic
  // The expected value is the model's after the last beat presented before
  // the access cycle, because a read in the cycle of a change gets the old value.
  task automatic soak_read_counter();
    logic [31:0] value;
    logic [11:0] addr;
    bit err;
    int id;
    int pol;
    int field;
    longint access;
    int expected;
    pol = rng.range(0, 1);
    field = rng.range(0, 3);
    addr = (pol ? ADDR_STATS1 : ADDR_STATS0) + 12'(4 * field);
    id = apb_post(0, addr, 0);
    apb_wait(id, value, err);
    while (!soak_transfer_cycle.exists(id)) @(negedge clk);
    access = soak_transfer_cycle[id];
    soak_transfer_cycle.delete(id);
    expected = 0;
    foreach (soak_presented[k]) begin
      if (soak_presented[k].cycle < access) expected = soak_presented[k].counts[4*pol+field];
    end
    soak_counter_reads++;
    if (value != 32'(expected))
      register_fail($sformatf("soak read of 0x%03h in cycle %0d", addr, access), pol, expected,
                    value);
  endtask

  // Shadow programming
  // Now and then the commit goes in halfway, so that it takes a mixed image.
  task automatic soak_program(cfg_t c, bit commit, bit preload);
    logic [11:0] addrs[$];
    logic [31:0] datas[$];
    int early;

    if (mode_word(c) != mode_word(shadow)) begin
      addrs.push_back(ADDR_MODE);
      datas.push_back(mode_word(c));
    end
    if (window_word(c) != window_word(shadow)) begin
      addrs.push_back(ADDR_WINDOW);
      datas.push_back(window_word(c));
    end
    if (slicer_word(c) != slicer_word(shadow)) begin
      addrs.push_back(ADDR_SLICER);
      datas.push_back(slicer_word(c));
    end
    if (HAS_TRACKER) begin
      if (loop_word(c) != loop_word(shadow)) begin
        addrs.push_back(ADDR_LOOP);
        datas.push_back(loop_word(c));
      end
      if (c.preload != shadow.preload) begin
        addrs.push_back(ADDR_PRELOAD);
        datas.push_back(32'(c.preload) & 32'hFFFF);
      end
      if (c.lock_thr != shadow.lock_thr) begin
        addrs.push_back(ADDR_LOCK_THR);
        datas.push_back(32'(c.lock_thr));
      end
    end
    if (c.vote != shadow.vote) begin
      addrs.push_back(ADDR_VOTE);
      datas.push_back(32'(c.vote));
    end
    for (int i = 0; i < 32; i++) begin
      if (c.weight[i] != shadow.weight[i]) begin
        addrs.push_back(ADDR_WEIGHT + 12'(4 * i));
        datas.push_back(32'(c.weight[i]) & 32'hFF);
      end
    end
    for (int i = 0; i < 64; i++) begin
      if (c.pilot_seq[i] != shadow.pilot_seq[i]) begin
        addrs.push_back(ADDR_PILOT_SEQ + 12'(4 * i));
        datas.push_back(32'(c.pilot_seq[i]));
      end
    end

    early = (commit && rng.below(6) == 0) ? rng.range(0, addrs.size()) : -1;
    foreach (addrs[k]) begin
      if (k == early) soak_commit(preload);
      soak_write(addrs[k], datas[k]);
      if (rng.below(8) == 0) wait_cycles(rng.range(1, 40));
    end
    if (commit) soak_commit(preload);
  endtask

  task automatic soak_commit(bit preload);
    soak_write(ADDR_CTRL, {30'd0, preload, 1'b1});
    if (verbose) $display("[%0d] soak commit write, preload %0d", cycle, preload);
    soak_commit_writes++;
    if (preload && HAS_TRACKER) soak_preload_commits++;
  endtask

  // Refused writes
  task automatic soak_refused_write();
    logic [31:0] value;
    case (rng.range(0, 9))
      0: soak_write(ADDR_MODE + 12'(rng.range(1, 3)), 32'h2, 1'b1);
      1: soak_write(ADDR_WEIGHT + 12'(4 * rng.range(0, 31)), 32'h40, 1'b1, 4'(rng.range(0, 14)));
      2: soak_write(ADDR_STATS0 + 12'(4 * rng.range(0, 3)), $urandom, 1'b1);
      3: soak_write(ADDR_ID, 32'h0, 1'b1);
      4: soak_write(12'h044, 32'hFFFF_FFFF, 1'b1);
      5: soak_write(ADDR_WINDOW, {10'd0, 6'd5, 8'd0, 8'(2 * rng.range(0, 127))}, 1'b1);
      6: soak_write(ADDR_SLICER, 32'(rng.range(0, 15)), 1'b1);
      7: soak_write(ADDR_VOTE, rng.below(2) ? 32'd0 : 32'(rng.range(5, 7)), 1'b1);
      8: begin
        if (HAS_TRACKER) soak_write(ADDR_LOOP, 32'(rng.range(0, KI_MIN - 1)), 1'b1);
        else soak_write(ADDR_MODE, {23'd0, 1'b1, 8'(mode_word(shadow))}, 1'b1);
      end
      default: begin
        if (!HAS_CROSS) soak_write(ADDR_MODE, {27'd0, 1'(rng.range(0, 1)), 3'd0, 1'b1}, 1'b1);
        else soak_write(ADDR_VAR_CTRL, 32'(rng.range(21, 31)), 1'b1);
      end
    endcase
    reg_read(ADDR_MODE, value);
  endtask

  // Quiet point
  task automatic soak_quiet_point();
    soak_hold = 1;
    while (!soak_holding) @(posedge clk);
    check_stats();
    case (rng.range(0, 3))
      0: begin
        reg_write(ADDR_CTRL, 32'h0000_0100);
        soak_presented.delete();
      end
      1: reg_write(ADDR_STATUS, 32'(rng.range(1, 31)));
      2: reg_write(ADDR_VAR_CTRL, 32'(rng.range(0, 8)));
      default: reg_write(ADDR_IRQ_MASK, 32'(rng.range(0, 31)));
    endcase
    if (verbose) $display("[%0d] soak quiet point done", cycle);
    check_stats();
    soak_quiet_points++;
    soak_hold = 0;
  endtask

  // Reset in mid-traffic
  // We wait for the APB queue to empty first, so that no transfer of the
  // traffic before the reset is refused in it or runs after it.
  task automatic soak_reset();
    while (apb_q.size() > 0 || apb_done_id != apb_next_id) @(posedge clk);
    @(posedge clk);
    junk_in_reset = rng.range(0, 1);
    reset_left = rng.range(1, 6);
    @(negedge clk);
    while (reset_left > 0) @(negedge clk);
    soak_resets++;
    if (verbose) $display("[%0d] soak reset released", cycle);
    programmed = cfg_reset();
    programmed_valid = 1;
  endtask

  // New link
  task automatic soak_new_link(bit commit);
    cfg_t c;
    real snr_db;
    bit noisy;
    bit preload;
    int modulation;

    modulation = soak_pick_modulation();
    if (!HAS_CROSS && rng.below(3) == 0) begin
      soak_write(ADDR_MODE, {27'd0, 1'(rng.range(0, 1)), 2'd0, 1'(rng.range(0, 1)), 1'b1}, 1'b1);
    end
    c = soak_link(modulation, snr_db, noisy);
    soak_plant_linewidth = (rng.below(3) == 0) ? 0.0 : $pow(10.0, 3.0 + 3.0 * rng.uniform());
    soak_plant_offset = (rng.below(3) == 0) ? 0.0 : -100.0e6 + 200.0e6 * rng.uniform();
    preload = HAS_TRACKER && rng.below(3) == 0;
    if (preload && rng.below(2) == 0)
      c.preload = int'(soak_plant_offset * 16777216.0 / SYMBOL_RATE);
    if (verbose)
      $display("[%0d] soak link mod %0d joint %0d n1 %0d n2 %0d spacing %0d rshift %0d trk %0d", cycle,
               c.modulation, c.joint, c.n1, c.n2, c.spacing, c.rshift, c.trk_en,
               " vote %0d commit %0d preload %0d", c.vote, commit, preload);
    soak_program(c, commit, preload);
    soak_plant_cfg = c;
    soak_plant_snr_db = snr_db;
    soak_plant_noisy = noisy;
    soak_plant_pending = 1;
  endtask

  // Zero, saturated and random symbols
  function automatic void soak_corrupt(lth_beat beat);
    int kind;
    int share;
    kind = rng.range(0, 4);
    share = rng.range(1, 4);
    for (int k = 0; k < 2 * LANES; k++) begin
      if (share < 4 && rng.range(1, 4) > share) continue;
      case (kind)
        0: begin
          beat.sym_re[k] = 0;
          beat.sym_im[k] = 0;
        end
        1: begin
          beat.sym_re[k] = rng.range(0, 1) ? 511 : -512;
          beat.sym_im[k] = rng.range(0, 1) ? 511 : -512;
        end
        2: begin
          beat.sym_re[k] = rng.range(-512, 511);
          beat.sym_im[k] = rng.range(-512, 511);
        end
        3: begin
          beat.sym_re[k] = lth_quantizer::quantize_one(beat.value_re[k] * 4.0);
          beat.sym_im[k] = lth_quantizer::quantize_one(beat.value_im[k] * 4.0);
        end
        default: begin
          beat.sym_re[k] = rng.range(-2, 2);
          beat.sym_im[k] = rng.range(-2, 2);
        end
      endcase
    end
  endfunction

  function automatic int soak_pilot_spacing();
    int choices[9];
    choices = '{16, 17, 24, 32, 48, 64, 100, 256, 1000};
    return choices[rng.range(0, 8)];
  endfunction

  task automatic soak_traffic();
    lth_beat beat;
    int turns[3];
    turns = '{1, 2, -1};
    while (soak_running) begin
      if (soak_hold) begin
        while (stim_q.size() > 0 || gap_left > 0) @(posedge clk);
        soak_holding = 1;
        while (soak_hold) @(posedge clk);
        soak_holding = 0;
      end

      // Frame boundary
      if (tx.beat_in_frame == 0) begin
        if (soak_plant_pending) begin
          noise_on = soak_plant_noisy;
          link_snr_db = soak_plant_snr_db;
          plant_follow(soak_plant_cfg);
          laser.set_linewidth(soak_plant_linewidth);
          laser.set_offset_hz(soak_plant_offset);
          soak_plant_pending = 0;
          if (verbose) $display("[%0d] soak plant follows the new link", cycle);
        end
        if (rng.below(6) == 0) tx.frame_beats = (rng.below(3) == 0) ? rng.range(1, 4) :
            rng.range(4, 48);
        if (rng.below(6) == 0) tx.pilot_spacing = soak_pilot_spacing();
        if (verbose) $display("[%0d] soak frame of %0d beats, pilots every %0d", cycle,
                              tx.frame_beats, tx.pilot_spacing);
      end

      // Slips and long gaps
      if (rng.below(300) == 0) begin
        laser.inject_quarter_turn(turns[rng.range(0, 2)]);
        soak_slips++;
      end
      if (rng.below(250) == 0) begin
        while (stim_q.size() > 0 || gap_left > 0) @(posedge clk);
        wait_cycles(rng.range(61, 300));
      end

      beat = make_beat();
      if (rng.below(40) == 0) begin
        soak_corrupt(beat);
        soak_corrupted++;
      end
      queue_beat(beat);
      soak_beats++;
    end
  endtask

  // Port and counter watch
  // It runs on the falling edge, after the monitor has taken the rising one.
  task automatic soak_watch();
    int idle;
    int stuck;
    int seen_accepted;
    int seen_presented;
    int seen_transfer;
    bit started;
    bit moved;
    int regs[16];
    soak_counts_t entry;
    idle = 0;
    stuck = 0;
    seen_accepted = accepted;
    seen_presented = presented;
    seen_transfer = apb_done_id;
    started = 0;
    while (soak_running) begin
      @(negedge clk);
      if (apb_done_id != seen_transfer) begin
        soak_transfer_cycle[apb_done_id] = cycle;
        seen_transfer = apb_done_id;
      end
      if (in_reset || accepted < seen_accepted || presented < seen_presented) begin
        idle = 0;
        started = 0;
        seen_accepted = accepted;
        seen_presented = presented;
        soak_popped.delete();
        soak_presented.delete();
        continue;
      end

      moved = accepted != seen_accepted;
      if (moved) begin
        if (accepted >= 3) begin
          lth_model_regs(regs);
          entry.cycle = cycle;
          for (int p = 0; p < 2; p++) begin
            for (int f = 0; f < 4; f++) entry.counts[4*p+f] = regs[3+4*p+f];
          end
          soak_popped.push_back(entry);
        end
        seen_accepted = accepted;
      end
      if (presented != seen_presented) begin
        if (soak_popped.size() == 0) fail_text("soak: beat presented before the model gave it");
        entry = soak_popped.pop_front();
        entry.cycle = cycle;
        soak_presented.push_back(entry);
        if (soak_presented.size() > 16) void'(soak_presented.pop_front());
        if (verbose)
          $display("[%0d] soak out %0d counts %p", cycle, presented - 1, entry.counts);
        seen_presented = presented;
      end

      if (in_valid) begin
        if (started && idle == 1) soak_single_gaps++;
        if (started && idle > 60) soak_long_gaps++;
        started = 1;
        idle = 0;
      end else begin
        idle++;
      end
      if (moved || soak_hold) begin
        stuck = 0;
      end else if (++stuck > 5000) begin
        fail_text("soak: no beat accepted for 5000 cycles");
      end
    end
  endtask

  function automatic void soak_gap_pattern();
    case (rng.range(0, 4))
      0: gaps.probability = 0.0;
      1: begin
        gaps.probability = 0.3;
        gaps.max_length = 1;
      end
      2: begin
        gaps.probability = 0.15;
        gaps.max_length = 6;
      end
      3: begin
        gaps.probability = 0.05;
        gaps.max_length = 12;
      end
      default: begin
        gaps.probability = 0.5;
        gaps.max_length = 2;
      end
    endcase
  endfunction

  //--------------------------------------------------------------------------
  task automatic test_soak();
    int target;
    int reset_at[$];
    int resets_planned;
    int commits_before;
    logic [31:0] value;
    logic [11:0] addr;

    target = (LANES >= 16) ? 6000 : 12000;
    void'($value$plusargs("SOAK_BEATS=%d", target));
    resets_planned = (seed % 2 == 1) ? rng.range(1, 2) : rng.range(0, 1);
    for (int r = 0; r < resets_planned; r++) reset_at.push_back(rng.range(target / 5, target * 4 / 5));
    reset_at.sort();
    commits_before = commits_taken;

    // Traffic starts with the reset configuration
    tx.frame_beats = rng.range(4, 24);
    tx.pilot_spacing = soak_pilot_spacing();
    soak_running = 1;
    soak_hold = 0;
    soak_plant_pending = 0;
    programmed = cfg_reset();
    programmed_valid = 1;
    fork
      soak_traffic();
      soak_watch();
    join_none
    soak_new_link(1'b1);

    while (soak_beats < target) begin
      if (reset_at.size() > 0 && soak_beats >= reset_at[0]) begin
        void'(reset_at.pop_front());
        wait_cycles(rng.range(0, 20));
        soak_reset();
        soak_new_link(1'b1);
      end

      case (rng.range(0, 19))
        0, 1: soak_new_link(rng.below(5) != 0);
        2: soak_commit(rng.below(3) == 0);
        3, 4, 5: begin
          soak_scratch = shadow;
          random_shadow_write(soak_scratch);
        end
        6: soak_refused_write();
        7, 8, 13, 14: repeat (rng.range(1, 3)) soak_read_counter();
        9: begin
          addr = (rng.below(2) == 0) ? ADDR_STATUS : (HAS_TRACKER ? ADDR_FREQ : ADDR_CTRL);
          reg_read(addr, value);
        end
        10: reg_write(ADDR_IRQ_MASK, 32'(rng.range(0, 31)));
        11: soak_gap_pattern();
        12: if (rng.below(3) == 0) soak_quiet_point();
        default: wait_cycles(rng.range(1, 60));
      endcase
    end

    soak_hold = 1;
    while (!soak_holding) @(posedge clk);
    gaps.probability = 0.0;
    check_stats();
    soak_running = 0;
    wait_cycles(2);

    $display("soak: %0d beats, %0d commit writes (%0d with preload), %0d commits taken,",
             soak_beats, soak_commit_writes, soak_preload_commits, commits_taken - commits_before,
             " %0d resets, %0d slips, %0d corrupted beats, %0d single and %0d long gaps,",
             soak_resets, soak_slips, soak_corrupted, soak_single_gaps, soak_long_gaps,
             " %0d refused writes, %0d counter reads, %0d quiet points", soak_refused,
             soak_counter_reads, soak_quiet_points);

    // Scenario checks
    if (commits_taken - commits_before < 3)
      fail("soak commits taken", accepted, -1, -1, 3, commits_taken - commits_before);
    if (soak_resets != resets_planned) fail("soak resets", accepted, -1, -1, resets_planned,
                                            soak_resets);
    if (soak_long_gaps == 0) fail("soak gaps over 60 cycles", accepted, -1, -1, 1, 0);
    if (soak_refused == 0) fail("soak refused writes", accepted, -1, -1, 1, 0);
    if (HAS_TRACKER && soak_preload_commits == 0)
      fail("soak commits with preload", accepted, -1, -1, 1, 0);
  endtask
