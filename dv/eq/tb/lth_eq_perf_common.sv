  // Set-up shared by the target measurements

  // Plant
  localparam real PERF_BAUD = 61.44e9;
  localparam real PERF_DGD = 0.5;
  localparam real PERF_ESN0_16QAM = 18.4;
  localparam real PERF_ESN0_64QAM = 24.5;

  function automatic real perf_esn0(int modulation);
    return (modulation == 2) ? PERF_ESN0_64QAM : PERF_ESN0_16QAM;
  endfunction

  // A target holds at the width it names, and at another the same settings
  // give another operating point
  function automatic void perf_require_lanes(int lanes);
    if (LANES != lanes)
      fail_text($sformatf("%s measures its target at LANES = %0d, this build has LANES = %0d",
                          test_name, lanes, LANES));
  endfunction

  function automatic real perf_abs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // The outer 64QAM ring lies above the table's last index at RING_SHIFT = 9
  function automatic cfg_t perf_ring(cfg_t c, int modulation, bit radius_directed);
    int ring[64];
    c.ring_shift = (modulation == 2) ? 10 : 9;
    lth_eq_ring(radius_directed ? 1 : 0, modulation, RING_SCALE, c.ring_shift, ring);
    c.ring = ring;
    return c;
  endfunction

  // Matched filter of the transmit pulse on both diagonals, nothing across
  task automatic perf_load_matched_filter();
    int taps[TAPS_MAX];
    lth_eq_perf_matched_filter(TAPS_MAX, RING_SCALE / PLANT_SCALE, taps);
    for (int t = 0; t < TAPS_MAX; t++) begin
      load_tap(0, t, taps[t], 0);
      load_tap(1, t, 0, 0);
      load_tap(2, t, 0, 0);
      load_tap(3, t, taps[t], 0);
    end
  endtask
