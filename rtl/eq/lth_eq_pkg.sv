// Shared widths, formats, latencies and configuration types of the equalizer
package lth_eq_pkg;

  // Stream geometry
  localparam int POLS = 2;
  localparam int SMP_W = 10;
  localparam int SYM_W = 10;
  localparam int FILTERS = 4;  // xx, xy, yx, yy: output polarization, input polarization

  // Transforms
  localparam int FFT_W = 20;
  localparam int IN_GUARD = 4;  // input samples enter the forward transform shifted left by this
  localparam int FWD_GROW_STAGES = 6;  // forward columns without the halving
  localparam int TW_W = 18;
  localparam int TW_FRAC = 16;
  localparam int TW_POINTS = 512;  // one table serves every transform size up to 512

  // Taps
  localparam int HF_W = 18;  // frequency-domain taps
  localparam int HF_FRAC = 16;
  localparam int HT_W = 24;  // time-domain taps
  localparam int HT_FRAC = 20;
  localparam int GRAD_LANES = 4;
  localparam int ACC_W = 48;  // correlation accumulators

  // Tracker
  localparam int Z_FRAC = 4;  // fraction bits of z below the output LSB
  localparam int J_W = 18;
  localparam int J_FRAC = 16;
  localparam int RING_ENTRIES = 64;
  localparam int RING_IDX_W = 6;
  localparam int R2_W = 20;
  localparam int POW_W = 20;  // |y|^2 of a saturated output symbol
  localparam int DIFF_W = 21;  // |y|^2 - R^2
  localparam int E_W = 18;
  localparam int E_SHIFT = 12;
  localparam int NORM_SHIFT = 5;  // gamma = 1/32
  localparam int PHASE_LANES = 4;
  localparam int PHASE_SQ_SHIFT = 8;
  localparam int PHASE_QUAD_SHIFT = 12;

  // Registers and monitors
  localparam int MU_W = 6;
  localparam int MU_P_W = 5;
  localparam int RING_SHIFT_W = 4;
  localparam int NTAPS_W = 6;
  localparam int PERIOD_W = 16;
  localparam int MON_BLOCK_W = 4;
  localparam int CNT_W = 32;
  localparam int BEAT_W = 32;
  localparam int TAP_INDEX_W = 6;

  // Loop delay of the tracker in beats
  localparam int D_J = 16;

  typedef struct packed {
    logic signed [SMP_W-1:0] re;
    logic signed [SMP_W-1:0] im;
  } lth_eq_smp_t;

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } lth_eq_cplx_t;

  typedef struct packed {
    logic signed [TW_W-1:0] re;
    logic signed [TW_W-1:0] im;
  } lth_eq_tw_t;

  typedef struct packed {
    logic signed [HF_W-1:0] re;
    logic signed [HF_W-1:0] im;
  } lth_eq_ftap_t;

  typedef struct packed {
    logic signed [HT_W-1:0] re;
    logic signed [HT_W-1:0] im;
  } lth_eq_ttap_t;

  typedef struct packed {
    logic signed [J_W-1:0] re;
    logic signed [J_W-1:0] im;
  } lth_eq_jval_t;

  typedef struct packed {
    lth_eq_jval_t a;
    lth_eq_jval_t b;
  } lth_eq_j_t;

  typedef struct packed {
    logic signed [E_W-1:0] re;
    logic signed [E_W-1:0] im;
  } lth_eq_err_t;

  // Active configuration; every stage keeps its own copy of the fields it uses
  typedef struct packed {
    logic                                          adapt_h;
    logic                                          adapt_j;
    logic                                          phase_en;
    logic                                          init;
    logic [MU_W-1:0]                               mu_h;
    logic [MU_W-1:0]                               mu_j;
    logic [MU_P_W-1:0]                             mu_p;
    logic [RING_SHIFT_W-1:0]                       ring_shift;
    logic [NTAPS_W-1:0]                            ntaps;
    logic [PERIOD_W-1:0]                           period;
    logic [MON_BLOCK_W-1:0]                        mon_block;
    logic [CNT_W-1:0]                              xcorr_thr;
    logic [RING_ENTRIES-1:0][R2_W-1:0]             ring;
  } lth_eq_cfg_t;

  // Geometry of a build
  function automatic int points(int lanes);
    return 4 * lanes;
  endfunction

  function automatic int stages(int lanes);
    return $clog2(4 * lanes);
  endfunction

  function automatic int taps_max(int lanes);
    return (lanes >= 16) ? 33 : 2 * lanes + 1;
  endfunction

  function automatic int centre(int lanes);
    return (taps_max(lanes) - 1) / 2;
  endfunction

  // Block positions N/2 - 2*centre .. N/2 + 2*GRAD_LANES - 2 feed the gradient
  function automatic int grad_span(int lanes);
    return 2 * centre(lanes) + 2 * GRAD_LANES - 1;
  endfunction

  function automatic int grad_first(int lanes);
    return 2 * lanes - 2 * centre(lanes);
  endfunction

  // Scaling: forward column s halves when s >= FWD_GROW_STAGES; the filter
  // shifts by HF_FRAC + filter_shift; inverse column s halves when s < inv_scaled
  function automatic int fwd_halvings(int lanes);
    return (stages(lanes) > FWD_GROW_STAGES) ? stages(lanes) - FWD_GROW_STAGES : 0;
  endfunction

  function automatic int filter_shift(int lanes);
    int total;
    total = stages(lanes) - fwd_halvings(lanes) + IN_GUARD - Z_FRAC;
    return (total > stages(lanes) - 1) ? total - (stages(lanes) - 1) : 0;
  endfunction

  function automatic int inv_scaled(int lanes);
    return stages(lanes) - fwd_halvings(lanes) + IN_GUARD - Z_FRAC - filter_shift(lanes);
  endfunction

  // Latencies in cycles. A beat accepted in cycle t is presented in cycle
  // t + latency(lanes). The ingress register, the two transforms, the filter
  // and the tracker's rotation follow one another.
  localparam int L_INGRESS = 1;
  localparam int L_FILTER = 3;
  localparam int L_ROTATE = 3;

  function automatic int l_forward(int lanes);
    return 2 * stages(lanes) - 2;
  endfunction

  function automatic int l_inverse(int lanes);
    return 2 * (stages(lanes) - 1) - 2;
  endfunction

  function automatic int t_fft_in(int lanes);
    return L_INGRESS;
  endfunction

  function automatic int t_filter_in(int lanes);
    return t_fft_in(lanes) + l_forward(lanes);
  endfunction

  function automatic int t_ifft_in(int lanes);
    return t_filter_in(lanes) + L_FILTER;
  endfunction

  function automatic int t_tracker_in(int lanes);
    return t_ifft_in(lanes) + l_inverse(lanes);
  endfunction

  function automatic int latency(int lanes);
    return t_tracker_in(lanes) + L_ROTATE;
  endfunction

  // The tracker hands the errors and J of a beat to the tap engine in cycle
  // t + t_error(lanes), and the ingress delay line presents the same beat's
  // gradient samples in that cycle.
  localparam int L_ERROR = 4;

  function automatic int t_error(int lanes);
    return latency(lanes) + L_ERROR;
  endfunction

  // Beats from a period's last beat to the first beat that uses its new bank
  function automatic int swap_delay(int lanes);
    return 4 * lanes + 64;
  endfunction

  // Reset and largest legal values
  localparam int PERIOD_RESET = 1024;
  localparam int MU_H_RESET = 24;
  localparam int MU_J_RESET = 32;
  localparam int MU_P_RESET = 14;
  localparam int MON_BLOCK_RESET = 8;

endpackage
