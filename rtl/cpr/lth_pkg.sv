// Shared widths, formats, latencies and configuration types of Louth-CPR
package lth_pkg;

  // Stream geometry
  localparam int POLS = 2;
  localparam int SYM_W = 10;
  localparam int SYM_MAX = 511;

  // Binary angles: A24 is the internal angle (2*pi = 2**24), the output is 14 bit
  localparam int ANGLE_W = 24;
  localparam int PHASE_W = 14;
  localparam int THETA1_W = 16;  // theta1 in A18 units, [-2**15, 2**15)
  localparam int QUAD_W = 2;

  // NCO
  localparam int FREQ_W = 16;  // W in A24 units per symbol
  localparam int INTEG_W = 32;  // integrator, 16 fraction bits below a W unit
  localparam int TRK_DELAY = 32;  // measurement queue delay D in beats
  localparam int SLOPE_W = 21;  // sum of eight A18 differences

  // Stage-1 term and window sums
  localparam int WEIGHT_W = 8;
  localparam int WEIGHTS = 32;
  localparam int WEIGHT_IDX_W = 5;
  localparam int TRIG_INDEX_W = 8;  // 256-point table of the fourth harmonic
  localparam int TRIG_W = 13;  // table and corrected values, +/-4095
  localparam int TRIG_STEP_W = 12;  // remainder in radians times 2**17, +/-1608
  localparam int TERM1_W = 18;  // +/-131040
  localparam int SUM1_W = 26;  // one polarization, N1 <= 255
  localparam int JOINT1_W = 27;
  localparam int NORM1_SB = 14;  // normalized vector fits [-2**14, 2**14)

  // Stage-2 fixed point: symbols after the NCO rotation carry 4 fraction bits
  localparam int Y_W = 16;
  localparam int Y_FRAC = 4;
  localparam int TERM2_W = 21;
  localparam int SUM2_W = 27;  // one polarization, N2 <= 63
  localparam int JOINT2_W = 28;
  localparam int NORM2_SB = 16;  // normalized vector fits [-2**16, 2**16)

  // Windows
  localparam int N1_MAX = 255;
  localparam int N2_MAX = 63;
  localparam int N1_W = 8;
  localparam int N2_W = 6;

  // Slicer
  localparam int DEC_W = 5;
  localparam int SPACING_W = 14;  // grid spacing, 4 fraction bits
  localparam int SCALED_SPACING_W = 16;
  localparam int KS12 = 11108;  // round(K16 * K12 * 2**12)
  localparam int CINV = 6042;  // round(2**14 / (K16 * K15)), also for K16 * K12

  // Pilots
  localparam int PILOT_SEQ_LEN = 64;
  localparam int PILOTS_PER_BEAT = 8;
  localparam int VOTE_W = 3;

  // CORDIC angle constants, round(atan(2**-i) * 2**24 / (2*pi))
  localparam logic [ANGLE_W-1:0] CORDIC_ATAN[16] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81
  };

  // CORDIC iteration counts
  localparam int S1_POLAR_ITER = 14;
  localparam int S1_POLAR_GUARD = 8;
  localparam int S1_ARG_ITER = 12;
  localparam int NCO_ROT_ITER = 16;
  localparam int X1_ROT_ITER = 12;
  localparam int PAIRED_ITER = 15;

  // Pipeline schedule in cycles. A beat is accepted at the ports in cycle 0.
  // Points after a window are counted from the beat that released them: one
  // beat later after stage 1's window, two beats later after stage 2's.
  localparam int T_IN = 1;  // input register, beat n
  localparam int T_NCO = 2;  // base and W of beat n
  localparam int T_S1_OUT = 23;  // theta1 of beat n, counted from beat n+1
  localparam int T_UNWRAP_OUT = 25;  // m of beat n, counted from beat n+1
  localparam int T_SLOPE = 26;  // slope of beat n, counted from beat n+1
  localparam int T_S2_IN = 4;  // x, base, W of beat n to stage 2, from beat n+1
  localparam int T_S2_OUT = 45;  // x2, phase, m of beat n, counted from beat n+2
  localparam int T_SLIP_NCO = T_S2_OUT - 1;  // base, W of beat n to the slip corrector, from n+2
  localparam int T_OUT = 52;  // output register, counted from beat n+2
  localparam int LATENCY = T_OUT + 2;
  localparam int LATENCY_NO_ML = LATENCY;

  // Unit latencies derived from the schedule
  localparam int S1_LAT = T_S1_OUT - T_IN;  // beat n+1 at the stage-1 input to theta1(n)
  localparam int UNWRAP_LAT = T_UNWRAP_OUT - T_S1_OUT;
  localparam int S2_LAT = T_S2_OUT - T_S1_OUT;  // theta1(n+1) to x2(n)
  localparam int SLIP_LAT = T_OUT - T_S2_OUT;

  typedef enum logic [1:0] {
    LTH_QAM16  = 2'd0,
    LTH_QAM32  = 2'd1,
    LTH_QAM64  = 2'd2,
    LTH_QAM128 = 2'd3
  } lth_mod_e;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } lth_sym_t;

  typedef struct packed {
    logic signed [DEC_W-1:0] re;
    logic signed [DEC_W-1:0] im;
  } lth_dec_t;

  // Symbol with 4 fraction bits (y, x1, x2)
  typedef struct packed {
    logic signed [Y_W-1:0] re;
    logic signed [Y_W-1:0] im;
  } lth_fix_t;

  // NCO words of one beat
  typedef struct packed {
    logic [ANGLE_W-1:0] base;
    logic signed [FREQ_W-1:0] freq;
  } lth_nco_t;

  // Configuration as committed at a frame start
  typedef struct packed {
    lth_mod_e mod;
    logic joint;
    logic trk_en;
    logic preload_req;
    logic [N1_W-1:0] n1;
    logic [N2_W-1:0] n2;
    logic [SPACING_W-1:0] spacing;
    logic [2:0] rshift;
    logic [4:0] ki;
    logic [4:0] kp;
    logic signed [FREQ_W-1:0] preload;
    logic [15:0] lock_thr;
    logic [VOTE_W-1:0] vote;
    logic [WEIGHTS-1:0][WEIGHT_W-1:0] weights;
    logic [PILOT_SEQ_LEN-1:0][1:0] pilot_seq;
  } lth_cfg_t;

  localparam lth_cfg_t CFG_RESET = '{
    mod: LTH_QAM16,
    joint: 1'b0,
    trk_en: 1'b0,
    preload_req: 1'b0,
    n1: 8'd17,
    n2: 6'd15,
    spacing: 14'd1024,
    rshift: 3'd4,
    ki: 5'd10,
    kp: 5'd0,
    preload: '0,
    lock_thr: 16'd30000,
    vote: 3'd2,
    weights: '0,
    pilot_seq: '0
  };

  // Window limits of a build, and the reset windows clamped to them
  function automatic int window_limit(int lanes, int window_max);
    return (2 * lanes - 1 < window_max) ? 2 * lanes - 1 : window_max;
  endfunction

  function automatic int window_reset(int lanes, int window_max, int window_default);
    return (window_limit(lanes, window_max) < window_default) ? window_limit(lanes, window_max) :
        window_default;
  endfunction

  // Per-beat statistics of one polarization, from the slip corrector
  localparam int VAR_TERM_W = 27;
  typedef struct packed {
    logic [3:0] slips;
    logic [3:0] pilots;
    logic [3:0] errors;
    logic [VAR_TERM_W-1:0] var_term;
    logic dense;
  } lth_pol_stats_t;

  // Sticky status bits
  localparam int ST_SLIP = 0;
  localparam int ST_TRK_SAT = 1;
  localparam int ST_TRK_UNLOCK = 2;
  localparam int ST_CNT_SAT = 3;
  localparam int ST_PILOT_DENSE = 4;
  localparam int STATUS_W = 5;

endpackage
