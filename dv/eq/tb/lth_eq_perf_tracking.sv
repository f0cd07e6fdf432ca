  // Polarization tracking, each row against the static channel with the same seeds

  localparam int TRACK_LANES = 128;
  localparam real TRACK_DGD = 0.1;
  localparam real TRACK_PMD_ANGLE = 0.5;
  localparam int TRACK_CMA_BEATS = 6000;
  localparam int TRACK_RD_BEATS = 50000;
  localparam int TRACK_SETTLE_SYMBOLS = 256000;
  localparam int TRACK_MEASURE_SYMBOLS = 5120000;
  localparam int TRACK_BLOCK_SYMBOLS = 1024;

  // The static reference is held to the static-channel target for 16QAM, so a
  // degraded reference cannot make a tracking row easier to pass
  localparam real TRACK_STATIC_LOSS = 0.5;

  // The training model runs at 16 lanes, or fewer in a narrower build, because
  // it then has the same taps as the build and costs far less a beat
  localparam int TRACK_TRAIN_LANES = (LANES < 16) ? LANES : 16;

  // Link setting of every row: the lower end of the tracker's MU_J range
  function automatic cfg_t track_setting();
    cfg_t c;
    c = cfg_link(1, 1);
    c.adapt = 7;
    c.mu_j = 12 + $clog2(LANES);
    c.mu_h = 9;
    c.mu_p = 12;
    c.period = U;
    return c;
  endfunction

  // Converged filter of the static channel from the model's real path, trained
  // from the matched filter
  task automatic track_train(real axis[3], real sop_start, bit behind, output int taps[8*TAPS_MAX]);
    cfg_t c;
    int first[CFG_WORDS];
    int second[CFG_WORDS];
    c = cfg_link(1, 0);
    c.period = 4 * TRACK_TRAIN_LANES + 64;
    cfg_words(c, first);
    c = cfg_link(1, 1);
    c.period = 4 * TRACK_TRAIN_LANES + 64;
    cfg_words(c, second);
    lth_eq_perf_track_train(TRACK_TRAIN_LANES, 1, int'(seed) + 1000, TRACK_DGD, TRACK_PMD_ANGLE,
                            sop_start, int'(behind), axis[0], axis[1], axis[2], PERF_ESN0_16QAM, PLANT_SCALE,
                            RING_SCALE / PLANT_SCALE, first,
                            TRACK_CMA_BEATS, second, TRACK_RD_BEATS, taps);
  endtask

  // One run from reset: loaded taps, then the link setting. Returns the output
  // SNR of the measured blocks and the number of blocks, from the commit of the
  // link setting on, whose fitted mapping differs from that of the first.
  task automatic track_run(real rate, real axis[3], real theta, bit behind, int taps[8*TAPS_MAX],
                           output real snr, output int blocks, output int changes);
    cfg_t c;
    int start_beats;
    int settle_beats;
    int measure_beats;
    int first_tracked;
    int first_measured;
    int block;
    real block_snr;
    int swapped;
    int delay;
    int mapping_swapped;
    int mapping_delay;
    real noise_sum;

    // The state of polarization reaches theta when the link setting is committed
    start_beats = 2 * U;
    settle_beats = TRACK_SETTLE_SYMBOLS / LANES;
    measure_beats = TRACK_MEASURE_SYMBOLS / LANES;
    lth_eq_perf_track_plant_init(LANES, 1, int'(seed), TRACK_DGD, TRACK_PMD_ANGLE, rate,
                                 theta - rate * real'(start_beats * LANES) / PERF_BAUD,
                                 int'(behind), axis[0], axis[1], axis[2], PERF_ESN0_16QAM,
                                 PLANT_SCALE);
    snr_feed = 1;

    // Load set and initialization with the loops stopped
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < TAPS_MAX; t++) begin
        load_tap(f, t, taps[(f*TAPS_MAX+t)*2], taps[(f*TAPS_MAX+t)*2+1]);
      end
    end
    c = cfg_link(1, 1);
    c.adapt = 0;
    c.period = U;
    write_cfg(c);
    commit(1);
    run_plant(start_beats);
    drain();
    if (model_reg(13) != 0) fail_text("initialization not served before the link setting");

    c = track_setting();
    write_cfg(c);
    commit();
    run_plant(settle_beats + measure_beats);
    drain();

    // Blocks of the meter in output order
    first_tracked = (start_beats * LANES + TRACK_BLOCK_SYMBOLS - 1) / TRACK_BLOCK_SYMBOLS;
    first_measured = ((start_beats + settle_beats) * LANES + TRACK_BLOCK_SYMBOLS - 1) /
        TRACK_BLOCK_SYMBOLS;
    block = 0;
    blocks = 0;
    changes = 0;
    noise_sum = 0.0;
    while (lth_eq_perf_track_snr_block(block_snr, swapped, delay) != 0) begin
      if (block == first_tracked) begin
        mapping_swapped = swapped;
        mapping_delay = delay;
      end
      if (block >= first_tracked && (swapped != mapping_swapped || delay != mapping_delay))
        changes++;
      if (verbose && block % 16 == 0)
        $display("INFO %s: block %0d %0.2f dB, swapped %0d, delay %0d", test_name, block, block_snr,
                 swapped, delay);
      if (block >= first_measured) begin
        noise_sum += 10.0 ** (-block_snr / 10.0);
        blocks++;
      end
      block++;
    end
    if (blocks == 0) fail_text("no measured block");
    snr = -10.0 * $log10(noise_sum / blocks);
    settle();
    read_state();
  endtask

  task automatic track_rotation(real rate, bit behind, real allowed_loss);
    real axis[3];
    real theta;
    int taps[8*TAPS_MAX];
    real snr_static;
    real snr_rotating;
    int blocks_static;
    int blocks_rotating;
    int changes_static;
    int changes_rotating;
    real loss;
    real static_loss;
    perf_require_lanes(TRACK_LANES);

    // Channel of the seed, the same at every width
    lth_eq_perf_track_draw(int'(seed), axis[0], axis[1], axis[2], theta);
    $display("INFO %s: axis (%0.3f, %0.3f, %0.3f), state %0.3f rad at the link setting", test_name,
             axis[0], axis[1], axis[2], theta);

    track_train(axis, theta, behind, taps);
    track_run(0.0, axis, theta, behind, taps, snr_static, blocks_static, changes_static);
    reset_dut(4);
    track_run(rate, axis, theta, behind, taps, snr_rotating, blocks_rotating, changes_rotating);

    loss = snr_static - snr_rotating;
    static_loss = PERF_ESN0_16QAM - snr_static;
    $display("INFO %s: static %0.3f dB over %0d blocks, rotating %0.3f dB over %0d blocks", test_name,
             snr_static, blocks_static, snr_rotating, blocks_rotating);
    $display("INFO %s: mapping changes %0d static, %0d rotating", test_name, changes_static,
             changes_rotating);
    $display("INFO perf %s snr_loss_db %0.3f target %0.1f", test_name, loss, allowed_loss);
    $display("INFO perf %s mapping_changes %0d target 0", test_name, changes_rotating);
    $display("INFO perf %s static_loss_db %0.3f target %0.1f", test_name, static_loss, TRACK_STATIC_LOSS);
    checks++;
    if (changes_static != 0) fail_text($sformatf("static reference changed its mapping %0d times", changes_static));
    if (static_loss > TRACK_STATIC_LOSS)
      fail_text($sformatf("static reference %0.3f dB below the input, above %0.1f dB", static_loss,
                          TRACK_STATIC_LOSS));
    if (loss > allowed_loss) fail_text($sformatf("SNR loss %0.3f dB above %0.1f dB", loss, allowed_loss));
    if (changes_rotating != 0) fail_text($sformatf("mapping changed in %0d blocks", changes_rotating));
  endtask

  task automatic run_perf_tracking(output bit found);
    found = 1;
    case (test_name)
      "track_ahead_50k": track_rotation(5.0e4, 0, 0.1);
      "track_ahead_500k": track_rotation(5.0e5, 0, 0.5);
      "track_behind_50k": track_rotation(5.0e4, 1, 0.3);
      default: found = 0;
    endcase
  endtask
