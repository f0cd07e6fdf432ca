  // Static channel targets

  localparam int STATIC_LANES = 16;
  localparam int STATIC_BLOCK_BEATS = 1024 / LANES;

  // Convergence schedule by stage
  localparam int STATIC_STAGES = 4;
  localparam int STATIC_SETTLING = STATIC_STAGES - 1;
  localparam int STATIC_STAGE_BEATS[STATIC_STAGES] = '{16384, 8192, 24576, 32768};
  localparam int STATIC_STAGE_MU_H[STATIC_STAGES] = '{9, 9, 11, 12};
  localparam int STATIC_STAGE_MU_J[STATIC_STAGES] = '{18, 18, 20, 21};
  localparam int STATIC_STAGE_MU_P[STATIC_STAGES] = '{10, 10, 13, 15};
  localparam string STATIC_STAGE_NAME[STATIC_STAGES] = '{"constant modulus", "radius directed",
                                                         "fine steps", "settling"};

  // Measurement in blocks of 1,024 symbols
  localparam int STATIC_MEASURE_BLOCKS = 128;
  localparam int STATIC_NTAPS_NARROW = 17;

  // Targets
  localparam real STATIC_LOSS_16QAM = 0.5;
  localparam real STATIC_LOSS_64QAM = 1.0;
  localparam real STATIC_ARITH_LOSS = 0.1;
  localparam real STATIC_PHASE_RMS = 0.01;
  localparam real STATIC_OFFSET_CHANGE = 0.1;
  localparam real STATIC_OFFSET_HZ = 100.0e6;
  localparam real STATIC_LINEWIDTH_T = 1.0e-4;

  string static_failures;

  // Block figures of one measurement
  real static_snr;
  real static_snr_real;
  real static_phase_rms;
  real static_phase_rms_real;
  real static_quarter_snr[4];
  real static_quarter_snr_real[4];
  int static_blocks;

  // Feeds the RTL's output beats and the real path's beats to the block fits.
  // It samples on the falling edge, where the outputs and the model's last
  // pushed beat stand still.
  task automatic static_watch();
    int sym[SYM_WORDS];
    forever begin
      @(negedge clk);
      if (rst_n && out_valid) begin
        for (int p = 0; p < 2; p++) begin
          for (int l = 0; l < LANES; l++) begin
            sym[(p*LANES+l)*2+0] = int'(out_sym[p][l].re);
            sym[(p*LANES+l)*2+1] = int'(out_sym[p][l].im);
          end
        end
        lth_eq_perf_received(sym);
      end
      lth_eq_perf_take_real();
    end
  endtask

  task automatic static_start();
    static_failures = "";
    fork
      static_watch();
    join_none
  endtask

  function automatic void static_plant(int modulation, real freq_offset, real linewidth);
    lth_eq_perf_plant_init(LANES, modulation, int'(seed), PERF_DGD, perf_esn0(modulation),
                           PLANT_SCALE, freq_offset, linewidth);
    $display("INFO channel seed %0d: SOP %0.3f rad about (%0.3f, %0.3f, %0.3f), axes at %0.3f rad",
             seed, lth_eq_perf_channel(0), lth_eq_perf_channel(1), lth_eq_perf_channel(2),
             lth_eq_perf_channel(3), lth_eq_perf_channel(4));
    $display("INFO channel DGD %0.2f symbol, %0.1f dB, offset %0.0f MHz, linewidth %0.3g MHz",
             PERF_DGD, perf_esn0(modulation), freq_offset / 1.0e6, linewidth / 1.0e6);
  endfunction

  task automatic static_run(int count);
    eq_beat b;
    while (count > 0) begin
      while (stim_q.size() > 64) @(posedge clk);
      for (int k = 0; k < 64 && count > 0; k++) begin
        b = new();
        lth_eq_perf_plant_beat(b.smp);
        stim_q.push_back(b);
        count--;
      end
    end
  endtask

  // Link settings of a stage
  function automatic cfg_t static_cfg(int modulation, int stage);
    cfg_t c;
    c = cfg_reset();
    c.adapt = 7;
    c.mu_h = STATIC_STAGE_MU_H[stage];
    c.mu_j = STATIC_STAGE_MU_J[stage];
    c.mu_p = STATIC_STAGE_MU_P[stage];
    c.period = U;
    c.mon_block = 10;
    return perf_ring(c, modulation, stage > 0);
  endfunction

  // Drops the blocks fitted so far and returns the mean SNR of the last few of a path
  function automatic real static_flush(int path, int last_count = 8);
    real snr;
    real phase;
    real recent[$];
    real sum;
    while (lth_eq_perf_block(path, snr, phase) != 0) recent.push_back(snr);
    while (recent.size() > last_count) void'(recent.pop_front());
    sum = 0.0;
    foreach (recent[i]) sum += recent[i];
    return (recent.size() > 0) ? sum / recent.size() : -100.0;
  endfunction

  // Stage end as software sees it: the error monitors and the update count
  task automatic static_stage_end(string stage);
    logic [31:0] err_x;
    logic [31:0] err_y;
    logic [31:0] updates;
    real snr;
    real snr_real;
    drain();
    while (!settled()) @(posedge clk);
    reg_read(ADDR_MON_POW_X + 12'h8, err_x);
    reg_read(ADDR_MON_POW_X + 12'hC, err_y);
    reg_read(ADDR_CNT_UPDATES, updates);
    snr = static_flush(0);
    snr_real = static_flush(1);
    $display("INFO stage %s: MON_ERR %0d %0d, CNT_UPDATES %0d, SNR %0.2f dB, real path %0.2f dB",
             stage, err_x, err_y, updates, snr, snr_real);
  endtask

  task automatic static_converge(int modulation);
    perf_load_matched_filter();
    for (int stage = 0; stage < STATIC_STAGES; stage++) begin
      write_cfg(static_cfg(modulation, stage));
      commit(stage == 0);
      static_run(STATIC_STAGE_BEATS[stage]);
      static_stage_end(STATIC_STAGE_NAME[stage]);
    end
  endtask

  // Mean block SNR of both paths and the rms relative phase over the next blocks
  task automatic static_measure(int blocks);
    real snr;
    real real_snr;
    real phase;
    real phase_sum;
    real real_phase_sum;
    int real_blocks;
    drain();
    void'(static_flush(0));
    void'(static_flush(1));
    static_run(blocks * STATIC_BLOCK_BEATS);
    drain();
    static_snr = 0.0;
    static_snr_real = 0.0;
    phase_sum = 0.0;
    real_phase_sum = 0.0;
    static_blocks = 0;
    real_blocks = 0;
    static_quarter_snr = '{default: 0.0};
    static_quarter_snr_real = '{default: 0.0};
    while (lth_eq_perf_block(0, snr, phase) != 0) begin
      if (static_blocks < blocks)
        static_quarter_snr[static_blocks * 4 / blocks] += snr * 4 / blocks;
      static_snr += snr;
      phase_sum += phase * phase;
      static_blocks++;
    end
    while (lth_eq_perf_block(1, real_snr, phase) != 0) begin
      if (real_blocks < blocks)
        static_quarter_snr_real[real_blocks * 4 / blocks] += real_snr * 4 / blocks;
      static_snr_real += real_snr;
      real_phase_sum += phase * phase;
      real_blocks++;
    end
    checks++;
    if (static_blocks != blocks || real_blocks != blocks)
      fail_text($sformatf("%0d and %0d blocks measured, %0d expected", static_blocks, real_blocks,
                          blocks));
    static_snr /= blocks;
    static_snr_real /= blocks;
    static_phase_rms = $sqrt(phase_sum / blocks);
    static_phase_rms_real = $sqrt(real_phase_sum / blocks);
  endtask

  function automatic string static_number(real value, int digits);
    case (digits)
      3: return $sformatf("%0.3f", value);
      4: return $sformatf("%0.4f", value);
      default: return $sformatf("%0.2f", value);
    endcase
  endfunction

  function automatic void static_figure(string quantity, real value, real target, bit pass,
                                        int digits = 2);
    $display("INFO perf %s %s %s target %s", test_name, quantity, static_number(value, digits),
             static_number(target, digits));
    checks++;
    if (!pass) static_failures = {static_failures, " ", quantity};
  endfunction

  function automatic void static_verdict();
    if (static_failures != "") fail_text($sformatf("target missed:%s", static_failures));
  endfunction

  // Output SNR against the input, the real path and the relative phase
  task automatic test_static_target(int modulation);
    real esn0;
    real allowed;
    perf_require_lanes(STATIC_LANES);
    static_start();
    esn0 = perf_esn0(modulation);
    allowed = (modulation == 2) ? STATIC_LOSS_64QAM : STATIC_LOSS_16QAM;
    static_plant(modulation, 0.0, 0.0);
    static_converge(modulation);
    static_measure(STATIC_MEASURE_BLOCKS);
    settle();
    read_state();
    $display("INFO %0d blocks: RTL %0.3f dB, real path %0.3f dB, input %0.1f dB", static_blocks,
             static_snr, static_snr_real, esn0);
    $display("INFO relative phase: RTL %0.4f rad rms, real path %0.4f rad rms", static_phase_rms,
             static_phase_rms_real);
    static_figure("snr_loss_db", esn0 - static_snr, allowed, perf_abs(esn0 - static_snr) <= allowed);
    static_figure("arith_loss_db", static_snr_real - static_snr, STATIC_ARITH_LOSS,
                  perf_abs(static_snr_real - static_snr) <= STATIC_ARITH_LOSS, 3);
    static_figure("phase_rms_rad", static_phase_rms, STATIC_PHASE_RMS,
                  static_phase_rms <= STATIC_PHASE_RMS, 4);
    static_verdict();
  endtask

  // Share of each filter's energy outside the narrowed window, read as software would
  task automatic static_edge_energy();
    logic [31:0] re;
    logic [31:0] im;
    real power;
    real centre;
    real tail;
    for (int f = 0; f < 4; f++) begin
      centre = 0.0;
      tail = 0.0;
      for (int t = 0; t < TAPS_MAX; t++) begin
        reg_write(ADDR_TAP_SEL, {19'd0, 1'b0, 2'd0, 2'(f), 2'd0, 6'(t)});
        reg_read(ADDR_TAP_RE, re);
        reg_read(ADDR_TAP_IM, im);
        power = real'($signed(re)) ** 2 + real'($signed(im)) ** 2;
        if (perf_abs(real'(t - (TAPS_MAX - 1) / 2)) <= (STATIC_NTAPS_NARROW - 1) / 2)
          centre += power;
        else tail += power;
      end
      $display("INFO filter %0d: %0.2f%% of its energy outside the %0d centre taps", f,
               100.0 * tail / (centre + tail), STATIC_NTAPS_NARROW);
    end
  endtask

  // NTAPS narrowed on the converged filter while it goes on adapting
  task automatic test_static_narrow(int modulation);
    cfg_t c;
    real esn0;
    real allowed;
    perf_require_lanes(STATIC_LANES);
    static_start();
    esn0 = perf_esn0(modulation);
    allowed = (modulation == 2) ? STATIC_LOSS_64QAM : STATIC_LOSS_16QAM;
    static_plant(modulation, 0.0, 0.0);
    static_converge(modulation);
    static_edge_energy();
    c = static_cfg(modulation, STATIC_SETTLING);
    c.ntaps = STATIC_NTAPS_NARROW;
    write_cfg(c);
    commit();
    static_run(2 * U);
    static_measure(STATIC_MEASURE_BLOCKS);
    settle();
    read_state();
    $display("INFO %0d blocks at NTAPS %0d: RTL %0.3f dB, real path %0.3f dB, input %0.1f dB",
             static_blocks, STATIC_NTAPS_NARROW, static_snr, static_snr_real, esn0);
    $display("INFO quarters of the window: RTL %0.3f %0.3f %0.3f %0.3f dB", static_quarter_snr[0],
             static_quarter_snr[1], static_quarter_snr[2], static_quarter_snr[3]);
    $display("INFO quarters of the window: real path %0.3f %0.3f %0.3f %0.3f dB",
             static_quarter_snr_real[0], static_quarter_snr_real[1], static_quarter_snr_real[2],
             static_quarter_snr_real[3]);
    static_figure("snr_loss_db", esn0 - static_snr, allowed, perf_abs(esn0 - static_snr) <= allowed);
    static_verdict();
  endtask

  // Converges with the given carrier, freezes the filter and J, and measures
  // them on the same channel without offset or phase noise
  task automatic static_frozen_snr(real freq_offset, real linewidth, output real snr);
    cfg_t c;
    static_plant(1, freq_offset, linewidth);
    static_converge(1);
    c = static_cfg(1, STATIC_SETTLING);
    c.adapt = 0;
    write_cfg(c);
    commit();
    static_run(2 * U);
    drain();
    static_plant(1, 0.0, 0.0);
    static_run(2 * STATIC_BLOCK_BEATS);
    static_measure(STATIC_MEASURE_BLOCKS);
    settle();
    read_state();
    snr = static_snr;
    $display("INFO frozen filter of the run at %0.0f MHz and %0.3g MHz: %0.3f dB, phase %0.4f rad rms",
             freq_offset / 1.0e6, linewidth / 1.0e6, snr, static_phase_rms);
  endtask

  task automatic test_static_offset(real freq_offset);
    real snr_reference;
    real snr_offset;
    perf_require_lanes(STATIC_LANES);
    static_start();
    static_frozen_snr(0.0, 0.0, snr_reference);
    reset_dut(4);
    static_frozen_snr(freq_offset, STATIC_LINEWIDTH_T * PERF_BAUD, snr_offset);
    static_figure("snr_change_db", snr_offset - snr_reference, STATIC_OFFSET_CHANGE,
                  perf_abs(snr_offset - snr_reference) <= STATIC_OFFSET_CHANGE, 3);
    static_verdict();
  endtask

  task automatic run_perf_static(output bit found);
    found = 1;
    case (test_name)
      "static_16qam": test_static_target(1);
      "static_64qam": test_static_target(2);
      "narrow_16qam": test_static_narrow(1);
      "narrow_64qam": test_static_narrow(2);
      "offset_up": test_static_offset(STATIC_OFFSET_HZ);
      "offset_down": test_static_offset(-STATIC_OFFSET_HZ);
      default: found = 0;
    endcase
  endtask
