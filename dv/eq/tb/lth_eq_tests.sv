// Top-level tests, included in lth_eq_tb_top

class lth_eq_tests;

  // Output scale of the ring tables and the plant's quantizer scale
  localparam real RING_SCALE = 128.0;
  localparam int RING_SHIFT = 9;
  localparam real PLANT_SCALE = 180.0;

  int checks;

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

  // Access whose error response the test states itself, beside the monitor's rule
  task automatic expect_error(bit write, logic [11:0] addr, logic [31:0] data, bit error,
                              logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb_wait(apb_post(write, addr, data, strb), rdata, err);
    checks++;
    if (err != error)
      report_register_fail($sformatf("pslverr[0x%03h]%s", addr, write ? "w" : "r"), error, err);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    checks++;
    if (rdata !== value) report_register_fail($sformatf("read[0x%03h]", addr), value, rdata);
  endtask

  // Reset values of the writable configuration, STATUS and TAP_SEL
  task automatic expect_reset_words();
    expect_read(ADDR_CTRL, 0);
    expect_read(ADDR_STATUS, 0);
    expect_read(ADDR_IRQ_MASK, 0);
    expect_read(ADDR_ADAPT, 0);
    expect_read(ADDR_STEP, {4'd0, 4'd0, 3'd0, 5'd14, 2'd0, 6'd32, 2'd0, 6'd24});
    expect_read(ADDR_NTAPS, 32'(TAPS_MAX));
    expect_read(ADDR_PERIOD, 1024);
    expect_read(ADDR_MONITOR, 8);
    expect_read(ADDR_XCORR_THR, 32'hFFFF_FFFF);
    expect_read(ADDR_TAP_SEL, 0);
  endtask

  // Stimulus helpers
  task automatic reset_dut(int cycles);
    reset_left = cycles;
    gap_left = 0;
    @(negedge clk);
    while (reset_left > 0) @(negedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Waits until every input beat went in and left
  task automatic drain();
    do begin
      while (stim_q.size() > 0 || expect_q.size() > 0 || gap_left > 0) @(posedge clk);
      wait_cycles(4);
    end while (stim_q.size() > 0 || expect_q.size() > 0 || gap_left > 0);
  endtask

  // Drains and waits until the register state is comparable
  task automatic settle();
    drain();
    while (!quiet()) @(posedge clk);
  endtask

  function automatic void fail_text(string what);
    report_fail_text(what);
  endfunction

  function automatic void queue_random(int count, int amplitude);
    eq_beat b;
    for (int k = 0; k < count; k++) begin
      b = new();
      for (int i = 0; i < SMP_WORDS; i++) begin
        b.smp[i] = $urandom_range(2 * amplitude - 1) - amplitude;
      end
      stim_q.push_back(b);
    end
  endfunction

  function automatic void queue_constant(int count, int re, int im);
    eq_beat b;
    for (int k = 0; k < count; k++) begin
      b = new();
      for (int i = 0; i < SMP_WORDS; i += 2) begin
        b.smp[i] = re;
        b.smp[i+1] = im;
      end
      stim_q.push_back(b);
    end
  endfunction

  function automatic void queue_plant(int count);
    eq_beat b;
    for (int k = 0; k < count; k++) begin
      b = new();
      lth_eq_plant_beat(b.smp);
      stim_q.push_back(b);
    end
  endfunction

  // Queues beats in slices, so that the plant runs beside the simulation
  task automatic run_plant(int count);
    while (count > 0) begin
      while (stim_q.size() > 64) @(posedge clk);
      queue_plant((count < 64) ? count : 64);
      count -= 64;
    end
  endtask

  // Static channel: DGD, principal axes and state of polarization fixed
  function automatic void plant_static(int modulation, real dgd, real esn0_db, int plant_seed);
    lth_eq_plant_init(LANES, modulation, plant_seed, dgd, 0.5, 0.0, 1.0, 0, 0.0, 0.0, esn0_db,
                      PLANT_SCALE);
  endfunction

  // Configuration
  task automatic write_cfg(cfg_t c);
    reg_write(ADDR_ADAPT, 32'(c.adapt));
    reg_write(ADDR_STEP, step_word(c));
    reg_write(ADDR_NTAPS, 32'(c.ntaps));
    reg_write(ADDR_PERIOD, 32'(c.period));
    reg_write(ADDR_MONITOR, 32'(c.mon_block));
    reg_write(ADDR_XCORR_THR, c.xcorr_thr);
    for (int i = 0; i < 64; i++) begin
      if (c.ring[i] != shadow.ring[i]) reg_write(ADDR_RING + 12'(4 * i), 32'(c.ring[i]));
    end
  endtask

  task automatic commit(bit init = 0);
    reg_write(ADDR_CTRL, {30'd0, init, 1'b1});
  endtask

  task automatic wait_commit(int count);
    while (commits_taken < count) @(posedge clk);
  endtask

  function automatic cfg_t cfg_link(int modulation, bit radius_directed);
    cfg_t c;
    int ring[64];
    c = cfg_reset();
    c.adapt = 3;
    c.mu_h = 9;
    c.mu_j = 18;
    c.mu_p = 12;
    c.ring_shift = RING_SHIFT;
    c.period = U;
    c.mon_block = 6;
    lth_eq_ring(radius_directed ? 1 : 0, modulation, RING_SCALE, RING_SHIFT, ring);
    c.ring = ring;
    return c;
  endfunction

  // Reads every register that the model state decides; the monitor compares them
  task automatic read_state(bit taps = 1);
    logic [31:0] data;
    if (!quiet()) fail_text("read_state while beats are in flight");
    reg_read(ADDR_STATUS, data);
    reg_read(ADDR_STICKY, data);
    for (logic [11:0] a = ADDR_J_A_RE; a <= ADDR_J_B_IM; a += 4) reg_read(a, data);
    for (logic [11:0] a = ADDR_MON_POW_X; a <= ADDR_MON_XCORR; a += 4) reg_read(a, data);
    for (logic [11:0] a = ADDR_CNT_UPDATES; a <= ADDR_CNT_SAT_Y; a += 4) reg_read(a, data);
    if (taps) read_taps(0);
    checks++;
  endtask

  task automatic read_taps(int set);
    logic [31:0] data;
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < TAPS_MAX; t++) begin
        reg_write(ADDR_TAP_SEL, {19'd0, 1'(set), 2'd0, 2'(f), 2'd0, 6'(t)});
        reg_read(ADDR_TAP_RE, data);
        reg_read(ADDR_TAP_IM, data);
      end
    end
  endtask

  task automatic load_tap(int filter, int index, int re, int im);
    reg_write(ADDR_TAP_SEL, {19'd0, 1'b1, 2'd0, 2'(filter), 2'd0, 6'(index)});
    reg_write(ADDR_TAP_RE, 32'(re));
    reg_write(ADDR_TAP_IM, 32'(im));
  endtask

  function automatic int model_reg(int index);
    int regs[15];
    lth_eq_model_regs(regs);
    return regs[index];
  endfunction

  // Best SNR of the blocks measured since the last call
  function automatic real snr_latest();
    real snr;
    real last;
    last = -100.0;
    while (lth_eq_snr_block(snr) != 0) last = snr;
    return last;
  endfunction

  // Tests

  // Every register's reset value, read-back and error response
  task automatic test_regs();
    logic [31:0] data;
    logic [11:0] unmapped[$];
    expect_read(ADDR_ID, 32'h4C544845);
    expect_read(ADDR_BUILD, {8'd0, 8'(TAPS_MAX), 16'(LANES)});
    expect_read(ADDR_TIMING, {16'(U), 8'(D_J), 8'(LATENCY)});
    expect_read(ADDR_STICKY, 0);
    expect_reset_words();
    expect_read(ADDR_J_A_RE, 65536);
    for (logic [11:0] a = ADDR_J_A_RE + 4; a <= ADDR_J_B_IM; a += 4) expect_read(a, 0);
    for (logic [11:0] a = ADDR_MON_POW_X; a <= ADDR_MON_XCORR; a += 4) expect_read(a, 0);
    for (logic [11:0] a = ADDR_CNT_UPDATES; a <= ADDR_CNT_SAT_Y; a += 4) expect_read(a, 0);
    for (int i = 0; i < 64; i++) expect_read(ADDR_RING + 12'(4 * i), 0);

    // Identity in both tap sets after reset
    for (int set = 0; set < 2; set++) begin
      for (int f = 0; f < 4; f++) begin
        for (int t = 0; t < TAPS_MAX; t++) begin
          reg_write(ADDR_TAP_SEL, {19'd0, 1'(set), 2'd0, 2'(f), 2'd0, 6'(t)});
          expect_read(ADDR_TAP_RE, ((f == 0 || f == 3) && t == C) ? 32'h0010_0000 : 0);
          expect_read(ADDR_TAP_IM, 0);
        end
      end
    end

    // Read-write registers take every field and drop reserved bits
    for (int round = 0; round < 4; round++) begin
      reg_write(ADDR_IRQ_MASK, $urandom);
      reg_write(ADDR_ADAPT, $urandom);
      reg_write(ADDR_STEP, $urandom);
      data = $urandom;
      data[5:0] = 6'(2 * $urandom_range(C) + 1);
      reg_write(ADDR_NTAPS, data);
      reg_write(ADDR_PERIOD, {16'($urandom), 16'($urandom_range(65535, U))});
      reg_write(ADDR_MONITOR, $urandom);
      reg_write(ADDR_XCORR_THR, $urandom);
      data = $urandom;
      data[12] = 1'b1;
      data[5:0] = 6'($urandom_range(TAPS_MAX - 1));
      reg_write(ADDR_TAP_SEL, data);
      reg_write(ADDR_TAP_RE, $urandom);
      reg_write(ADDR_TAP_IM, $urandom);
      for (int i = 0; i < 64; i += 9) reg_write(ADDR_RING + 12'(4 * i), $urandom);
      for (logic [11:0] a = ADDR_CTRL; a <= ADDR_XCORR_THR; a += 4) reg_read(a, data);
      for (logic [11:0] a = ADDR_TAP_SEL; a <= ADDR_TAP_IM; a += 4) reg_read(a, data);
      for (int i = 0; i < 64; i += 9) reg_read(ADDR_RING + 12'(4 * i), data);
    end
    read_taps(1);

    // Every error case: misaligned, partial strobes, read-only, illegal values, unmapped
    for (int off = 1; off < 4; off++) begin
      expect_error(0, ADDR_ID + 12'(off), 0, 1);
      expect_error(0, ADDR_ADAPT + 12'(off), 0, 1);
      expect_error(1, ADDR_ADAPT + 12'(off), 7, 1);
      expect_error(1, ADDR_RING + 12'(off), 5, 1);
    end
    for (int i = 0; i < 4; i++) begin
      expect_error(1, ADDR_ADAPT, 7, 1, 4'hF & ~(4'b1 << i));
      expect_error(1, ADDR_XCORR_THR, 1, 1, 4'b1 << i);
    end
    expect_error(1, ADDR_STEP, 0, 1, 4'h0);
    for (logic [11:0] a = ADDR_ID; a <= ADDR_TIMING; a += 4) expect_error(1, a, 0, 1);
    expect_error(1, ADDR_STATUS, 3, 1);
    for (logic [11:0] a = ADDR_J_A_RE; a <= ADDR_J_B_IM; a += 4) expect_error(1, a, 0, 1);
    for (logic [11:0] a = ADDR_MON_POW_X; a <= ADDR_MON_XCORR; a += 4) expect_error(1, a, 0, 1);
    for (logic [11:0] a = ADDR_CNT_UPDATES; a <= ADDR_CNT_SAT_Y; a += 4) expect_error(1, a, 0, 1);
    expect_error(1, ADDR_NTAPS, 0, 1);
    expect_error(1, ADDR_NTAPS, 2, 1);
    expect_error(1, ADDR_NTAPS, 32'(TAPS_MAX - 1), 1);
    expect_error(1, ADDR_NTAPS, 32'(TAPS_MAX + 2), 1);
    expect_error(1, ADDR_NTAPS, 63, 1);
    expect_error(1, ADDR_NTAPS, 32'h40 | 32'(TAPS_MAX), 0);
    expect_error(1, ADDR_NTAPS, 1, 0);
    expect_error(1, ADDR_PERIOD, 0, 1);
    expect_error(1, ADDR_PERIOD, 32'(U - 1), 1);
    expect_error(1, ADDR_PERIOD, 32'h0001_0000 | 32'(U - 1), 1);
    expect_error(1, ADDR_PERIOD, 32'(U), 0);
    expect_error(1, ADDR_PERIOD, 65535, 0);
    expect_error(1, ADDR_TAP_SEL, 32'(TAPS_MAX), 1);
    expect_error(1, ADDR_TAP_SEL, 63, 1);
    expect_error(1, ADDR_TAP_SEL, 32'(TAPS_MAX - 1), 0);
    expect_error(1, ADDR_TAP_RE, 5, 1);
    expect_error(1, ADDR_TAP_IM, 5, 1);
    expect_error(0, ADDR_TAP_RE, 0, 0);
    expect_error(1, ADDR_TAP_SEL, 32'h1000, 0);
    expect_error(1, ADDR_TAP_RE, 32'hFF80_0001, 0);
    expect_error(1, ADDR_TAP_IM, 32'h0080_0000, 0);
    expect_read(ADDR_TAP_RE, 32'hFF80_0001);
    expect_read(ADDR_TAP_IM, 32'hFF80_0000);
    unmapped = '{12'h00C, 12'h038, 12'h03C, 12'h04C, 12'h074, 12'h078, 12'h07C, 12'h08C,
                 12'h090, 12'h0FC, 12'h200, 12'h204, 12'h800, 12'hFFC};
    foreach (unmapped[i]) begin
      expect_error(0, unmapped[i], 0, 1);
      expect_error(1, unmapped[i], 32'hFFFF_FFFF, 1);
    end

    // Error writes changed nothing: the monitor predicts every read from the writes that passed
    for (logic [11:0] a = ADDR_CTRL; a <= ADDR_XCORR_THR; a += 4) reg_read(a, data);
    for (logic [11:0] a = ADDR_TAP_SEL; a <= ADDR_TAP_IM; a += 4) reg_read(a, data);

    // CTRL: a commit with no beats stays pending, CLEAR reads 0
    reg_write(ADDR_CTRL, 32'h0000_0103);
    expect_read(ADDR_CTRL, 3);
    expect_read(ADDR_STATUS, 3);
    reg_write(ADDR_CTRL, 32'h0000_0003);
    expect_read(ADDR_STATUS, 3);
    // A CTRL write with INIT = 0 withdraws the initialization, the commit stays
    reg_write(ADDR_CTRL, 32'h0000_0100);
    expect_read(ADDR_CTRL, 1);
    expect_read(ADDR_STATUS, 2);
    reg_write(ADDR_CTRL, 32'h0000_0002);
    expect_read(ADDR_STATUS, 3);
    queue_random(2, 64);
    wait_commit(1);
    expect_read(ADDR_CTRL, 0);
    settle();
    read_state();
  endtask

  // Identity filter: outputs compared with the model and with the driven input
  task automatic test_identity();
    identity_check = 1;
    gap_percent = 30;
    gap_max = 3;
    queue_random(60, 512);
    drain();
    queue_constant(3, 0, 0);
    queue_random(20, 16);
    queue_constant(4, 511, -512);
    queue_random(20, 512);
    settle();
    read_state();
    if (presented != 107) fail_text($sformatf("%0d beats out of 107", presented));
  endtask

  // Blind acquisition on a static channel, constant modulus and then radius directed
  task automatic test_static(int modulation);
    cfg_t c;
    real snr;
    real esn0;
    esn0 = (modulation == 0) ? 18.0 : 24.0;
    plant_static(modulation, 0.3, esn0, int'(seed));
    snr_feed = 1;
    c = cfg_link(modulation, 0);
    write_cfg(c);
    commit();
    run_plant(6000);
    drain();
    snr = snr_latest();
    $display("INFO static acquisition: %0.2f dB after constant modulus", snr);
    if (modulation != 0) begin
      c = cfg_link(modulation, 1);
      write_cfg(c);
      commit();
      run_plant(4000);
      drain();
      snr = snr_latest();
      $display("INFO static acquisition: %0.2f dB after radius directed", snr);
    end
    // A converged equalizer comes within 4 dB of the channel's Es/N0
    checks++;
    if (snr < esn0 - 4.0) fail_text($sformatf("output SNR %0.2f dB, channel %0.1f dB", snr, esn0));
    settle();
    read_state();
  endtask

  // Taps loaded by software and initialization, with and without tap updates
  task automatic test_sw_taps();
    cfg_t c;
    int half;
    plant_static(1, 0.2, 30.0, int'(seed));
    half = (TAPS_MAX - 1) / 2;
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < TAPS_MAX; t++) begin
        int scale;
        scale = (t == C) ? ((f == 0 || f == 3) ? 1 << 19 : 1 << 18) : 1 << 14;
        load_tap(f, t, $urandom_range(2 * scale) - scale, $urandom_range(2 * scale) - scale);
      end
    end
    read_taps(1);
    c = cfg_reset();
    c.period = U;
    c.ntaps = TAPS_MAX;
    write_cfg(c);
    commit(1);
    expect_read(ADDR_STATUS, 3);
    run_plant(3 * U);
    settle();
    read_state();

    // Initialization replaces a pending update
    for (int t = 0; t < TAPS_MAX; t++) begin
      load_tap(1, t, (t == C) ? -(1 << 19) : 0, 0);
      load_tap(2, t, (t == C) ? 1 << 19 : 0, 0);
    end
    c = cfg_link(1, 0);
    c.ntaps = 2 * (half / 2) + 1;
    write_cfg(c);
    commit(1);
    run_plant(3 * U + 7);
    settle();
    read_state();
    run_plant(2 * U);
    settle();
    read_state();
  endtask

  // Fast tracker loop on a rotating state of polarization
  task automatic test_sop_fast();
    cfg_t c;
    lth_eq_plant_init(LANES, 0, int'(seed), 0.1, 0.3, 2.0e6, 0.4, 1, 0.0, 0.0, 22.0, PLANT_SCALE);
    c = cfg_link(0, 0);
    c.adapt = 7;
    write_cfg(c);
    commit();
    run_plant(2000);
    settle();
    read_state();
    c.mu_j = 16;
    c.adapt = 6;
    write_cfg(c);
    commit();
    run_plant(1500);
    settle();
    read_state();
  endtask

  // The same input with and without gaps gives the same outputs
  task automatic test_gaps();
    cfg_t c;
    eq_beat beats[$];
    int unsigned first[$];
    plant_static(1, 0.4, 24.0, int'(seed));
    for (int k = 0; k < 3 * U; k++) begin
      eq_beat b;
      b = new();
      lth_eq_plant_beat(b.smp);
      beats.push_back(b);
    end
    gap_percent = 0;
    for (int run = 0; run < 2; run++) begin
      if (run == 1) begin
        reset_dut(3);
        gap_percent = 40;
        gap_max = 5;
      end
      out_hash.delete();
      c = cfg_link(1, 0);
      write_cfg(c);
      commit();
      foreach (beats[k]) stim_q.push_back(beats[k]);
      settle();
      read_state();
      if (run == 0) first = out_hash;
    end
    checks++;
    if (first.size() != out_hash.size()) fail_text("gap run gave a different beat count");
    foreach (first[k]) begin
      if (first[k] != out_hash[k]) report_fail("gap_hash", k, -1, -1, first[k], out_hash[k]);
    end
  endtask

  // Static link with beats in flight, ready for a reset
  task automatic traffic_before_reset();
    cfg_t c;
    plant_static(0, 0.3, 20.0, int'(seed));
    c = cfg_link(0, 0);
    write_cfg(c);
    commit();
    run_plant(2 * U + 17);
    wait_cycles(LATENCY / 2);
  endtask

  // Reset alone in mid-traffic, then a beat and an APB access in the first cycle after it
  task automatic test_reset();
    logic [31:0] data;
    bit err;
    int id;
    traffic_before_reset();
    for (int round = 0; round < 2; round++) begin
      // The beat and the access wait in their queues while reset is asserted
      queue_random(1, 512);
      id = apb_post(round == 0 ? 0 : 1, round == 0 ? ADDR_J_A_RE : ADDR_ADAPT, 3);
      reset_dut(2 + round);
      queue_plant(40);
      apb_wait(id, data, err);
      checks++;
      if (accepted < 1 || err) fail_text("beat or access lost after reset");
      settle();
      read_state();
    end
  endtask

  function automatic apb_req_t request(bit write, logic [11:0] addr, logic [31:0] data,
                                       logic [3:0] strb = 4'hF);
    apb_req_t r;
    r.id = 0;
    r.write = write;
    r.addr = addr;
    r.data = data;
    r.strb = strb;
    return r;
  endfunction

  // APB transfers while reset is held in mid-traffic. Every access phase in
  // reset is refused, and the registers written in it read their reset values
  // after release.
  task automatic test_reset_apb();
    apb_req_t reqs[$];
    int ids[$];
    int first;
    int cycles;
    logic [31:0] data;
    bit err;
    traffic_before_reset();

    // Legal values away from the reset values, so that a stored write shows
    reqs.push_back(request(1, ADDR_ADAPT, 7));
    reqs.push_back(request(0, ADDR_ADAPT, 0));
    reqs.push_back(request(0, ADDR_STATUS, 0));
    reqs.push_back(request(1, ADDR_CTRL, 3));
    reqs.push_back(request(0, ADDR_STATUS, 0));
    reqs.push_back(request(0, ADDR_CTRL, 0));
    reqs.push_back(request(1, ADDR_IRQ_MASK, 4'hF));
    reqs.push_back(request(0, ADDR_ID, 0));
    reqs.push_back(request(1, ADDR_STEP, 32'h0305_0C09));
    reqs.push_back(request(1, ADDR_NTAPS, 1));
    reqs.push_back(request(1, ADDR_PERIOD, 32'(U + 5)));
    reqs.push_back(request(1, ADDR_MONITOR, 3));
    reqs.push_back(request(1, ADDR_XCORR_THR, 32'h0000_1234));
    reqs.push_back(request(1, ADDR_RING + 12'(4 * 5), 32'h0005_4321));
    reqs.push_back(request(1, ADDR_RING + 12'(4 * 63), 32'h000F_FFFF));
    reqs.push_back(request(0, ADDR_RING + 12'(4 * 5), 0));
    reqs.push_back(request(1, ADDR_TAP_SEL, {19'd0, 1'b1, 2'd0, 2'd0, 2'd0, 6'(C)}));
    reqs.push_back(request(1, ADDR_TAP_RE, 32'h000A_BCDE));
    reqs.push_back(request(1, ADDR_TAP_IM, 32'h0001_2345));
    reqs.push_back(request(0, ADDR_TAP_RE, 0));
    reqs.push_back(request(0, ADDR_BUILD, 0));
    reqs.push_back(request(0, ADDR_J_A_RE, 0));
    reqs.push_back(request(0, ADDR_CNT_UPDATES, 0));
    reqs.push_back(request(1, ADDR_ADAPT, 5, 4'h1));
    reqs.push_back(request(1, ADDR_ADAPT, 6));

    // The ADAPT write has its setup phase before reset and its access phase
    // in the first reset cycle. Every later transfer has both phases in reset.
    ids.push_back(apb_post(reqs[0].write, reqs[0].addr, reqs[0].data, reqs[0].strb));
    @(posedge clk);
    if (!rst_n || !psel || penable || apb_active_id != ids[0])
      fail_text("setup phase before reset not driven");
    if (stim_q.size() == 0 || expect_q.size() == 0) fail_text("no beats in flight at reset");
    apb_serve_in_reset = 1;
    for (int i = 1; i < reqs.size(); i++) begin
      ids.push_back(apb_post(reqs[i].write, reqs[i].addr, reqs[i].data, reqs[i].strb));
    end

    // Its setup phase falls in the last reset cycle, so that the access phase
    // is the first cycle after release
    first = apb_post(0, ADDR_ID, 0);
    cycles = 2 * reqs.size();
    reset_dut(cycles);
    apb_serve_in_reset = 0;

    foreach (ids[i]) begin
      apb_wait(ids[i], data, err);
      checks++;
      if (!apb_reset_access.exists(ids[i]))
        fail_text($sformatf("access phase of transfer %0d not in reset", i));
      apb_reset_access.delete(ids[i]);
      if (err != 1'b1)
        report_register_fail($sformatf("reset pslverr[0x%03h]%s", reqs[i].addr,
                                       reqs[i].write ? "w" : "r"), 1, err);
      if (!reqs[i].write && data !== 32'd0)
        report_register_fail($sformatf("reset prdata[0x%03h]", reqs[i].addr), 0, data);
    end
    apb_wait(first, data, err);
    checks++;
    if (apb_reset_access.exists(first)) fail_text("access after release was in reset");
    if (err) report_register_fail("pslverr after release", 0, err);
    if (data !== 32'h4C544845) report_register_fail("prdata after release", 32'h4C544845, data);
    if (accepted < 1) fail_text("no beat accepted after reset");

    // Reset values of every register written in reset
    expect_read(ADDR_RING + 12'(4 * 5), 0);
    expect_read(ADDR_RING + 12'(4 * 63), 0);
    expect_reset_words();
    reg_write(ADDR_TAP_SEL, {19'd0, 1'b1, 2'd0, 2'd0, 2'd0, 6'(C)});
    expect_read(ADDR_TAP_RE, 32'h0010_0000);
    expect_read(ADDR_TAP_IM, 0);
    settle();
    read_state();
  endtask

  // NTAPS narrowed on a converged filter zeroes the taps outside the window
  task automatic test_ntaps();
    cfg_t c;
    plant_static(0, 0.3, 20.0, int'(seed));
    c = cfg_link(0, 0);
    write_cfg(c);
    commit();
    run_plant(3000);
    settle();
    read_state();
    for (int ntaps = TAPS_MAX - 2; ntaps >= 1; ntaps -= (ntaps > 7) ? 6 : 2) begin
      c.ntaps = ntaps;
      write_cfg(c);
      commit();
      run_plant(U + 5);
      settle();
      read_state();
    end
  endtask

  // STATUS, J and the monitors read back to back while beats flow with pauses
  // of every length, around commits with and without INIT
  task automatic test_init_status();
    cfg_t c;
    int polls;
    plant_static(0, 0.2, 20.0, int'(seed));
    c = cfg_link(0, 0);
    c.mon_block = 1;
    write_cfg(c);
    for (int round = 0; round < 8; round++) begin
      int id;
      logic [31:0] data;
      bit err;
      int taken;
      taken = commits_taken;
      c.period = (round % 2 == 0) ? U : U + $urandom_range(40);
      reg_write(ADDR_PERIOD, 32'(c.period));
      reg_write(ADDR_CTRL, {30'd0, 1'(round % 3 != 2), 1'b1});
      run_plant($urandom_range(3 * U / 2, U / 2));
      polls = 0;
      while (stim_q.size() > 0 || polls < 3 * SETTLE_CYCLES) begin
        id = apb_post(0, (polls % 3 == 0) ? ADDR_STATUS :
                      (polls % 3 == 1) ? ADDR_J_A_RE + 12'(4 * $urandom_range(3)) :
                      ADDR_MON_POW_X + 12'(4 * $urandom_range(4)), 0);
        apb_wait(id, data, err);
        polls++;
        if (polls % 50 == 0 && stim_q.size() == 0) queue_plant($urandom_range(40, 1));
      end
      if (commits_taken != taken + 1) fail_text("commit not taken");
    end
    settle();
    read_state();
  endtask

  // Commits that change both polarizations at once, back to back, and against
  // pending commits and shadow writes
  task automatic test_commits();
    cfg_t c;
    int taken;
    plant_static(1, 0.3, 22.0, int'(seed));
    gap_percent = 20;
    gap_max = 2;
    c = cfg_link(1, 0);
    write_cfg(c);
    commit();
    run_plant(1000);
    for (int round = 0; round < 12; round++) begin
      taken = commits_taken;
      c.adapt = $urandom_range(7);
      c.mu_j = $urandom_range(22, 15);
      c.mu_p = $urandom_range(14, 8);
      c.mon_block = $urandom_range(5, 1);
      c.xcorr_thr = $urandom_range(40000);
      write_cfg(c);
      commit();
      // A second request while one is pending, and a shadow write, while beats flow
      if (round % 3 == 1) begin
        reg_write(ADDR_CTRL, 1);
        c.mu_j = 20;
        reg_write(ADDR_STEP, step_word(c));
      end
      queue_plant($urandom_range(3, 1));
      run_plant($urandom_range(2 * LATENCY, 1));
      wait_commit(taken + 1);
    end
    run_plant(200);
    settle();
    read_state();
    $display("INFO commits taken by beats %p", commit_beats);
  endtask

  // Ring table and NTAPS changed mid-run while beats flow. The 64QAM tables
  // keep RING_SHIFT 9, which clips the corner ring that the target tests reach
  // with 10. The outputs are only compared bit for bit here, so that is harmless.
  task automatic test_ring_ntaps();
    cfg_t c;
    int taken;
    plant_static(2, 0.2, 26.0, int'(seed));
    c = cfg_link(2, 0);
    write_cfg(c);
    commit();
    run_plant(2500);
    for (int round = 0; round < 6; round++) begin
      int ring[64];
      taken = commits_taken;
      lth_eq_ring(round % 2, 2, RING_SCALE, RING_SHIFT, ring);
      c.ring = ring;
      c.ntaps = 2 * $urandom_range(C) + 1;
      queue_plant(U / 2);
      write_cfg(c);
      commit();
      run_plant($urandom_range(2 * U, U / 2));
      wait_commit(taken + 1);
    end
    settle();
    read_state();
  endtask

  // Zero and saturated samples, output saturation, sticky bits, irq and CLEAR
  task automatic test_extremes();
    cfg_t c;
    queue_constant(8, 0, 0);
    queue_constant(8, 511, 511);
    queue_constant(8, -512, -512);
    queue_constant(8, 511, -512);
    queue_random(8, 512);
    queue_constant(8, 0, 0);
    settle();
    read_state();

    // Gain of two on x: every large sample saturates
    for (int t = 0; t < TAPS_MAX; t++) begin
      load_tap(0, t, (t == C) ? 1 << 21 : 0, 0);
      load_tap(3, t, (t == C) ? -(1 << 21) : 0, (t == C) ? 1 << 19 : 0);
      load_tap(1, t, (t == C) ? 32'h7FFFFF : 0, (t == C) ? 32'h800000 : 0);
    end
    c = cfg_reset();
    c.period = U;
    c.mon_block = 2;
    c.xcorr_thr = 10;
    write_cfg(c);
    commit(1);
    // The initialization is served within a period and its bank is used U beats later
    queue_random(2 * U + 8, 512);
    settle();
    reg_write(ADDR_IRQ_MASK, 4'hF);
    read_state();
    queue_constant(8, 511, 511);
    queue_constant(8, -512, -512);
    queue_random(20, 512);
    settle();
    read_state();
    checks++;
    if (model_reg(10) == 0 || model_reg(12) == 0) fail_text("saturation was not provoked");
    reg_write(ADDR_IRQ_MASK, 4'h2);
    wait_cycles(2);
    reg_write(ADDR_STICKY, 32'h0000_0004);
    reg_write(ADDR_IRQ_MASK, 4'h4);
    wait_cycles(2);
    reg_write(ADDR_STICKY, 32'h0000_000F);
    wait_cycles(2);
    reg_write(ADDR_CTRL, 32'h0000_0100);
    read_state(0);
  endtask

  // Short run for the full-width build: identity, then a few beats of a static channel
  task automatic test_short();
    cfg_t c;
    identity_check = 1;
    gap_percent = 20;
    gap_max = 2;
    queue_random(12, 512);
    drain();
    identity_check = 0;
    plant_static(1, 0.2, 24.0, int'(seed));
    c = cfg_link(1, 0);
    c.period = U;
    write_cfg(c);
    commit();
    queue_plant(U + 40);
    settle();
    read_state(0);
  endtask

  // Test groups of the target measurements and the coverage closure
  `include "lth_eq_perf_common.sv"
  `include "lth_eq_perf_static.sv"
  `include "lth_eq_perf_acquisition.sv"
  `include "lth_eq_perf_tracking.sv"
  `include "lth_eq_cover_tests.sv"

  task automatic run_test();
    reset_dut(4);
    case (test_name)
      "regs": test_regs();
      "identity": test_identity();
      "static_cma": test_static(0);
      "static_rd": test_static(1);
      "sw_taps": test_sw_taps();
      "sop_fast": test_sop_fast();
      "gaps": test_gaps();
      "reset": test_reset();
      "reset_apb": test_reset_apb();
      "ntaps_narrow": test_ntaps();
      "init_status": test_init_status();
      "commits": test_commits();
      "ring_ntaps": test_ring_ntaps();
      "extremes": test_extremes();
      "short": test_short();
      default: begin
        bit found = 0;
        run_perf_static(found);
        if (!found) run_perf_acquisition(found);
        if (!found) run_perf_tracking(found);
        if (!found) run_cover_test(found);
        if (!found) fail_text($sformatf("unknown test %s", test_name));
      end
    endcase

    // Every test ends settled, so a beat left over was never compared
    if (stim_q.size() != 0 || expect_q.size() != 0)
      fail_text($sformatf("%0d beats not sent and %0d not compared at the end", stim_q.size(),
                          expect_q.size()));
    if (presented == 0 && test_name != "regs") fail_text("no output beat was compared");
    $display("INFO %0d beats compared, %0d further checks, %0d gaps of %0d cycles in all", presented,
             checks, gap_count, gap_cycles);
  endtask

endclass
