// Top-level tests, included in lth_tb_top

class lth_tests;

  lth_rng rng;
  lth_rng apb_rng;
  lth_transmitter tx;
  lth_laser laser;
  lth_awgn awgn;
  lth_quantizer quant;
  real link_snr_db;
  bit noise_on;

  // APB tasks
  function automatic int apb_post(bit write, logic [11:0] addr, logic [31:0] data,
                                  logic [3:0] strb = 4'hF);
    apb_req_t r;
    r.id = ++apb_next_id;
    r.write = write;
    r.addr = addr;
    r.data = data;
    r.strb = strb;
    apb_q.push_back(r);
    return r.id;
  endfunction

  task automatic apb_wait(int id, output logic [31:0] rdata, output bit err);
    while (apb_done_id < id) @(posedge clk);
    rdata = apb_rdata[id];
    err = apb_err[id];
    apb_rdata.delete(id);
    apb_err.delete(id);
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb_wait(apb_post(1, addr, data, strb), rdata, err);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_wait(apb_post(0, addr, 0), data, err);
  endtask

  // Stimulus helpers
  task automatic reset_dut(int cycles, bit junk = 1'b1);
    junk_in_reset = junk;
    reset_left = cycles;
    gap_left = 0;
    @(negedge clk);
    while (reset_left > 0) @(negedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_accepted(int count);
    while (accepted < count) @(posedge clk);
  endtask

  // Waits until every input beat went in and every beat that can leave has left.
  // A beat driven on the last falling edge is not in expect_q until the monitor
  // accepts it, which after a long gap leaves expect_q empty for a moment, so we
  // look again after the wait.
  task automatic drain();
    do begin
      while (stim_q.size() > 0 || expect_q.size() > 0 || gap_left > 0) @(posedge clk);
      wait_cycles(4);
    end while (stim_q.size() > 0 || expect_q.size() > 0 || gap_left > 0);
  endtask

  // Failure reports from the test layer
  function automatic void fail(string field, int beat, int pol, int lane, longint expected,
                               longint got);
    report_fail(field, beat, pol, lane, expected, got);
  endfunction

  function automatic void register_fail(string field, int pol, longint expected, longint got);
    report_register_fail(field, accepted, pol, expected, got);
  endfunction

  function automatic void fail_text(string what);
    report_fail_text(what);
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int nominal_spacing(int modulation);
    case (modulation)
      0: return 1600;
      1: return 1120;
      2: return 960;
      default: return 640;
    endcase
  endfunction

  function automatic real nominal_snr(int modulation);
    case (modulation)
      0: return 17.0;
      1: return 20.0;
      2: return 23.0;
      default: return 26.0;
    endcase
  endfunction

  function automatic cfg_t cfg_link(int modulation, real snr_db);
    cfg_t c;
    int weights[32];
    c = cfg_reset();
    c.modulation = modulation;
    c.spacing = nominal_spacing(modulation);
    c.rshift = 5;
    c.n1 = min_int(63, NMAX1);
    c.n2 = min_int(15, NMAX2);
    c.ki = KI_MIN + 1;
    c.kp = KP_MIN + 2;
    lth_model_weights(modulation, snr_db, c.spacing, c.rshift, HAS_ML, 1, weights);
    for (int i = 0; i < 32; i++) begin
      c.weight[i] = weights[i];
    end
    for (int i = 0; i < 64; i++) begin
      c.pilot_seq[i] = rng.range(0, 3);
    end
    return c;
  endfunction

  // Register images of a configuration
  function automatic logic [31:0] mode_word(cfg_t c);
    return {23'd0, 1'(c.trk_en), 3'd0, 1'(c.joint), 2'd0, 2'(c.modulation)};
  endfunction

  function automatic logic [31:0] window_word(cfg_t c);
    return {10'd0, 6'(c.n2), 8'd0, 8'(c.n1)};
  endfunction

  function automatic logic [31:0] slicer_word(cfg_t c);
    return {13'd0, 3'(c.rshift), 2'd0, 14'(c.spacing)};
  endfunction

  function automatic logic [31:0] loop_word(cfg_t c);
    return {19'd0, 5'(c.kp), 3'd0, 5'(c.ki)};
  endfunction

  // Writes every shadow that differs from the last programmed image
  cfg_t programmed;
  bit programmed_valid;

  task automatic program_cfg(cfg_t c, bit commit = 1'b1, bit preload = 1'b0);
    int last;
    bit all;
    logic [31:0] rdata;
    bit err;
    all = !programmed_valid;
    last = 0;
    if (all || mode_word(c) != mode_word(programmed)) last = apb_post(1, ADDR_MODE, mode_word(c));
    if (all || window_word(c) != window_word(programmed))
      last = apb_post(1, ADDR_WINDOW, window_word(c));
    if (all || slicer_word(c) != slicer_word(programmed))
      last = apb_post(1, ADDR_SLICER, slicer_word(c));
    if (HAS_TRACKER) begin
      if (all || loop_word(c) != loop_word(programmed))
        last = apb_post(1, ADDR_LOOP, loop_word(c));
      if (all || c.preload != programmed.preload)
        last = apb_post(1, ADDR_PRELOAD, 32'(c.preload) & 32'hFFFF);
      if (all || c.lock_thr != programmed.lock_thr)
        last = apb_post(1, ADDR_LOCK_THR, 32'(c.lock_thr));
    end
    if (all || c.vote != programmed.vote) last = apb_post(1, ADDR_VOTE, 32'(c.vote));
    for (int i = 0; i < 32; i++) begin
      if (all || c.weight[i] != programmed.weight[i])
        last = apb_post(1, ADDR_WEIGHT + 12'(4 * i), 32'(c.weight[i]) & 32'hFF);
    end
    for (int i = 0; i < 64; i++) begin
      if (all || c.pilot_seq[i] != programmed.pilot_seq[i])
        last = apb_post(1, ADDR_PILOT_SEQ + 12'(4 * i), 32'(c.pilot_seq[i]));
    end
    if (commit) last = apb_post(1, ADDR_CTRL, {30'd0, preload, 1'b1});
    if (last != 0) apb_wait(last, rdata, err);
    programmed = c;
    programmed_valid = 1;
  endtask

  // Plant follows the configuration
  function automatic void plant_follow(cfg_t c);
    real energy;
    tx.modulation = c.modulation;
    tx.spacing = c.spacing;
    for (int i = 0; i < 64; i++) begin
      tx.pilot_seq[i] = c.pilot_seq[i];
    end
    energy = lth_mapper::mean_energy(c.modulation) * (real'(c.spacing) / 16.0) ** 2;
    if (noise_on) awgn.set_snr(link_snr_db, energy);
    else awgn.sigma = 0.0;
  endfunction

  function automatic lth_beat make_beat();
    lth_beat beat;
    beat = tx.next_beat();
    laser.apply(beat);
    awgn.apply(beat);
    quant.apply(beat);
    return beat;
  endfunction

  task automatic queue_beat(lth_beat beat);
    while (stim_q.size() >= 4) @(posedge clk);
    stim_q.push_back(beat);
  endtask

  task automatic send_beats(int count);
    repeat (count) queue_beat(make_beat());
  endtask

  // Finishes the current frame so that the next beat starts one
  task automatic finish_frame();
    while (tx.framing && tx.beat_in_frame != 0) queue_beat(make_beat());
  endtask

  // Register-visible state against the model, with the block drained
  task automatic check_stats();
    int regs[16];
    logic [31:0] value;
    drain();
    lth_model_regs(regs);

    if (HAS_TRACKER) begin
      reg_read(ADDR_FREQ, value);
      if ($signed(value[15:0]) != regs[0]) register_fail("FREQ.W", -1, regs[0],
                                                $signed(value[15:0]));
      if (int'(value[16]) != regs[1]) register_fail("FREQ.LOCK", -1, regs[1], value[16]);
      if (value[31:17] != 0) register_fail("FREQ.reserved", -1, 0, value);
    end else if (regs[0] != 0 || regs[1] != 0) begin
      register_fail("model W without tracker", -1, 0, regs[0]);
    end

    reg_read(ADDR_STATUS, value);
    if (value != 32'(regs[2] & 32'h1F)) register_fail("STATUS", -1, regs[2], value);
    if (irq !== |(value[4:0] & 5'(irq_mask)))
      register_fail("irq", -1, |(value[4:0] & 5'(irq_mask)), irq);

    for (int p = 0; p < 2; p++) begin
      logic [11:0] base;
      base = p ? ADDR_STATS1 : ADDR_STATS0;
      reg_read(base + 12'h000, value);
      if (value != 32'(regs[3+4*p])) register_fail("SLIP_CNT", p, regs[3+4*p], value);
      reg_read(base + 12'h004, value);
      if (value != 32'(regs[4+4*p])) register_fail("PILOT_CNT", p, regs[4+4*p], value);
      reg_read(base + 12'h008, value);
      if (value != 32'(regs[5+4*p])) register_fail("PILOT_ERR", p, regs[5+4*p], value);
      reg_read(base + 12'h00C, value);
      if (value != 32'(regs[6+4*p])) register_fail("VAR", p, regs[6+4*p], value);
    end
    if (verbose)
      $display("[%0d] stats W=%0d lock=%0d status=%0h slips=%0d/%0d pilots=%0d/%0d err=%0d/%0d",
               cycle, regs[0], regs[1], regs[2], regs[3], regs[7], regs[4], regs[8], regs[5],
               regs[9]);
  endtask

  // Plain link at one modulation, committed at the next frame start
  task automatic start_link(cfg_t c, bit preload = 1'b0);
    finish_frame();
    program_cfg(c, 1'b1, preload);
    plant_follow(c);
  endtask

  task automatic plant_init();
    rng = new(64'(seed));
    apb_rng = new(64'(seed) * 31 + 5);
    tx = new(LANES, seed);
    laser = new(rng);
    awgn = new(rng);
    quant = new();
    noise_on = 1;
    link_snr_db = 20.0;
    programmed_valid = 0;
    tx.pilot_spacing = (LANES >= 32) ? LANES / 2 : 32;
    tx.frame_beats = (LANES >= 64) ? 8 : 16;
    laser.set_linewidth(100.0e3);
  endtask

  function automatic void report_ber(string label);
    $display("  %s: BER %0.2e over %0d bits", label, ber.rate(), ber.bits);
    ber.clear();
  endfunction

  //--------------------------------------------------------------------------
  // Register map
  task automatic test_regs();
    logic [31:0] value;
    logic [31:0] data;
    cfg_t c;

    // every address after reset
    for (int a = 0; a < 4096; a += 4) reg_read(12'(a), value);
    check_stats();

    // misaligned and partial accesses
    for (int a = 1; a < 4; a++) begin
      reg_read(ADDR_ID + 12'(a), value);
      reg_read(ADDR_MODE + 12'(a), value);
      reg_write(ADDR_MODE + 12'(a), 32'h12);
      reg_write(ADDR_WEIGHT + 12'(a), 32'h55);
    end
    reg_write(ADDR_MODE, 32'h12, 4'b0111);
    reg_write(ADDR_MODE, 32'h12, 4'b1110);
    reg_write(ADDR_MODE, 32'h12, 4'b0000);
    reg_write(ADDR_WEIGHT, 32'h12, 4'b0001);
    reg_write(ADDR_IRQ_MASK, 32'h1F, 4'b0001);

    // read-only and unmapped
    reg_write(ADDR_ID, 32'h0);
    reg_write(ADDR_BUILD, 32'h0);
    reg_write(ADDR_TIMING, 32'h0);
    reg_write(ADDR_FREQ, 32'h1234);
    for (int a = 0; a < 16; a += 4) begin
      reg_write(ADDR_STATS0 + 12'(a), 32'h1);
      reg_write(ADDR_STATS1 + 12'(a), 32'h1);
    end
    reg_write(12'h00C, 32'hFFFFFFFF);
    reg_write(12'h03C, 32'hFFFFFFFF);
    reg_write(12'h044, 32'hFFFFFFFF);
    reg_write(12'h210, 32'hFFFFFFFF);
    reg_write(12'h230, 32'hFFFFFFFF);
    reg_write(12'hFFC, 32'hFFFFFFFF);
    if (!HAS_TRACKER) begin
      reg_write(ADDR_MODE, 32'h0000_0100);
      reg_write(ADDR_MODE, 32'h0000_0000);
      reg_write(ADDR_LOOP, 32'h0000_040D);
      reg_write(ADDR_PRELOAD, 32'h0000_1234);
      reg_write(ADDR_LOCK_THR, 32'h0000_0100);
    end

    // illegal values are refused whole
    if (!HAS_CROSS) begin
      reg_write(ADDR_MODE, 32'h0000_0011);
      reg_write(ADDR_MODE, 32'h0000_0003);
    end
    reg_write(ADDR_WINDOW, {10'd0, 6'd5, 8'd0, 8'd0});
    reg_write(ADDR_WINDOW, {10'd0, 6'd5, 8'd0, 8'd2});
    if (NMAX1 < 255) reg_write(ADDR_WINDOW, {10'd0, 6'd5, 8'd0, 8'(NMAX1 + 2)});
    if (HAS_ML) begin
      reg_write(ADDR_WINDOW, {10'd0, 6'd0, 8'd0, 8'd9});
      reg_write(ADDR_WINDOW, {10'd0, 6'd4, 8'd0, 8'd9});
      if (NMAX2 < 63) reg_write(ADDR_WINDOW, {10'd0, 6'(NMAX2 + 2), 8'd0, 8'd9});
    end
    reg_write(ADDR_SLICER, 32'h0004_0000);
    reg_write(ADDR_SLICER, 32'h0004_000F);
    if (HAS_TRACKER) begin
      reg_write(ADDR_LOOP, 32'(KI_MIN - 1));
      reg_write(ADDR_LOOP, 32'd25);
      reg_write(ADDR_LOOP, 32'd31);
      if (KP_MIN > 1) reg_write(ADDR_LOOP, {19'd0, 5'(KP_MIN - 1), 3'd0, 5'(KI_MIN)});
      reg_write(ADDR_LOOP, {19'd0, 5'd25, 3'd0, 5'(KI_MIN)});
    end
    for (int v = 0; v < 8; v++) begin
      if (v == 0 || v > 4) reg_write(ADDR_VOTE, 32'(v));
    end
    reg_write(ADDR_VAR_CTRL, 32'd21);
    reg_write(ADDR_VAR_CTRL, 32'd31);
    for (int a = ADDR_CTRL; a <= ADDR_VAR_CTRL; a += 4) begin
      reg_read(12'(a), value);
    end

    // legal values with reserved bits set
    reg_write(ADDR_MODE, 32'hFFFF_FEEC | (HAS_CROSS ? 32'h3 : 32'h2));
    reg_write(ADDR_WINDOW, 32'hFFC0_FF00 | {10'd0, 6'(NMAX2), 8'd0, 8'(NMAX1)});
    reg_write(ADDR_WINDOW, 32'h0001_0001);
    reg_write(ADDR_SLICER, 32'hFFF8_C000 | 32'h0007_3FFF);
    reg_write(ADDR_SLICER, 32'h0000_0010);
    if (HAS_TRACKER) begin
      reg_write(ADDR_LOOP, 32'hFFFF_E0E0 | {19'd0, 5'd24, 3'd0, 5'd24});
      reg_write(ADDR_LOOP, {19'd0, 5'(KP_MIN), 3'd0, 5'(KI_MIN)});
      reg_write(ADDR_LOOP, {19'd0, 5'd0, 3'd0, 5'(KI_MIN)});
      reg_write(ADDR_PRELOAD, 32'hABCD_8001);
      reg_write(ADDR_LOCK_THR, 32'h1234_FFFF);
    end
    for (int v = 1; v <= 4; v++) begin
      reg_write(ADDR_VOTE, 32'hFFFF_FFF8 | 32'(v));
    end
    reg_write(ADDR_VAR_CTRL, 32'hFFFF_FFE0 | 32'd20);
    reg_write(ADDR_VAR_CTRL, 32'd0);
    reg_write(ADDR_IRQ_MASK, 32'hFFFF_FFFF);
    reg_write(ADDR_STATUS, 32'hFFFF_FFFF);
    for (int i = 0; i < 32; i++) begin
      reg_write(ADDR_WEIGHT + 12'(4 * i), $urandom);
    end
    for (int i = 0; i < 64; i++) begin
      reg_write(ADDR_PILOT_SEQ + 12'(4 * i), $urandom);
    end
    for (int a = 0; a < 12'h300; a += 4) reg_read(12'(a), value);
    reg_write(ADDR_VAR_CTRL, 32'd10);

    // commit handshake without traffic, then one frame takes it
    reg_write(ADDR_CTRL, 32'h0000_0102);
    reg_read(ADDR_CTRL, value);
    reg_write(ADDR_CTRL, 32'h0000_0001);
    reg_read(ADDR_CTRL, value);
    reg_write(ADDR_CTRL, 32'h0000_0000);
    reg_read(ADDR_CTRL, value);
    if (value[0] !== 1'b1) fail("CTRL.COMMIT pending", accepted, -1, -1, 1, value[0]);
    c = cfg_link(0, 18.0);
    plant_follow(c);
    tx.restart_frame();
    send_beats(6);
    drain();
    reg_read(ADDR_CTRL, value);
    if (commits_taken != 1) fail("commits taken", accepted, -1, -1, 1, commits_taken);
    check_stats();

    // reset brings every register back
    reset_dut(2);
    for (int a = 0; a < 12'h300; a += 4) reg_read(12'(a), value);
    check_stats();
  endtask

  //--------------------------------------------------------------------------
  // Every modulation, joint off and on
  task automatic test_mods();
    int mods[$];
    cfg_t c;
    mods = HAS_CROSS ? '{0, 1, 2, 3} : '{0, 2};
    ber_enable = 1;
    foreach (mods[m]) begin
      for (int joint = 0; joint < 2; joint++) begin
        link_snr_db = nominal_snr(mods[m]);
        c = cfg_link(mods[m], link_snr_db);
        c.joint = joint;
        c.vote = rng.range(1, 4);
        start_link(c);
        send_beats(3 * tx.frame_beats);
        finish_frame();
        check_stats();
        report_ber($sformatf("mod %0d joint %0d", mods[m], joint));
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Window lengths at their limits
  task automatic test_windows();
    int n1_list[6];
    int n2_list[6];
    cfg_t c;
    n1_list = '{1, NMAX1, 1, NMAX1, 3, NMAX1 - 2};
    n2_list = '{1, NMAX2, NMAX2, 1, NMAX2 - 2, 3};
    link_snr_db = 18.0;
    for (int k = 0; k < 6; k++) begin
      c = cfg_link(k % 2 == 0 ? 0 : 2, link_snr_db);
      c.n1 = n1_list[k];
      c.n2 = n2_list[k];
      c.joint = k % 3 == 1;
      start_link(c);
      send_beats(2 * tx.frame_beats);
    end
    finish_frame();
    check_stats();
  endtask

  //--------------------------------------------------------------------------
  // The same input with and without gaps
  task automatic gap_run(real probability, int beats, output int unsigned hashes[$]);
    cfg_t c;
    plant_init();
    reset_dut(3);
    output_hash.delete();
    gaps.probability = 0.0;
    tx.frame_beats = 64;
    laser.set_linewidth(300.0e3);
    link_snr_db = 18.0;
    c = cfg_link(0, link_snr_db);
    c.joint = 1;
    start_link(c);
    gaps.probability = probability;
    gaps.max_length = 5;
    for (int b = 0; b < beats; b++) begin
      queue_beat(make_beat());
      if (tx.beat_in_frame == 4) begin
        // mode change well ahead of the next frame start
        wait_accepted(accepted + stim_q.size());
        c.joint = !c.joint;
        c.modulation = (c.modulation == 0) ? 2 : 0;
        program_cfg(c);
      end
    end
    drain();
    hashes = output_hash;
    check_stats();
    gaps.probability = 0.0;
  endtask

  task automatic test_gaps();
    int unsigned plain[$];
    int unsigned gapped[$];
    int beats;
    beats = (LANES >= 64) ? 150 : 200;
    gap_run(0.0, beats, plain);
    gap_run(0.35, beats, gapped);
    if (plain.size() != gapped.size())
      fail("output count with gaps", -1, -1, -1, plain.size(), gapped.size());
    foreach (plain[b]) if (plain[b] != gapped[b]) fail("output with gaps", b, -1, -1, plain[b], gapped[b]);
    if (plain.size() < beats - 4) fail("outputs seen", -1, -1, -1, beats - 2, plain.size());
  endtask

  //--------------------------------------------------------------------------
  // Carrier phase crossing +/-pi (and pi/4) between lane LANES-1 and lane 0
  task automatic crossing_segment(real target, real step);
    int lead;
    lead = 4;
    laser.frequency = step;
    laser.ramp = 0.0;
    laser.step_variance = 0.0;
    laser.phase = target - step * (real'(lead * LANES) - 0.5);
    send_beats(2 * lead);
  endtask

  task automatic test_wrap();
    cfg_t c;
    link_snr_db = 22.0;
    c = cfg_link(0, link_snr_db);
    start_link(c);
    send_beats(tx.frame_beats);
    crossing_segment(PI, 2.0e-3);
    crossing_segment(PI, -2.0e-3);
    crossing_segment(PI / 4.0, 1.0e-3);
    crossing_segment(-PI / 4.0, -1.0e-3);
    crossing_segment(PI, 2.0e-2);

    // random walk around pi
    laser.frequency = 0.0;
    laser.phase = PI;
    laser.set_linewidth(2.0e6);
    send_beats(3 * tx.frame_beats);
    c.joint = 1;
    start_link(c);
    laser.phase = PI;
    send_beats(2 * tx.frame_beats);
    finish_frame();
    check_stats();
  endtask

  //--------------------------------------------------------------------------
  // Commits on short frames with shadow writes in flight
  task automatic random_shadow_write(ref cfg_t c);
    int pick;
    logic [31:0] data;
    bit illegal;
    pick = apb_rng.range(0, 119);
    illegal = apb_rng.range(0, 19) == 0;
    if (pick >= 100) begin
      // the monitor predicts CTRL.COMMIT in every cycle from its own commit rule
      reg_read(pick < 112 ? ADDR_CTRL : ADDR_MODE + 12'(4 * apb_rng.range(0, 5)), data);
    end else if (pick < 35) begin
      reg_write(ADDR_CTRL, {30'd0, 1'(apb_rng.range(0, 3) == 0), 1'b1});
    end else if (pick < 50) begin
      c.modulation = HAS_CROSS ? apb_rng.range(0, 3) : 2 * apb_rng.range(0, 1);
      c.joint = apb_rng.range(0, 1);
      c.trk_en = HAS_TRACKER ? apb_rng.range(0, 1) : 0;
      reg_write(ADDR_MODE, mode_word(c));
    end else if (pick < 60) begin
      c.n1 = illegal ? 2 * apb_rng.range(0, NMAX1 / 2) : 2 * apb_rng.range(0, NMAX1 / 2) + 1;
      c.n2 = 2 * apb_rng.range(0, NMAX2 / 2) + 1;
      reg_write(ADDR_WINDOW, window_word(c));
    end else if (pick < 65) begin
      c.spacing = nominal_spacing(0) + apb_rng.range(-150, 150);
      c.rshift = apb_rng.range(4, 6);
      reg_write(ADDR_SLICER, illegal ? 32'd3 : slicer_word(c));
    end else if (pick < 70) begin
      c.ki = illegal ? KI_MIN - 1 : apb_rng.range(KI_MIN, 24);
      c.kp = apb_rng.range(0, 1) ? 0 : apb_rng.range(KP_MIN, 24);
      reg_write(ADDR_LOOP, loop_word(c));
    end else if (pick < 75) begin
      c.preload = apb_rng.range(-20000, 20000);
      reg_write(ADDR_PRELOAD, 32'(c.preload) & 32'hFFFF);
    end else if (pick < 78) begin
      c.lock_thr = apb_rng.range(0, 65535);
      reg_write(ADDR_LOCK_THR, 32'(c.lock_thr));
    end else if (pick < 83) begin
      c.vote = illegal ? 0 : apb_rng.range(1, 4);
      reg_write(ADDR_VOTE, 32'(c.vote));
    end else if (pick < 93) begin
      data = 32'(apb_rng.range(-127, 127));
      reg_write(ADDR_WEIGHT + 12'(4 * apb_rng.range(0, 31)), data);
    end else begin
      reg_write(ADDR_PILOT_SEQ + 12'(4 * apb_rng.range(0, 63)), 32'(apb_rng.range(0, 3)));
    end
  endtask

  // Writes whose access phase falls in the cycle of the taking beat. Beats
  // and requests are queued together after a rising edge, so the access of the
  // first request lines up with the second beat.
  task automatic commit_race(ref cfg_t c);
    lth_beat beat;
    int races;
    races = commit_races;
    tx.frame_beats = 64;
    for (int k = 0; k < 4; k++) begin
      drain();
      wait_cycles(LATENCY);
      reg_write(ADDR_CTRL, 32'h1);
      @(posedge clk);
      for (int b = 0; b < 6; b++) begin
        beat = make_beat();
        beat.frame_start = b == 1;
        stim_q.push_back(beat);
      end
      case (k)
        0: begin
          c.joint = !c.joint;
          void'(apb_post(1, ADDR_MODE, mode_word(c)));
        end
        1: void'(apb_post(1, ADDR_CTRL, 32'h1));
        2: void'(apb_post(1, ADDR_WEIGHT + 12'd20, 32'h81));
        default: void'(apb_post(1, ADDR_CTRL, 32'h3));
      endcase
      tx.restart_frame();
      send_beats(70);
    end
    check_stats();
    if (commit_races - races < 4) fail("commit races hit", accepted, -1, -1, 4,
                                       commit_races - races);
  endtask

  task automatic test_commit();
    cfg_t c;
    cfg_t scratch;
    bit done;
    int frames;
    frames = (LANES >= 64) ? 150 : 400;
    link_snr_db = 18.0;
    c = cfg_link(0, link_snr_db);
    start_link(c);
    send_beats(tx.frame_beats);
    finish_frame();
    scratch = c;
    done = 0;
    fork
      begin
        for (int f = 0; f < frames; f++) begin
          tx.frame_beats = rng.range(1, 4);
          send_beats(tx.frame_beats);
        end
        done = 1;
      end
      begin
        while (!done) begin
          random_shadow_write(scratch);
          wait_cycles(apb_rng.range(0, 3));
        end
      end
    join
    tx.frame_beats = 8;
    send_beats(8);
    check_stats();
    if (commits_taken < 4) fail("commits taken", accepted, -1, -1, 4, commits_taken);
    commit_race(scratch);
    if (verbose) $display("commits at beats %p", commit_beats);
  endtask

  //--------------------------------------------------------------------------
  // Joint mode toggled at frame starts near pi/4
  task automatic test_joint();
    cfg_t c;
    int frames;
    frames = 12;
    link_snr_db = 16.0;
    c = cfg_link(0, link_snr_db);
    tx.frame_beats = 56;
    laser.phase = PI / 4.0;
    laser.set_linewidth(500.0e3);
    laser.pol_offset[1] = 0.08;
    start_link(c);
    for (int f = 0; f < frames; f++) begin
      send_beats(1);
      c.joint = !c.joint;
      program_cfg(c);
      send_beats(tx.frame_beats - 1);
      if (f % 4 == 3) laser.phase = PI / 4.0;
    end
    check_stats();
    if (commits_taken < frames) fail("commits taken", accepted, -1, -1, frames, commits_taken);
  endtask

  //--------------------------------------------------------------------------
  // Reset in mid-traffic with a beat and an APB access right after release

  // first cycle after release
  task automatic check_release(bit err);
    if (first_accept_cycle != release_cycle)
      fail("beat in first cycle after release", 0, -1, -1, release_cycle, first_accept_cycle);
    if (first_access_cycle != release_cycle)
      fail("APB access in first cycle after release", 0, -1, -1, release_cycle,
           first_access_cycle);
    if (err) fail("write in first cycle after release", 0, -1, -1, 0, err);
  endtask

  task automatic restart_link(cfg_t c);
    send_beats(rng.range(2, 20));
    programmed_valid = 0;
    start_link(c);
    send_beats(2 * tx.frame_beats);
    check_stats();
  endtask

  task automatic test_reset();
    cfg_t c;
    int write_id;
    int read_id;
    logic [31:0] value;
    bit write_err;
    bit err;
    link_snr_db = 18.0;
    for (int round = 0; round < 3; round++) begin
      c = cfg_link(round == 1 ? 2 : 0, link_snr_db);
      programmed_valid = 0;
      start_link(c);
      send_beats(rng.range(3, 40));
      repeat (6) stim_q.push_back(make_beat());

      // reset while beats are in flight
      @(posedge clk);
      junk_in_reset = 1;
      reset_left = 1 + 2 * round;
      write_id = apb_post(1, ADDR_MODE, 32'h0000_0012);
      read_id = apb_post(0, ADDR_MODE, 0);
      @(negedge clk);
      while (reset_left > 0) @(negedge clk);
      apb_wait(write_id, value, write_err);
      apb_wait(read_id, value, err);
      check_release(write_err);

      // reset values, then the link again
      for (int a = ADDR_CTRL; a <= ADDR_VAR_CTRL; a += 4) begin
        reg_read(12'(a), value);
      end
      restart_link(c);
    end
  endtask

  //--------------------------------------------------------------------------
  // APB transfers while rst_n is held low in mid-traffic

  // Cycles with psel set and rst_n low, sampled on the rising edge like the
  // monitor and numbered by rising edges
  typedef struct {
    longint rise;
    bit access;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic ready;
    logic error;
    logic [31:0] rdata;
  } reset_phase_t;

  reset_phase_t reset_phases[$];
  longint rises;
  longint fall_rise;
  bit phases_watched;

  task automatic watch_reset_phases();
    reset_phase_t phase;
    while (phases_watched) begin
      @(posedge clk);
      rises++;
      if (!rst_n && psel) begin
        phase.rise = rises;
        phase.access = penable;
        phase.write = pwrite;
        phase.addr = paddr;
        phase.wdata = pwdata;
        phase.strb = pstrb;
        phase.ready = pready;
        phase.error = pslverr;
        phase.rdata = prdata;
        reset_phases.push_back(phase);
      end
    end
  endtask

  // rst_n falls some tenths of a nanosecond after a rising edge, before the
  // falling edge at 1 ns, and stays low until the test releases it
  task automatic fall_reset(int tenths);
    repeat (tenths) #0.1;
    reset_left = 1 << 20;
    rst_n <= 1'b0;
    fall_rise = rises;
  endtask

  task automatic apb_settle();
    while (apb_done_id < apb_next_id) @(posedge clk);
  endtask

  // Values after reset of the registers that the test accesses in reset
  function automatic logic [31:0] reset_word(logic [11:0] addr);
    case (addr)
      ADDR_ID: return 32'h4C544843;
      ADDR_WINDOW:
      return {10'd0, HAS_ML ? 6'(min_int(15, NMAX2)) : 6'd0, 8'd0, 8'(min_int(17, NMAX1))};
      ADDR_VAR_CTRL: return 32'd10;
      default: return 32'd0;
    endcase
  endfunction

  // Full-word write and its read-back
  function automatic void plan_write_read(ref apb_req_t plan[$], input logic [11:0] addr,
                                          input logic [31:0] data);
    apb_req_t r;
    r.write = 1;
    r.addr = addr;
    r.data = data;
    r.strb = 4'hF;
    plan.push_back(r);
    r.write = 0;
    plan.push_back(r);
  endfunction

  // A plain read keeps pwdata and pstrb from the transfer before it, so that
  // only paddr and pwrite change on the bus
  function automatic void plan_read(ref apb_req_t plan[$], input logic [11:0] addr);
    apb_req_t r;
    r = plan[$];
    r.write = 0;
    r.addr = addr;
    plan.push_back(r);
  endfunction

  // Legal full-word transfers, every write to a value other than the reset one
  function automatic void reset_plan(ref apb_req_t plan[$]);
    int weights[3];
    apb_req_t r;
    plan.delete();
    weights[0] = apb_rng.range(0, 31);
    weights[1] = (weights[0] + apb_rng.range(1, 15)) % 32;
    weights[2] = (weights[1] + apb_rng.range(1, 15)) % 32;

    plan_write_read(plan, ADDR_MODE, 32'd2);
    plan_read(plan, ADDR_ID);
    plan_write_read(plan, ADDR_WINDOW, {10'd0, 6'd3, 8'd0, 8'd5});

    // three weights, the last one read back
    r.write = 1;
    r.strb = 4'hF;
    for (int k = 0; k < 3; k++) begin
      r.addr = ADDR_WEIGHT + 12'(4 * weights[k]);
      r.data = 32'(apb_rng.range(1, 127) * (apb_rng.range(0, 1) ? 1 : -1)) & 32'hFF;
      plan.push_back(r);
    end
    plan_read(plan, r.addr);

    plan_write_read(plan, ADDR_IRQ_MASK, 32'h1F);
    plan_write_read(plan, ADDR_VAR_CTRL, 32'd3);
    plan_write_read(plan, ADDR_CTRL, 32'h3);
    plan_read(plan, ADDR_BUILD);
    plan_read(plan, ADDR_STATUS);
  endfunction

  task automatic test_reset_apb();
    cfg_t c;
    apb_req_t plan[$];
    int posted;
    int first;
    int in_reset;
    int write_id;
    logic [31:0] slicer;
    logic [31:0] value;
    bit err;
    reset_phase_t phase;
    reset_phase_t accesses[$];

    link_snr_db = 18.0;
    gaps.probability = 0.3;
    gaps.max_length = 3;
    phases_watched = 1;
    fork
      watch_reset_phases();
    join_none

    for (int round = 0; round < 3; round++) begin
      c = cfg_link(2, link_snr_db);
      c.joint = round % 2;
      programmed_valid = 0;
      start_link(c);
      send_beats(rng.range(3, 30));

      // The beats around the fall come from the middle of a frame, so that no
      // frame start right after release can take a COMMIT wrongly kept in
      // reset before CTRL is read back.
      finish_frame();
      send_beats(2);
      repeat (4) stim_q.push_back(make_beat());
      reset_plan(plan);
      apb_settle();
      reset_phases.delete();
      apb_in_reset = 1;
      posted = 0;

      // Round 0 falls with APB idle and starts the MODE write in the next
      // cycle. Round 1 falls after the setup phase of that write, and round 2
      // in a burst of transfers.
      case (round)
        0: begin
          @(posedge clk);
          fall_reset(3);
          @(posedge clk);
          plan[0].id = apb_post(1, plan[0].addr, plan[0].data, plan[0].strb);
          posted = 1;
        end
        1: begin
          @(posedge clk);
          plan[0].id = apb_post(1, plan[0].addr, plan[0].data, plan[0].strb);
          posted = 1;
          @(posedge clk);
          fall_reset(6);
        end
        default: begin
          @(posedge clk);
          first = apb_rng.range(2, 6);
          for (; posted < first; posted++) begin
            plan[posted].id = apb_post(plan[posted].write, plan[posted].addr, plan[posted].data,
                                       plan[posted].strb);
          end
          wait_cycles(apb_rng.range(0, 5));
          fall_reset(apb_rng.range(1, 9));
        end
      endcase
      first = posted;

      // the rest in reset, with idle cycles now and then
      for (; posted < plan.size(); posted++) begin
        plan[posted].id = apb_post(plan[posted].write, plan[posted].addr, plan[posted].data,
                                   plan[posted].strb);
        if (apb_rng.range(0, 2) == 0) begin
          apb_settle();
          wait_cycles(apb_rng.range(1, 3));
        end
      end
      apb_settle();
      if (rst_n !== 1'b0 || reset_left == 0) fail_text("reset ended early");

      // every access phase in reset is refused
      accesses.delete();
      foreach (reset_phases[k]) begin
        if (reset_phases[k].access) accesses.push_back(reset_phases[k]);
      end
      in_reset = accesses.size();
      if (in_reset < plan.size() - first || in_reset > plan.size())
        fail_text($sformatf("%0d access phases in reset, %0d to %0d posted", in_reset,
                            plan.size() - first, plan.size()));
      foreach (accesses[k]) begin
        apb_req_t r;
        r = plan[plan.size()-in_reset+k];
        phase = accesses[k];
        if (phase.write !== r.write || phase.addr !== r.addr)
          fail_text($sformatf("access %0d in reset at 0x%03h, expected 0x%03h", k, phase.addr,
                              r.addr));
        if (phase.ready !== 1'b1)
          register_fail($sformatf("pready in reset [0x%03h]%s", r.addr, r.write ? "w" : "r"), -1,
                        1, phase.ready);
        if (phase.error !== 1'b1)
          register_fail($sformatf("pslverr in reset [0x%03h]%s", r.addr, r.write ? "w" : "r"),
                        -1, 1, phase.error);
        if (phase.rdata !== 32'd0)
          register_fail($sformatf("prdata in reset [0x%03h]%s", r.addr, r.write ? "w" : "r"), -1,
                        0, phase.rdata);
      end

      // Cycle 0 holds the fall, so the MODE write of round 0 has its setup
      // phase in cycle 1 and its access phase in cycle 2, and that of round 1
      // its access phase in cycle 0.
      if (round == 0) begin
        phase = reset_phases[0];
        if (phase.access || phase.rise != fall_rise + 2 || !phase.write ||
            phase.addr != ADDR_MODE || phase.wdata != 32'd2 || phase.strb != 4'hF)
          fail_text($sformatf("MODE write setup phase in cycle %0d", phase.rise - fall_rise - 1));
        if (accesses[0].rise != fall_rise + 3)
          fail_text($sformatf("MODE write access phase in cycle %0d",
                              accesses[0].rise - fall_rise - 1));
      end
      if (round == 1 && accesses[0].rise != fall_rise + 1)
        fail_text($sformatf("MODE write access phase in cycle %0d",
                            accesses[0].rise - fall_rise - 1));
      foreach (plan[k]) apb_wait(plan[k].id, value, err);

      // top up the beats for release, still inside the frame
      while (stim_q.size() < 6 && tx.beat_in_frame != 0) stim_q.push_back(make_beat());
      if (stim_q.size() == 0) fail_text("no beat ready for release");

      // release, with a beat and a write in the first cycle after it
      slicer = {13'd0, 3'd6, 2'd0, 14'd2000};
      write_id = apb_post(1, ADDR_SLICER, slicer);
      reset_left = 1;
      apb_wait(write_id, value, err);
      apb_in_reset = 0;
      check_release(err);

      // nothing written in reset was kept, CTRL first before a frame start
      reg_read(ADDR_CTRL, value);
      if (value !== reset_word(ADDR_CTRL)) register_fail("CTRL after reset", -1, 0, value);
      foreach (plan[k]) begin
        if (plan[k].write && plan[k].addr != ADDR_CTRL) begin
          reg_read(plan[k].addr, value);
          if (value !== reset_word(plan[k].addr))
            register_fail($sformatf("0x%03h after reset", plan[k].addr), -1,
                          reset_word(plan[k].addr), value);
        end
      end
      reg_read(ADDR_ID, value);
      if (value !== reset_word(ADDR_ID)) register_fail("ID after reset", -1, reset_word(ADDR_ID),
                                                      value);
      reg_read(ADDR_SLICER, value);
      if (value !== slicer) register_fail("SLICER written after release", -1, slicer, value);
      if (verbose) begin
        $display("[%0d] round %0d: %0d access phases in reset, %0d before it", cycle, round,
                 in_reset, plan.size() - in_reset);
        foreach (reset_phases[k])
          $display("  cycle %0d of reset: %0s %0s 0x%03h pready %b pslverr %b prdata %h",
                   reset_phases[k].rise - fall_rise - 1,
                   reset_phases[k].access ? "access" : "setup",
                   reset_phases[k].write ? "write" : "read", reset_phases[k].addr,
                   reset_phases[k].ready, reset_phases[k].error, reset_phases[k].rdata);
      end

      // the link again
      restart_link(c);
    end
    phases_watched = 0;
    gaps.probability = 0.0;
  endtask

  //--------------------------------------------------------------------------
  // Zero and saturated symbols
  task automatic test_extremes();
    cfg_t c;
    lth_beat beat;
    link_snr_db = 18.0;
    c = cfg_link(0, link_snr_db);
    start_link(c);
    send_beats(4);
    for (int segment = 0; segment < 6; segment++) begin
      for (int b = 0; b < 8; b++) begin
        beat = make_beat();
        for (int k = 0; k < 2 * LANES; k++) begin
          int pick;
          pick = rng.range(0, 9);
          case (segment)
            0: begin
              beat.sym_re[k] = 0;
              beat.sym_im[k] = 0;
            end
            1: begin
              beat.sym_re[k] = rng.range(0, 1) ? 511 : -512;
              beat.sym_im[k] = rng.range(0, 1) ? 511 : -512;
            end
            2: begin
              beat.sym_re[k] = lth_quantizer::quantize_one(beat.value_re[k] * 3.0);
              beat.sym_im[k] = lth_quantizer::quantize_one(beat.value_im[k] * 3.0);
            end
            3: begin
              if (pick < 3) begin
                beat.sym_re[k] = 0;
                beat.sym_im[k] = 0;
              end else if (pick < 5) begin
                beat.sym_re[k] = rng.range(0, 1) ? 511 : -512;
                beat.sym_im[k] = rng.range(-512, 511);
              end else if (pick < 6) begin
                beat.sym_re[k] = -512;
                beat.sym_im[k] = -512;
              end
            end
            4: begin
              beat.sym_re[k] = rng.range(-512, 511);
              beat.sym_im[k] = rng.range(-512, 511);
            end
            default: begin
              if (pick < 5) begin
                beat.sym_re[k] = 0;
                beat.sym_im[k] = pick - 2;
              end
            end
          endcase
        end
        queue_beat(beat);
      end
      send_beats(2);
    end
    finish_frame();
    check_stats();
  endtask

  //--------------------------------------------------------------------------
  // Corner regions of 32QAM and 128QAM
  task automatic test_corners();
    cfg_t c;
    lth_beat beat;
    real scale;
    real low;
    real high;
    if (!HAS_CROSS) fail_text("corners needs a build with HAS_CROSS");
    for (int pass = 0; pass < 4; pass++) begin
      int modulation;
      modulation = (pass % 2 == 0) ? 1 : 3;
      link_snr_db = 30.0;
      c = cfg_link(modulation, link_snr_db);
      c.joint = pass >= 2;
      noise_on = 0;
      laser.step_variance = 0.0;
      laser.frequency = 0.0;
      laser.phase = (pass >= 2) ? 0.01 : 0.0;
      start_link(c);
      scale = real'(c.spacing) / 16.0;
      low = (modulation == 1) ? 3.2 : 7.2;
      high = (modulation == 1) ? 6.2 : 12.0;
      for (int b = 0; b < 3 * tx.frame_beats; b++) begin
        beat = make_beat();
        for (int k = 0; k < 2 * LANES; k++) begin
          real mag_re;
          real mag_im;
          if (beat.pilot[k] || rng.range(0, 3) == 0) continue;
          mag_re = low + (high - low) * rng.uniform();
          mag_im = (rng.range(0, 2) == 0) ? mag_re : low + (high - low) * rng.uniform();
          beat.sym_re[k] = lth_quantizer::quantize_one((rng.range(0, 1) ? 1.0 : -1.0) * mag_re *
                                                       scale);
          beat.sym_im[k] = lth_quantizer::quantize_one((rng.range(0, 1) ? 1.0 : -1.0) * mag_im *
                                                       scale);
          if (rng.range(0, 3) == 0) beat.sym_im[k] = (beat.sym_im[k] < 0) ?
              -((beat.sym_re[k] < 0) ? -beat.sym_re[k] : beat.sym_re[k]) :
              ((beat.sym_re[k] < 0) ? -beat.sym_re[k] : beat.sym_re[k]);
        end
        queue_beat(beat);
      end
      finish_frame();
    end
    check_stats();
  endtask

  //--------------------------------------------------------------------------
  // Slips, counters, VAR, STATUS and irq
  task automatic test_stats();
    cfg_t c;
    link_snr_db = 19.0;
    c = cfg_link(0, link_snr_db);
    c.vote = 2;
    reg_write(ADDR_VAR_CTRL, 32'd3);
    reg_write(ADDR_IRQ_MASK, 32'h01);
    start_link(c);
    send_beats(2 * tx.frame_beats);
    laser.quarter_turn_rate = 1.0 / 1500.0;
    for (int round = 0; round < 4; round++) begin
      c.vote = round + 1;
      start_link(c);
      send_beats(3 * tx.frame_beats);
      check_stats();
      case (round)
        0: reg_write(ADDR_STATUS, 32'h0000_0001);
        1: reg_write(ADDR_CTRL, 32'h0000_0100);
        2: begin
          reg_write(ADDR_VAR_CTRL, 32'd1);
          reg_write(ADDR_IRQ_MASK, 32'h1F);
        end
        default: reg_write(ADDR_STATUS, 32'h0000_001F);
      endcase
      check_stats();
    end
    laser.quarter_turn_rate = 0.0;
    reg_write(ADDR_VAR_CTRL, 32'd0);
    send_beats(tx.frame_beats);
    check_stats();
  endtask

  //--------------------------------------------------------------------------
  // Frequency tracker
  task automatic expect_lock(real word, real tolerance);
    int regs[16];
    lth_model_regs(regs);
    if (regs[1] != 1) fail("tracker lock", accepted, -1, -1, 1, regs[1]);
    if (real'(regs[0]) > word + tolerance || real'(regs[0]) < word - tolerance)
      fail("tracker W", accepted, -1, -1, longint'(word), regs[0]);
  endtask

  task automatic tracker_run(real word, real ramp_words, int ki, int kp, bit preload,
                             int beats, bit check_hold, real tolerance = 1200.0,
                             bit reset_lock_thr = 1'b0, int lock_thr = 30000,
                             int hold_beats = -1);
    cfg_t c;
    real linewidth;
    int regs[16];
    if (!HAS_TRACKER) fail_text("tracker test needs a build with HAS_TRACKER");
    if (hold_beats < 0) hold_beats = 8 * tx.frame_beats;
    if (!$value$plusargs("SNR=%f", link_snr_db)) link_snr_db = 24.0;
    c = cfg_link(0, link_snr_db);
    c.n1 = min_int(63, NMAX1);
    c.trk_en = 1;
    // With reset_lock_thr the register is never written and keeps its reset
    // value, so the program starts from the reset image.
    if (reset_lock_thr) begin
      programmed = cfg_reset();
      programmed_valid = 1;
    end else begin
      c.lock_thr = lock_thr;
      void'($value$plusargs("LOCK_THR=%d", c.lock_thr));
    end

    // The laser random walk alone moves Delta by thousands of A18 units per
    // beat at 100 kHz, far past LOCK_THR, so we keep the carrier clean here.
    if (!$value$plusargs("LINEWIDTH=%f", linewidth)) linewidth = 0.0;
    laser.set_linewidth(linewidth);
    c.ki = ki;
    c.kp = kp;
    c.preload = preload ? int'(word) : 0;
    laser.set_offset_a24(word);
    laser.ramp = 2.0 * PI * ramp_words / 16777216.0;
    start_link(c, preload);
    for (int b = 0; b < beats; b += 4 * tx.frame_beats) begin
      send_beats(4 * tx.frame_beats);
      check_stats();
    end
    if (check_hold) begin
      lth_model_regs(regs);
      expect_lock(laser.frequency * 16777216.0 / (2.0 * PI), tolerance);
      reg_write(ADDR_STATUS, 32'h1F);
      send_beats(hold_beats);
      check_stats();
      expect_lock(laser.frequency * 16777216.0 / (2.0 * PI), tolerance);
      lth_model_regs(regs);
      if (regs[2][2]) fail("TRK_UNLOCK after lock", accepted, -1, -1, 0, 1);
    end
  endtask

  // Beat-by-beat record of the model's FREQ and LOCK, and completion cycles of
  // APB transfers, sampled on the falling edge after the monitor has run
  longint beat_cycle[int];
  int beat_word[int];
  bit beat_lock[int];
  longint transfer_cycle[int];
  bit watching;
  bit polling;
  int freq_ids[$];
  logic [31:0] freq_values[$];

  task automatic watch();
    int seen_beats;
    int seen_transfer;
    int regs[16];
    seen_beats = accepted;
    seen_transfer = apb_done_id;
    while (watching) begin
      @(negedge clk);
      if (accepted != seen_beats) begin
        if (accepted != seen_beats + 1) fail_text("watcher missed a beat");
        lth_model_regs(regs);
        beat_cycle[accepted-1] = cycle;
        beat_word[accepted-1] = regs[0];
        beat_lock[accepted-1] = regs[1][0];
        seen_beats = accepted;
      end
      if (apb_done_id != seen_transfer) begin
        transfer_cycle[apb_done_id] = cycle;
        seen_transfer = apb_done_id;
      end
    end
  endtask

  // Back-to-back FREQ reads, kept as transfer id and value
  task automatic poll_freq();
    logic [31:0] value;
    bit err;
    int id;
    while (polling) begin
      id = apb_post(0, ADDR_FREQ, 0);
      apb_wait(id, value, err);
      if (err) register_fail("FREQ pslverr", -1, 0, 1);
      freq_ids.push_back(id);
      freq_values.push_back(value);
    end
  endtask

  // Beat watcher and FREQ polling around a tracker run
  task automatic start_freq_watch();
    watching = 1;
    polling = 1;
    fork
      watch();
      poll_freq();
    join_none
  endtask

  task automatic stop_freq_watch();
    polling = 0;
    drain();
    watching = 0;
    wait_cycles(2);
    check_stats();
  endtask

  // Every FREQ read against the model after the last beat accepted two or
  // more cycles before the access cycle
  task automatic check_freq_reads(int last);
    int beat;
    beat = -1;
    for (int r = 0; r < freq_ids.size(); r++) begin
      longint at;
      if (!transfer_cycle.exists(freq_ids[r])) fail_text("FREQ read without a completion cycle");
      at = transfer_cycle[freq_ids[r]];
      while (beat < last && beat_cycle[beat+1] <= at - 2) beat++;
      if (beat < 0) begin
        if (freq_values[r] != 0) register_fail("FREQ before the first beat", -1, 0, freq_values[r]);
      end else begin
        if ($signed(freq_values[r][15:0]) != beat_word[beat])
          register_fail($sformatf("FREQ.W after beat %0d", beat), -1, beat_word[beat],
                        $signed(freq_values[r][15:0]));
        if (freq_values[r][16] != beat_lock[beat])
          register_fail($sformatf("FREQ.LOCK after beat %0d", beat), -1, beat_lock[beat],
                        freq_values[r][16]);
      end
    end
  endtask

  // Pull-in from +80 MHz (21845 A24 per symbol) with LOCK_THR at its reset
  // value. The block average of a given offset scales with LANES, so at
  // LANES = 16 the reset threshold stands for about 15000 A24 units per symbol.
  // We run the integral path alone at KI_MIN, which pulls in within about 200
  // beats, before the first block ends. A slower loop would lock during the
  // pull-in at this width.
  task automatic test_trk_lock80();
    localparam real WORD = 21845.0;
    localparam int TOLERANCE = 1000;
    localparam int BLOCK = 256;
    cfg_t c;
    int commit;
    int last;
    int pulled;
    int first_lock;
    int first_end;
    int bound;
    int regs[16];

    if (!HAS_TRACKER) fail_text("tracker test needs a build with HAS_TRACKER");
    link_snr_db = 24.0;
    c = cfg_link(0, link_snr_db);
    c.n1 = min_int(63, NMAX1);
    c.trk_en = 1;
    c.ki = KI_MIN;
    c.kp = 0;
    programmed = cfg_reset();
    programmed_valid = 1;
    laser.set_linewidth(0.0);
    laser.set_offset_a24(WORD);

    start_freq_watch();
    start_link(c);
    send_beats(1200);
    stop_freq_watch();

    if (commit_beats.size() != 1) fail_text($sformatf("%0d commits taken", commit_beats.size()));
    commit = commit_beats[0];
    last = accepted - 1;
    if (!beat_cycle.exists(last) || !beat_cycle.exists(0)) fail_text("watcher lost beats");

    check_freq_reads(last);

    // Pull-in: the first beat from which |W - 21845| stays within TOLERANCE
    pulled = -1;
    for (int k = last; k >= commit; k--) begin
      if (beat_word[k] > int'(WORD) + TOLERANCE || beat_word[k] < int'(WORD) - TOLERANCE) break;
      pulled = k;
    end
    if (pulled < 0) fail_text("W not within the tolerance at the end");

    // First block of measured slopes ends 255 beats after the commit (or after
    // beat D); the lock must come with the first block made only of slopes
    // measured after the pull-in, that is by the first block end at or after
    // pulled + D + 255.
    first_lock = -1;
    for (int k = 0; k <= last; k++) begin
      if (beat_lock[k]) begin
        first_lock = k;
        break;
      end
    end
    first_end = ((commit > DELAY_D) ? commit : DELAY_D + 1) + BLOCK - 1;
    bound = first_end;
    while (bound < pulled + DELAY_D + BLOCK - 1) bound += BLOCK;
    $display("trk_lock80: commit at beat %0d, pulled in at %0d, first lock at %0d, bound %0d,",
             commit, pulled, first_lock, bound, " %0d FREQ reads", freq_ids.size());
    if (freq_ids.size() < accepted / 4) fail_text($sformatf("only %0d FREQ reads", freq_ids.size()));
    if (bound > last) fail_text("run too short for the lock bound");
    if (first_lock < 0) fail("tracker lock", last, -1, -1, 1, 0);
    if (first_lock < pulled) fail("lock before pull-in", first_lock, -1, -1, pulled, first_lock);
    if (first_lock > bound) fail("lock late", first_lock, -1, -1, bound, first_lock);
    for (int k = first_lock; k <= last; k++) begin
      if (!beat_lock[k]) fail("lock dropped", k, -1, -1, 1, 0);
    end
    lth_model_regs(regs);
    if (regs[2][2]) fail("TRK_UNLOCK", last, -1, -1, 0, 1);
  endtask

  // LOCK_THR that stands for 1875 A24 units per symbol, the offset of the
  // reset value at LANES = 128
  function automatic int scaled_lock_thr();
    return 1875 * LANES / 8;
  endfunction

  // The loop of trk_pullin_pos at LANES = 16 (KI = 8, KP = 4, 1600 beats)
  // carried to this build. KI stays, the beats scale with 16 / LANES, and
  // below 16 lanes the proportional path is left off. The start is the edge
  // of the specified range. +KP sets another proportional shift.
  task automatic scaled_pullin(real word);
    localparam int REFERENCE_LANES = 16;
    localparam int KI = 8;
    localparam int REFERENCE_KP = 4;
    localparam int REFERENCE_BEATS = 1600;
    int kp;
    int beats;
    int hold;

    if (KI < KI_MIN) fail_text($sformatf("KI = %0d is illegal at LANES = %0d", KI, LANES));
    kp = (LANES >= REFERENCE_LANES) ? REFERENCE_KP + $clog2(LANES / REFERENCE_LANES) : 0;
    void'($value$plusargs("KP=%d", kp));
    beats = REFERENCE_BEATS * REFERENCE_LANES / LANES;
    hold = 8 * tx.frame_beats;
    if (LANES < REFERENCE_LANES) hold = hold * REFERENCE_LANES / LANES;
    $display("scaled pull-in: KI %0d, KP %0d, LOCK_THR %0d, %0d beats, hold %0d", KI, kp,
             scaled_lock_thr(), beats, hold);
    tracker_run(word, 0.0, KI, kp, 0, beats, 1, 1200.0, 0, scaled_lock_thr(), hold);
  endtask

  // LOCK against the offset that the scaled LOCK_THR stands for. Each commit
  // preloads W at a set distance from the carrier offset, and KI = 24 holds
  // it there, so every block average is 1.5 or 0.5 times the threshold.
  // +LOCK_THR programs another threshold but keeps the distances.
  task automatic test_trk_lock_thr();
    localparam real WORD = 13653.0;
    localparam real LOCK_OFFSET = 1875.0;
    localparam int BLOCK = 256;
    localparam int SEGMENTS = 4;
    real distance[SEGMENTS];
    int preload[SEGMENTS];
    cfg_t c;
    int first;
    int next;
    int last;
    int want;
    int checked;

    if (!HAS_TRACKER) fail_text("tracker test needs a build with HAS_TRACKER");
    distance = '{1.5, 0.5, -0.5, -1.5};
    link_snr_db = 24.0;
    c = cfg_link(0, link_snr_db);
    c.n1 = min_int(63, NMAX1);
    c.trk_en = 1;
    c.ki = 24;
    c.kp = 0;
    c.lock_thr = scaled_lock_thr();
    void'($value$plusargs("LOCK_THR=%d", c.lock_thr));
    laser.set_linewidth(0.0);
    laser.set_offset_a24(WORD);

    start_freq_watch();
    for (int s = 0; s < SEGMENTS; s++) begin
      preload[s] = int'(WORD - distance[s] * LOCK_OFFSET);
      c.preload = preload[s];
      start_link(c, 1'b1);
      send_beats(4 * BLOCK);
      check_stats();
    end
    stop_freq_watch();

    if (commit_beats.size() != SEGMENTS)
      fail_text($sformatf("%0d commits taken", commit_beats.size()));
    last = accepted - 1;
    if (!beat_cycle.exists(last) || !beat_cycle.exists(0)) fail_text("watcher lost beats");
    check_freq_reads(last);
    if (freq_ids.size() < accepted / 4) fail_text($sformatf("only %0d FREQ reads", freq_ids.size()));

    // LOCK from the preload's own blocks: never at 1.5 thresholds, and at 0.5
    // from the end of the first block made only of slopes after the preload
    checked = 0;
    for (int s = 0; s < SEGMENTS; s++) begin
      first = commit_beats[s];
      next = (s + 1 < SEGMENTS) ? commit_beats[s+1] : last + 1;
      if (next - first < 3 * BLOCK) fail_text($sformatf("segment %0d too short", s));
      for (int k = first; k < next; k++) begin
        if (beat_word[k] > preload[s] + 1 || beat_word[k] < preload[s] - 1)
          fail("W held", k, -1, -1, preload[s], beat_word[k]);
        want = -1;
        if (distance[s] > 1.0 || distance[s] < -1.0 || k < first + BLOCK) want = 0;
        else if (k >= first + 2 * BLOCK) want = 1;
        if (want >= 0) begin
          checked++;
          if (int'(beat_lock[k]) != want)
            fail($sformatf("LOCK at %0.1f thresholds", distance[s]), k, -1, -1, want, beat_lock[k]);
        end
      end
    end
    $display("trk_lock_thr: LOCK_THR %0d, commits at beats %0d %0d %0d %0d, %0d beats checked,",
             c.lock_thr, commit_beats[0], commit_beats[1], commit_beats[2], commit_beats[3],
             checked, " %0d FREQ reads", freq_ids.size());
  endtask

  `include "lth_cover_tests.sv"
  `include "lth_soak_test.sv"

  //--------------------------------------------------------------------------
  task automatic run_test();
    plant_init();
    wait_cycles(8);
    case (test_name)
      "regs": test_regs();
      "mods": test_mods();
      "windows": test_windows();
      "gaps": test_gaps();
      "wrap": test_wrap();
      "commit": test_commit();
      "joint": test_joint();
      "reset": test_reset();
      "reset_apb": test_reset_apb();
      "extremes": test_extremes();
      "corners": test_corners();
      "stats": test_stats();
      "trk_pullin_pos": tracker_run(27340.0, 0.0, KI_MIN + 1, KP_MIN + 2, 0, 1600, 1);
      "trk_pullin_neg": tracker_run(-27340.0, 0.0, KI_MIN + 1, KP_MIN + 2, 0, 1600, 1);
      "trk_ramp": tracker_run(0.0, 13670.0 / (1600.0 * LANES), KI_MIN + 1, KP_MIN + 2, 0, 1600, 0);
      "trk_gain": tracker_run(13670.0, 0.0, KI_MIN, KP_MIN, 0, 1200, 1, 4000.0);
      "trk_lock50": tracker_run(13670.0, 0.0, KI_MIN + 2, 0, 1, 600, 1, 1200.0, 1);
      "trk_lock80": test_trk_lock80();
      "trk_scaled_pos": scaled_pullin(27307.0);
      "trk_scaled_neg": scaled_pullin(-27307.0);
      "trk_lock_thr": test_trk_lock_thr();
      "cover_gaps": test_cover_gaps();
      "cover_pilots": test_cover_pilots();
      "cover_slips": test_cover_slips();
      "cover_tracker": test_cover_tracker();
      "cover_fields": test_cover_fields();
      "soak": test_soak();
      default: fail_text({"unknown test ", test_name});
    endcase
  endtask

endclass
