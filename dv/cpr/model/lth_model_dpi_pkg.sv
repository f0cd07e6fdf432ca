package lth_model_dpi_pkg;
  // New model state for one build, as after reset. lanes = LANES.
  import "DPI-C" function void lth_model_init(input int lanes, input int has_ml,
                                              input int has_cross, input int has_tracker);
  // Configuration used from the next pushed beat on: call it right before pushing
  // the marked beat of a commit. cfg layout (109 ints):
  //  [0] MOD  [1] JOINT  [2] TRK_EN  [3] preload request  [4] N1  [5] N2  [6] SPACING
  //  [7] RSHIFT  [8] KI  [9] KP  [10] PRELOAD (signed)  [11] LOCK_THR  [12] VOTE
  //  [13 + i] WEIGHT[i] (signed), i = 0..31      [45 + i] PILOT_SEQ[i], i = 0..63
  // The state after lth_model_init uses the reset configuration of the specification.
  import "DPI-C" function void lth_model_config(input int cfg[]);
  // One accepted beat: sym[(p*LANES + i)*2 + 0] = I, [.. + 1] = Q; pilot[p*LANES + i] = 0/1.
  import "DPI-C" function void lth_model_push(input int sym[], input int pilot[], input int frame_start);
  // Next output beat of the bit-true path, if ready (beat n is ready once beat n+2 has been
  // pushed). Returns 1 and fills the arrays (same layout; dec as odd levels, phase 0..16383),
  // or returns 0.
  import "DPI-C" function int lth_model_pop(output int sym[], output int dec[], output int phase[],
                                            output int pilot[], output int frame_start);
  // The same beat from the real-arithmetic path (call after lth_model_pop returned 1):
  // decisions and phases in radians. Returns 1 if filled.
  import "DPI-C" function int lth_model_pop_real(output int dec[], output real phase[]);
  // Register-visible state. regs layout (16 ints): [0] W of the last pushed beat (FREQ[15:0],
  // signed), [1] LOCK, [2] status bits ever set since init or the last clear_status
  // (bit positions of STATUS), [3..6] SLIP_CNT0, PILOT_CNT0, PILOT_ERR0, VAR0,
  // [7..10] the same for polarization 1, [11..15] reserved 0. Counters and VAR are those
  // after the beats popped so far; W, LOCK, TRK_SAT and TRK_UNLOCK after the beats pushed.
  import "DPI-C" function void lth_model_regs(output int regs[]);
  import "DPI-C" function void lth_model_clear_stats();     // as CTRL.CLEAR_STATS between beats
  import "DPI-C" function void lth_model_clear_status(input int mask);  // as a W1C write
  import "DPI-C" function void lth_model_set_var_log2(input int var_log2);  // VAR_CTRL
  // Link weight table of the specification's section Link settings for the modulation, SNR
  // (dB, Es/N0 per complex symbol), SPACING and RSHIFT, scaled to +/-127. has_ml is the build's
  // HAS_ML, and phase_noise is 1 for a link whose windows follow the linewidth.
  import "DPI-C" function void lth_model_weights(input int mod_, input real snr_db,
                                                 input int spacing, input int rshift,
                                                 input int has_ml, input int phase_noise,
                                                 output int w[]);
endpackage
