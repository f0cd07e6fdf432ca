package lth_eq_model_dpi_pkg;
  // New model state for one build, as after reset
  import "DPI-C" function void lth_eq_model_init(input int lanes);
  // The next pushed beat is the marked beat of a commit. words: ADAPT, STEP, NTAPS,
  // PERIOD, MONITOR, XCORR_THR, RING[0..63], each as its register image.
  import "DPI-C" function void lth_eq_model_commit(input int words[], input int init);
  // One accepted beat: smp[((p*2*LANES)+i)*2 + 0] = re, + 1 = im. Returns the beat's
  // output symbols in sym[(p*LANES+l)*2 + 0/1].
  import "DPI-C" function void lth_eq_model_push(input int smp[], output int sym[]);
  // Real-arithmetic symbols of the last pushed beat, same layout
  import "DPI-C" function void lth_eq_model_last_real(output real sym[]);
  // State after the beats pushed so far: J_A_RE, J_A_IM, J_B_RE, J_B_IM, MON_POW_X,
  // MON_POW_Y, MON_ERR_X, MON_ERR_Y, MON_XCORR, CNT_UPDATES, CNT_SAT_X, CNT_SAT_Y,
  // STICKY, INIT_PENDING, beat count
  import "DPI-C" function void lth_eq_model_regs(output int regs[]);
  import "DPI-C" function void lth_eq_model_load_tap(input int filter, input int index,
                                                     input int re, input int im);
  // set 0 the working taps, 1 the load set
  import "DPI-C" function void lth_eq_model_tap(input int set, input int filter, input int index,
                                                output int re, output int im);
  import "DPI-C" function void lth_eq_model_clear_counters();
  import "DPI-C" function void lth_eq_model_clear_sticky(input int mask);

  // Plant: esn0_db of 99 or more leaves the noise out
  import "DPI-C" function void lth_eq_plant_init(
      input int lanes, input int modulation, input int seed, input real dgd, input real pmd_angle,
      input real sop_rate, input real sop_start, input int sop_after_delay, input real freq_offset,
      input real linewidth, input real esn0_db, input real scale);
  import "DPI-C" function void lth_eq_plant_beat(output int smp[]);
  import "DPI-C" function void lth_eq_snr_received(input int sym[]);
  import "DPI-C" function int lth_eq_snr_block(output real snr_db);
  // kind 0 constant modulus, 1 radius directed
  import "DPI-C" function void lth_eq_ring(input int kind, input int modulation, input real scale,
                                           input int ring_shift, output int ring[]);
  // Polarization tracking: the plant with the rotation about a unit Stokes vector, the
  // meter's fitted mapping per block, and a converged filter of a static channel
  import "DPI-C" function void lth_eq_perf_track_plant_init(
      input int lanes, input int modulation, input int seed, input real dgd, input real pmd_angle,
      input real sop_rate, input real sop_start, input int sop_after_delay, input real axis_1,
      input real axis_2, input real axis_3, input real esn0_db, input real scale);
  import "DPI-C" function void lth_eq_perf_track_draw(input int seed, output real axis_1,
                                                      output real axis_2, output real axis_3,
                                                      output real angle);
  import "DPI-C" function int lth_eq_perf_track_snr_block(output real snr_db, output int swapped,
                                                          output int delay);
  // taps[((filter*TAPS_MAX)+index)*2 + 0/1], the real path's taps with its J folded in
  import "DPI-C" function void lth_eq_perf_track_train(
      input int lanes, input int modulation, input int seed, input real dgd, input real pmd_angle,
      input real sop_start, input int sop_after_delay, input real axis_1, input real axis_2,
      input real axis_3, input real esn0_db, input real scale, input real matched_gain, input int first[],
      input int first_beats, input int second[], input int second_beats, output int taps[]);

  // Target measurements. The plant draws its state of polarization and principal
  // axis from seed; lth_eq_perf_channel gives the angle (0), its Stokes axis (1 to 3)
  // and the axis angle (4).
  import "DPI-C" function void lth_eq_perf_plant_init(
      input int lanes, input int modulation, input int seed, input real dgd, input real esn0_db,
      input real scale, input real freq_offset, input real linewidth);
  import "DPI-C" function real lth_eq_perf_channel(input int index);
  import "DPI-C" function void lth_eq_perf_plant_beat(output int smp[]);
  // RTL output beats in order, and once after every push the real path's beat
  import "DPI-C" function void lth_eq_perf_received(input int sym[]);
  import "DPI-C" function void lth_eq_perf_take_real();
  // path 0 the RTL's output, 1 the real path; 0 when no block is ready
  import "DPI-C" function int lth_eq_perf_block(input int path, output real snr_db,
                                                output real rel_phase);
  import "DPI-C" function void lth_eq_perf_matched_filter(input int taps, input real gain,
                                                         output int tap[]);
  // Acquisition channel drawn from the seed: rotation angle and Stokes axis of the state of
  // polarization, angle of the principal axes
  import "DPI-C" function void lth_eq_perf_acq_plant_init(
      input int lanes, input int modulation, input int seed, input real dgd, input real esn0_db,
      input real scale, output real sop_angle, output real sop_axis_1, output real sop_axis_2,
      output real sop_axis_3, output real pmd_angle);
  // Fit of the next complete block, SNRs in dB. Returns 0 when no block is ready.
  import "DPI-C" function int lth_eq_perf_acq_snr_block(output real snr_db, output real snr_x_db,
                                                         output real snr_y_db, output int delay,
                                                         output int swapped);
endpackage
