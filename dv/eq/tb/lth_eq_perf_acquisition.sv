  // Acquisition target: software settings and measurement

  localparam int ACQ_LANES = 16;
  localparam int ACQ_PERIOD = 192;
  localparam int ACQ_MU_H = 8;
  localparam int ACQ_MU_J = 18;
  localparam int ACQ_MU_H_FINE = 10;
  localparam int ACQ_MU_J_FINE = 20;
  localparam int ACQ_NTAPS = TAPS_MAX;
  localparam int ACQ_MON_BLOCK = 7;
  localparam int ACQ_CMA_MIN = 16;
  localparam int ACQ_CMA_MAX = 96;
  localparam int ACQ_FINE_UPDATE = 120;
  localparam int ACQ_SETTLE_SPAN = 8;
  localparam int ACQ_TARGET = 300;
  localparam int ACQ_UPDATES = 900;
  localparam int ACQ_REFERENCE = 100;
  localparam real ACQ_MARGIN_DB = 0.5;
  localparam real ACQ_POL_SNR_DB = 10.0;
  localparam real ACQ_XCORR_RATIO = 0.125;
  localparam int ACQ_BLOCK_SYMBOLS = 1024;

  localparam logic [11:0] ACQ_ADDR_POW_Y = 12'h064;
  localparam logic [11:0] ACQ_ADDR_ERR_X = 12'h068;
  localparam logic [11:0] ACQ_ADDR_ERR_Y = 12'h06C;

  // Fitted blocks in output order
  real acq_snr[$];
  real acq_pol_snr[$];
  int acq_swapped[$];
  int acq_delay[$];
  int acq_update[$];

  function automatic cfg_t acq_cfg(int modulation, bit radius_directed, bit fine = 0);
    cfg_t c;
    c = cfg_link(modulation, radius_directed);
    c.adapt = 3;
    c.mu_h = fine ? ACQ_MU_H_FINE : ACQ_MU_H;
    c.mu_j = fine ? ACQ_MU_J_FINE : ACQ_MU_J;
    c.ntaps = ACQ_NTAPS;
    c.period = ACQ_PERIOD;
    c.mon_block = ACQ_MON_BLOCK;
    return perf_ring(c, modulation, radius_directed);
  endfunction

  // Update whose taps the filter uses for beat k, with UPDATE_PERIOD fixed from beat 0.
  // The first period end loads the matched filter and is not counted as an update.
  function automatic int acq_update_at(int k);
    return (k < 2 * ACQ_PERIOD - 1 + U) ? 0 : (k - U + 1) / ACQ_PERIOD - 1;
  endfunction

  function automatic void acq_collect_blocks();
    real snr;
    real snr_x;
    real snr_y;
    int delay;
    int swapped;
    int first;
    int last;
    while (lth_eq_perf_acq_snr_block(snr, snr_x, snr_y, delay, swapped) != 0) begin
      first = acq_snr.size() * (ACQ_BLOCK_SYMBOLS / LANES);
      last = first + ACQ_BLOCK_SYMBOLS / LANES - 1;
      acq_snr.push_back(snr);
      acq_pol_snr.push_back((snr_x < snr_y) ? snr_x : snr_y);
      acq_swapped.push_back(swapped);
      acq_delay.push_back(delay);
      acq_update.push_back((acq_update_at(first) == acq_update_at(last)) ? acq_update_at(first) : -1);
    end
  endfunction

  // Cross-correlation over the mean power of the two outputs, read as software does
  task automatic acq_read_xcorr(output real ratio, output int updates);
    logic [31:0] pow_x;
    logic [31:0] pow_y;
    logic [31:0] xcorr;
    logic [31:0] count;
    reg_read(ADDR_MON_POW_X, pow_x);
    reg_read(ACQ_ADDR_POW_Y, pow_y);
    reg_read(ADDR_MON_XCORR, xcorr);
    reg_read(ADDR_CNT_UPDATES, count);
    ratio = real'(xcorr) / ((real'(pow_x) + real'(pow_y)) / 2.0 + 1.0);
    updates = int'(count);
  endtask

  task automatic test_acquisition(int modulation);
    cfg_t c;
    real sop_angle;
    real sop_axis[3];
    real pmd_angle;
    real esn0;
    real update_sum[];
    int update_count[];
    real error_history[$];
    real converged;
    real snr_target;
    real xcorr_target;
    real xcorr_end;
    real min_pol_snr;
    int reference_swapped;
    int reference_delay;
    int mapping_changes;
    int acquired;
    int switch_update;
    int fine_update;
    int updates_read;
    int updates_end;
    int beats;
    int total;
    int checkpoint;
    int reference_count;
    logic [31:0] data;
    string name;
    string missed;

    perf_require_lanes(ACQ_LANES);
    name = test_name;
    esn0 = perf_esn0(modulation);
    lth_eq_perf_acq_plant_init(LANES, modulation, int'(seed), PERF_DGD, esn0, PLANT_SCALE, sop_angle,
                               sop_axis[0], sop_axis[1], sop_axis[2], pmd_angle);
    $display("INFO %s channel: %s at %0.1f dB, rotation %0.3f rad about (%0.3f, %0.3f, %0.3f), axes at %0.3f rad",
             name, (modulation == 1) ? "16QAM" : "64QAM", esn0, sop_angle, sop_axis[0], sop_axis[1],
             sop_axis[2], pmd_angle);
    snr_feed = 1;

    // Matched filter and constant modulus from reset
    perf_load_matched_filter();
    c = acq_cfg(modulation, 0);
    write_cfg(c);
    commit(1);

    // Run length, and a checkpoint at the end of the first whole monitor block on
    // the taps of update ACQ_TARGET
    total = (ACQ_UPDATES + 1) * ACQ_PERIOD + U;
    checkpoint = (ACQ_TARGET + 1) * ACQ_PERIOD - 1 + U;
    checkpoint = (((checkpoint + (1 << ACQ_MON_BLOCK) - 1) >> ACQ_MON_BLOCK) + 1) << ACQ_MON_BLOCK;

    // Stream one period at a time, software polls the monitors in between
    switch_update = -1;
    fine_update = -1;
    beats = 0;
    while (beats < total) begin
      int chunk;
      chunk = ACQ_PERIOD;
      if (beats < checkpoint && beats + chunk > checkpoint) chunk = checkpoint - beats;
      if (beats + chunk > total) chunk = total - beats;
      run_plant(chunk);
      beats += chunk;

      acq_collect_blocks();

      // Radius directed once MON_ERR has settled, finer steps later
      reg_read(ADDR_CNT_UPDATES, data);
      if (switch_update >= 0 && fine_update < 0 && int'(data) >= ACQ_FINE_UPDATE) begin
        c = acq_cfg(modulation, 1, 1);
        write_cfg(c);
        commit();
        fine_update = int'(data);
      end
      if (switch_update < 0) begin
        logic [31:0] err_x;
        logic [31:0] err_y;
        int count;
        count = int'(data);
        reg_read(ACQ_ADDR_ERR_X, err_x);
        reg_read(ACQ_ADDR_ERR_Y, err_y);
        error_history.push_back(real'(err_x) + real'(err_y));
        if (count >= ACQ_CMA_MAX || (count >= ACQ_CMA_MIN && error_history.size() > ACQ_SETTLE_SPAN &&
            32.0 * perf_abs(error_history[$] - error_history[$-ACQ_SETTLE_SPAN]) <=
            error_history[$-ACQ_SETTLE_SPAN])) begin
          c = acq_cfg(modulation, 1);
          write_cfg(c);
          commit();
          switch_update = count;
        end
      end

      // The input pauses here, so the testbench also compares the monitors with the model
      if (beats == checkpoint) begin
        settle();
        acq_read_xcorr(xcorr_target, updates_read);
      end
    end
    settle();
    acq_read_xcorr(xcorr_end, updates_end);
    acq_collect_blocks();

    // The register count confirms the update numbering of the blocks
    checks++;
    if (updates_read != checkpoint / ACQ_PERIOD - 1 || updates_end != total / ACQ_PERIOD - 1 ||
        switch_update < 0 || fine_update < 0)
      fail_text($sformatf("updates read %0d and %0d, switch at %0d, finer steps at %0d",
                          updates_read, updates_end, switch_update, fine_update));

    // SNR of each tap update, from the blocks that use its taps alone
    update_sum = new[ACQ_UPDATES];
    update_count = new[ACQ_UPDATES];
    foreach (acq_update[b]) begin
      if (acq_update[b] >= 0 && acq_update[b] < ACQ_UPDATES) begin
        update_sum[acq_update[b]] += acq_snr[b];
        update_count[acq_update[b]]++;
      end
    end
    converged = 0.0;
    reference_count = 0;
    for (int n = ACQ_UPDATES - ACQ_REFERENCE; n < ACQ_UPDATES; n++) begin
      converged += update_sum[n];
      reference_count += update_count[n];
    end
    checks++;
    if (reference_count == 0 || update_count[ACQ_TARGET] == 0) fail_text("no SNR block measured");
    converged /= reference_count;

    // First update from which the SNR stays within the margin to the end of the run
    acquired = 0;
    for (int n = 0; n < ACQ_UPDATES; n++) begin
      if (update_count[n] > 0 && update_sum[n] / update_count[n] < converged - ACQ_MARGIN_DB)
        acquired = n + 1;
    end
    snr_target = update_sum[ACQ_TARGET] / update_count[ACQ_TARGET];

    // Separation: one mapping and delay, and both outputs carry their own polarization
    reference_swapped = acq_swapped[$];
    reference_delay = acq_delay[$];
    mapping_changes = 0;
    min_pol_snr = 100.0;
    foreach (acq_update[b]) begin
      if (acq_update[b] >= ACQ_TARGET) begin
        if (acq_swapped[b] != reference_swapped || acq_delay[b] != reference_delay) mapping_changes++;
        if (acq_pol_snr[b] < min_pol_snr) min_pol_snr = acq_pol_snr[b];
      end
    end

    $display("INFO perf %s switch_update %0d target -", name, switch_update);
    $display("INFO perf %s fine_update %0d target -", name, fine_update);
    $display("INFO perf %s converged_snr %0.2f target -", name, converged);
    $display("INFO perf %s snr_at_%0d %0.2f target %0.2f", name, ACQ_TARGET, snr_target,
             converged - ACQ_MARGIN_DB);
    $display("INFO perf %s acquired_update %0d target %0d", name, acquired, ACQ_TARGET);
    $display("INFO perf %s min_pol_snr %0.2f target %0.1f", name, min_pol_snr, ACQ_POL_SNR_DB);
    $display("INFO perf %s mapping_changes %0d target 0", name, mapping_changes);
    $display("INFO perf %s xcorr_ratio_%0d %0.4f target %0.4f", name, ACQ_TARGET, xcorr_target,
             ACQ_XCORR_RATIO);
    $display("INFO perf %s xcorr_ratio_end %0.4f target %0.4f", name, xcorr_end, ACQ_XCORR_RATIO);
    read_state();

    checks++;
    if (acquired > ACQ_TARGET)
      missed = {missed, $sformatf(" SNR within %0.1f dB of %0.2f dB only from update %0d;",
                                  ACQ_MARGIN_DB, converged, acquired)};
    if (mapping_changes != 0 || min_pol_snr < ACQ_POL_SNR_DB)
      missed = {missed, $sformatf(" not separated, %0d mapping changes, pol SNR %0.2f dB;",
                                  mapping_changes, min_pol_snr)};
    if (xcorr_target > ACQ_XCORR_RATIO || xcorr_end > ACQ_XCORR_RATIO)
      missed = {missed, $sformatf(" MON_XCORR ratio %0.4f and %0.4f;", xcorr_target, xcorr_end)};
    if (missed != "") fail_text({"acquisition:", missed});
  endtask

  task automatic run_perf_acquisition(output bit found);
    found = 1;
    case (test_name)
      "acquisition_16qam": test_acquisition(1);
      "acquisition_64qam": test_acquisition(2);
      default: found = 0;
    endcase
  endtask
