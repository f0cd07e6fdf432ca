// Unit testbench of the polarization tracker against the beat-level reference
module lth_eq_pol_tracker_tb #(
    parameter int LANES = 8
);

  import lth_eq_pkg::*;

  import "DPI-C" function void tracker_model_reset(input int lanes);
  import "DPI-C" function void tracker_model_config(
    input int cfg[],
    input longint xcorr_thr
  );
  import "DPI-C" function void tracker_model_beat(
    input int z[],
    output int y[],
    output int beat[],
    output longint mon[]
  );

  localparam int SAT_COUNT_W = $clog2(LANES + 1);
  localparam int SLOTS = 64;
  localparam int BEAT_WORDS = 25;
  localparam int CFG_WORDS = 6 + RING_ENTRIES;
  localparam int LATENCY_OUT = L_ROTATE;
  localparam int LATENCY_ENGINE = L_ROTATE + L_ERROR;
  localparam int REPORT_LIMIT = 10;
  // Monitors and counters in the interface specification bound a result by
  // LATENCY + 16 cycles, of which L_ROTATE + 16 remain once a beat reaches the tracker
  localparam int MONITOR_BOUND = L_ROTATE + 16;
  localparam longint J_UNIT = 64'sd1 <<< 32;
  localparam longint RESULT_MAX = (64'sd1 <<< 32) - 1;
  // Beats of full-scale input in one block, enough to take every monitor sum
  // past 2**32 at four lanes
  localparam int SATURATION_BEATS = 8192;

  // Operating point of the norm run, from the interface specification's
  // Tracker loop: the smallest MU_J of the range and its norm bound B
  localparam int NORM_MU_J = 12 + $clog2(LANES);
  localparam real NORM_BOUND = (LANES <= 4) ? 0.60 : (LANES <= 8) ? 0.45 : (LANES <= 16) ? 0.35 :
      (LANES <= 32) ? 0.30 : 0.25;
  localparam int NORM_MU_P = 10;
  // 64-QAM at 128 output units rms, ESN0 15 dB, ring of the link settings
  localparam int NORM_RING = 22626;
  localparam real NORM_SCALE = 128.0;
  localparam real NORM_ESN0_DB = 15.0;
  localparam real NORM_QAM_K4 = 58.0 / 42.0;
  localparam int NORM_SEGMENT = 4096;
  // Rotation per beat: 500 krad/s at LANES = 128, and four times that
  localparam real NORM_RATE_SLOW = 5.2e-4;
  localparam real NORM_RATE_FAST = 2.0e-3;
  localparam real PI = 3.14159265358979;

  // DUT
  logic clk;
  logic rst_n;
  lth_eq_cfg_t in_cfg;
  logic in_valid;
  logic in_mark;
  lth_eq_cplx_t [POLS-1:0][LANES-1:0] in_z;
  logic out_valid;
  lth_eq_smp_t [POLS-1:0][LANES-1:0] out_sym;
  logic tracker_adapt_valid;
  logic tracker_adapt_mark;
  lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] tracker_adapt_err;
  lth_eq_j_t tracker_adapt_j;
  lth_eq_j_t tracker_regs_j;
  logic [POLS-1:0][SAT_COUNT_W-1:0] tracker_regs_sat_count;
  logic tracker_regs_out_sat;
  logic tracker_regs_j_sat;
  logic tracker_regs_mon_valid;
  logic [POLS-1:0][CNT_W-1:0] tracker_regs_mon_pow;
  logic [POLS-1:0][CNT_W-1:0] tracker_regs_mon_err;
  logic [CNT_W-1:0] tracker_regs_mon_xcorr;
  logic tracker_regs_xcorr_high;

  lth_eq_pol_tracker #(
      .LANES(LANES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (in_cfg),
      .in_valid               (in_valid),
      .in_mark                (in_mark),
      .in_z                   (in_z),
      .out_valid              (out_valid),
      .out_sym                (out_sym),
      .tracker_adapt_valid    (tracker_adapt_valid),
      .tracker_adapt_mark     (tracker_adapt_mark),
      .tracker_adapt_err      (tracker_adapt_err),
      .tracker_adapt_j        (tracker_adapt_j),
      .tracker_regs_j         (tracker_regs_j),
      .tracker_regs_sat_count (tracker_regs_sat_count),
      .tracker_regs_out_sat   (tracker_regs_out_sat),
      .tracker_regs_j_sat     (tracker_regs_j_sat),
      .tracker_regs_mon_valid (tracker_regs_mon_valid),
      .tracker_regs_mon_pow   (tracker_regs_mon_pow),
      .tracker_regs_mon_err   (tracker_regs_mon_err),
      .tracker_regs_mon_xcorr (tracker_regs_mon_xcorr),
      .tracker_regs_xcorr_high(tracker_regs_xcorr_high)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Expected beats by slot, filled when a beat is presented
  int exp_y[SLOTS][4*LANES];
  int exp_beat[SLOTS][BEAT_WORDS];
  bit exp_mark[SLOTS];
  longint exp_cycle[SLOTS];
  longint exp_mon[SLOTS][6];
  longint exp_mon_cycle[SLOTS];
  int beats_in;
  int beats_out;
  int beats_engine;
  int blocks_in;
  int blocks_out;
  longint cycle;

  // Held values seen by the registers
  int last_j[4];
  longint last_mon[6];

  // Scenario
  string test_name;
  int test_errors;
  int test_checks;
  int tests_passed;
  int tests_failed;
  int idle_percent;
  int long_idle_percent;
  int amp_mode;
  int cfg_mode;
  int commit_percent;
  int reset_period;
  bit signal_cm;
  bit signal_qam;
  bit same_pols;
  real qam_gain;
  real qam_sigma;
  real chan_angle;
  real chan_axis;
  real chan_rate;
  real chan_u[4][2];
  real norm_bound;
  int norm_mu_j;
  int fixed_mu_j;
  real rot_theta;
  real rot_phi;
  real norm_dev_max;
  real norm_dev_settled;
  int settle_beats;
  longint j_sat_seen;
  longint out_sat_seen;
  longint high_seen;
  longint marks_seen;
  int last_mon_err[2];

  // Configuration words of the tracker's fields
  lth_eq_cfg_t next_cfg;
  bit commit_armed;
  int commit_wait;
  longint last_mark_cycle;

  function automatic int urange(int low, int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  task automatic fail(string what);
    test_errors++;
    if (test_errors <= REPORT_LIMIT) begin
      $display("ERROR: %s cycle %0d: %s", test_name, cycle, what);
    end
  endtask

  task automatic check_int(string what, longint got, longint expected);
    test_checks++;
    if (got != expected) begin
      fail($sformatf("%s got %0d expected %0d", what, got, expected));
    end
  endtask

  // Reference configuration from the port value
  task automatic model_config(lth_eq_cfg_t cfg);
    int words[CFG_WORDS];
    words[0] = int'(cfg.adapt_j);
    words[1] = int'(cfg.phase_en);
    words[2] = int'(cfg.mu_j);
    words[3] = int'(cfg.mu_p);
    words[4] = int'(cfg.ring_shift);
    words[5] = int'(cfg.mon_block);
    for (int i = 0; i < RING_ENTRIES; i++) begin
      words[6+i] = int'(cfg.ring[i]);
    end
    tracker_model_config(words, longint'(cfg.xcorr_thr));
  endtask

  function automatic lth_eq_cfg_t random_cfg();
    lth_eq_cfg_t cfg;
    int ring_kind;
    int radius;
    cfg = '0;
    cfg.adapt_h = 1'($urandom);
    cfg.init = 1'($urandom);
    cfg.mu_h = 6'($urandom);
    cfg.ntaps = 6'($urandom);
    cfg.period = 16'($urandom);
    cfg.adapt_j = ($urandom_range(99, 0) < 80);
    cfg.phase_en = 1'($urandom);
    cfg.mu_p = 5'($urandom);
    cfg.ring_shift = 4'($urandom_range(15, 0));
    cfg.mon_block = 4'($urandom_range(5, 0));
    case ($urandom_range(
        3, 0
    ))
      0: cfg.xcorr_thr = $urandom_range(200, 0);
      1: cfg.xcorr_thr = $urandom_range(100000, 0);
      2: cfg.xcorr_thr = '1;
      default: cfg.xcorr_thr = $urandom;
    endcase
    case (cfg_mode)
      // Small gradient steps that keep J moving without clamping
      0: cfg.mu_j = 6'(urange(24, 40));
      // Any step, large ones clamp J
      1: cfg.mu_j = 6'($urandom_range(63, 0));
      // Constant modulus at a fixed step
      default: cfg.mu_j = 6'(fixed_mu_j);
    endcase
    if (cfg_mode == 1 && $urandom_range(3, 0) == 0) begin
      cfg.mu_p = 5'($urandom_range(3, 0));
    end
    ring_kind = (cfg_mode == 2) ? 0 : int'($urandom_range(2, 0));
    radius = urange(40, 200);
    for (int i = 0; i < RING_ENTRIES; i++) begin
      case (ring_kind)
        0: cfg.ring[i] = 20'(radius * radius * 2);
        1: cfg.ring[i] = 20'($urandom);
        default: cfg.ring[i] = 20'((i + 1) * (i + 1) * urange(1, 256));
      endcase
    end
    if (cfg_mode == 3) begin
      cfg.adapt_j  = 1'b0;
      cfg.phase_en = 1'b0;
    end
    if (cfg_mode == 4) begin
      cfg.adapt_j = 1'b1;
      cfg.phase_en = 1'b1;
      cfg.mu_j = 6'(norm_mu_j);
      cfg.mu_p = 5'(NORM_MU_P);
      cfg.ring_shift = '0;
      for (int i = 0; i < RING_ENTRIES; i++) begin
        cfg.ring[i] = 20'(NORM_RING);
      end
    end
    if (cfg_mode == 2) begin
      cfg.ring_shift = '0;
      cfg.adapt_j = 1'b1;
      cfg.phase_en = 1'b1;
      cfg.mu_p = 5'd12;
      for (int i = 0; i < RING_ENTRIES; i++) begin
        cfg.ring[i] = 20'(2 * 96 * 96);
      end
    end
    return cfg;
  endfunction

  // Amplitude of a beat's components: mostly inside the output range, some
  // beats past it and a few at the full input range
  function automatic int beat_amplitude();
    int kind;
    int draw;
    kind = amp_mode;
    if (amp_mode == 5) begin
      kind = int'($urandom_range(1, 0));
    end else if (amp_mode == 4) begin
      draw = int'($urandom_range(99, 0));
      kind = (draw < 40) ? 0 : (draw < 80) ? 1 : (draw < 95) ? 2 : 3;
    end
    case (kind)
      0: return 16 * 40;
      1: return 16 * 300;
      2: return 16 * 900;
      default: return (1 << 19) - 1;
    endcase
  endfunction

  function automatic int random_component(int amp);
    return urange(-amp, amp);
  endfunction

  // QPSK at 96 output units through a fixed unitary rotation, with a little noise
  task automatic cm_sample(output int zx_re, output int zx_im, output int zy_re, output int zy_im);
    real sx_re, sx_im, sy_re, sy_im;
    real c, s, p_re, p_im;
    sx_re = ($urandom_range(1, 0) != 0) ? 96.0 : -96.0;
    sx_im = ($urandom_range(1, 0) != 0) ? 96.0 : -96.0;
    sy_re = ($urandom_range(1, 0) != 0) ? 96.0 : -96.0;
    sy_im = ($urandom_range(1, 0) != 0) ? 96.0 : -96.0;
    c = $cos(rot_theta);
    s = $sin(rot_theta);
    p_re = $cos(rot_phi);
    p_im = $sin(rot_phi);
    // [c, -s e^(j phi); s e^(-j phi), c]
    zx_re = $rtoi(16.0 * (c * sx_re - s * (p_re * sy_re - p_im * sy_im)) + urange(-24, 24));
    zx_im = $rtoi(16.0 * (c * sx_im - s * (p_re * sy_im + p_im * sy_re)) + urange(-24, 24));
    zy_re = $rtoi(16.0 * (s * (p_re * sx_re + p_im * sx_im) + c * sy_re) + urange(-24, 24));
    zy_im = $rtoi(16.0 * (s * (p_re * sx_im - p_im * sx_re) + c * sy_im) + urange(-24, 24));
  endtask

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Channel of the beat: exp(-j angle (n1 s1 + n2 s2 + n3 s3)) with the axis
  // n drifting, so the mixing sweeps through every state of polarization
  task automatic advance_channel();
    real c, s, n1, n2, n3;
    if (beats_in % NORM_SEGMENT == 0) begin
      chan_rate = ((beats_in / NORM_SEGMENT) % 2 == 0) ? NORM_RATE_SLOW : NORM_RATE_FAST;
    end
    c = $cos(chan_angle);
    s = $sin(chan_angle);
    n1 = $sin(chan_axis) * $cos(1.3 * chan_axis);
    n2 = $cos(chan_axis);
    n3 = $sin(chan_axis) * $sin(1.3 * chan_axis);
    // u11, u12, u21, u22 as (re, im)
    chan_u[0] = '{c, -s * n1};
    chan_u[1] = '{-s * n3, -s * n2};
    chan_u[2] = '{s * n3, -s * n2};
    chan_u[3] = '{c, s * n1};
    chan_angle += chan_rate;
    chan_axis += 0.37 * chan_rate;
  endtask

  function automatic int qam_level();
    return 2 * int'($urandom_range(7, 0)) - 7;
  endfunction

  function automatic int quantize(real v);
    real r;
    r = 16.0 * v;
    if (r > 524287.0) r = 524287.0;
    if (r < -524288.0) r = -524288.0;
    return $rtoi(r + ((r < 0.0) ? -0.5 : 0.5));
  endfunction

  // 64-QAM through the channel with Gaussian noise
  task automatic qam_sample(output int zx_re, output int zx_im, output int zy_re, output int zy_im);
    real amp, sx_re, sx_im, sy_re, sy_im;
    real x_re, x_im, y_re, y_im;
    amp = qam_gain * NORM_SCALE / $sqrt(42.0);
    sx_re = amp * qam_level();
    sx_im = amp * qam_level();
    sy_re = amp * qam_level();
    sy_im = amp * qam_level();
    x_re = chan_u[0][0] * sx_re - chan_u[0][1] * sx_im + chan_u[1][0] * sy_re - chan_u[1][1] * sy_im;
    x_im = chan_u[0][0] * sx_im + chan_u[0][1] * sx_re + chan_u[1][0] * sy_im + chan_u[1][1] * sy_re;
    y_re = chan_u[2][0] * sx_re - chan_u[2][1] * sx_im + chan_u[3][0] * sy_re - chan_u[3][1] * sy_im;
    y_im = chan_u[2][0] * sx_im + chan_u[2][1] * sx_re + chan_u[3][0] * sy_im + chan_u[3][1] * sy_re;
    zx_re = quantize(x_re + qam_sigma * gauss());
    zx_im = quantize(x_im + qam_sigma * gauss());
    zy_re = quantize(y_re + qam_sigma * gauss());
    zy_im = quantize(y_im + qam_sigma * gauss());
  endtask

  // Present one beat and record what the reference expects of it
  task automatic present_beat(bit mark);
    int z_words[4*LANES];
    int y_words[4*LANES];
    int beat_words[BEAT_WORDS];
    longint mon_words[6];
    int slot;
    int zx_re, zx_im, zy_re, zy_im;
    int amp;
    amp = beat_amplitude();
    if (signal_qam) begin
      advance_channel();
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (signal_qam) begin
        qam_sample(zx_re, zx_im, zy_re, zy_im);
      end else if (signal_cm) begin
        cm_sample(zx_re, zx_im, zy_re, zy_im);
      end else begin
        zx_re = random_component(amp);
        zx_im = random_component(amp);
        if (same_pols) begin
          zy_re = zx_re;
          zy_im = zx_im;
        end else begin
          zy_re = random_component(amp);
          zy_im = random_component(amp);
        end
      end
      in_z[0][lane].re = FFT_W'(zx_re);
      in_z[0][lane].im = FFT_W'(zx_im);
      in_z[1][lane].re = FFT_W'(zy_re);
      in_z[1][lane].im = FFT_W'(zy_im);
      z_words[(0*LANES+lane)*2] = int'(in_z[0][lane].re);
      z_words[(0*LANES+lane)*2+1] = int'(in_z[0][lane].im);
      z_words[(1*LANES+lane)*2] = int'(in_z[1][lane].re);
      z_words[(1*LANES+lane)*2+1] = int'(in_z[1][lane].im);
    end
    if (mark) begin
      model_config(in_cfg);
      marks_seen++;
    end
    tracker_model_beat(z_words, y_words, beat_words, mon_words);
    slot = beats_in % SLOTS;
    exp_y[slot] = y_words;
    exp_beat[slot] = beat_words;
    exp_mark[slot] = mark;
    exp_cycle[slot] = cycle;
    if (beat_words[24] != 0) begin
      exp_mon[blocks_in%SLOTS] = mon_words;
      exp_mon_cycle[blocks_in%SLOTS] = cycle;
      blocks_in++;
    end
    beats_in++;
    in_valid = 1'b1;
    in_mark  = mark;
  endtask

  // Compare the outputs of the cycle that just ended
  task automatic check_outputs();
    int slot;
    int got_j[4];
    got_j[0] = int'(tracker_regs_j.a.re);
    got_j[1] = int'(tracker_regs_j.a.im);
    got_j[2] = int'(tracker_regs_j.b.re);
    got_j[3] = int'(tracker_regs_j.b.im);

    if (out_valid) begin
      slot = beats_out % SLOTS;
      if (beats_out >= beats_in) begin
        fail("output beat without an input beat");
      end else begin
        check_int("output latency", cycle - exp_cycle[slot], LATENCY_OUT);
        for (int pol = 0; pol < POLS; pol++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            check_int($sformatf("beat %0d out_sym[%0d][%0d].re", beats_out, pol, lane),
                      int'(out_sym[pol][lane].re), exp_y[slot][(pol*LANES+lane)*2]);
            check_int($sformatf("beat %0d out_sym[%0d][%0d].im", beats_out, pol, lane),
                      int'(out_sym[pol][lane].im), exp_y[slot][(pol*LANES+lane)*2+1]);
          end
          check_int($sformatf("beat %0d sat_count[%0d]", beats_out, pol),
                    int'(tracker_regs_sat_count[pol]), exp_beat[slot][pol]);
        end
        check_int($sformatf("beat %0d out_sat", beats_out), int'(tracker_regs_out_sat),
                  exp_beat[slot][2]);
        check_int($sformatf("beat %0d j_sat", beats_out), int'(tracker_regs_j_sat),
                  exp_beat[slot][3]);
        for (int i = 0; i < 4; i++) begin
          last_j[i] = exp_beat[slot][4+i];
        end
        out_sat_seen += longint'(tracker_regs_out_sat);
        j_sat_seen += longint'(tracker_regs_j_sat);
        track_norm(got_j);
      end
      beats_out++;
    end else begin
      check_int("sat_count outside a beat", longint'(tracker_regs_sat_count), 0);
      check_int("out_sat outside a beat", longint'(tracker_regs_out_sat), 0);
      check_int("j_sat outside a beat", longint'(tracker_regs_j_sat), 0);
    end
    for (int i = 0; i < 4; i++) begin
      check_int($sformatf("J readback part %0d", i), got_j[i], last_j[i]);
    end

    if (tracker_adapt_valid) begin
      slot = beats_engine % SLOTS;
      if (beats_engine >= beats_in) begin
        fail("engine beat without an input beat");
      end else begin
        check_int("engine latency", cycle - exp_cycle[slot], LATENCY_ENGINE);
        check_int($sformatf("beat %0d engine mark", beats_engine), int'(tracker_adapt_mark),
                  int'(exp_mark[slot]));
        for (int pol = 0; pol < POLS; pol++) begin
          for (int n = 0; n < GRAD_LANES; n++) begin
            check_int($sformatf("beat %0d err[%0d][%0d].re", beats_engine, pol, n),
                      int'(tracker_adapt_err[pol][n].re), exp_beat[slot][8+(pol*4+n)*2]);
            check_int($sformatf("beat %0d err[%0d][%0d].im", beats_engine, pol, n),
                      int'(tracker_adapt_err[pol][n].im), exp_beat[slot][8+(pol*4+n)*2+1]);
          end
        end
        check_int($sformatf("beat %0d engine J a.re", beats_engine), int'(tracker_adapt_j.a.re),
                  exp_beat[slot][4]);
        check_int($sformatf("beat %0d engine J a.im", beats_engine), int'(tracker_adapt_j.a.im),
                  exp_beat[slot][5]);
        check_int($sformatf("beat %0d engine J b.re", beats_engine), int'(tracker_adapt_j.b.re),
                  exp_beat[slot][6]);
        check_int($sformatf("beat %0d engine J b.im", beats_engine), int'(tracker_adapt_j.b.im),
                  exp_beat[slot][7]);
      end
      beats_engine++;
    end else begin
      check_int("engine mark outside a beat", longint'(tracker_adapt_mark), 0);
    end

    if (tracker_regs_mon_valid) begin
      slot = blocks_out % SLOTS;
      if (blocks_out >= blocks_in) begin
        fail("monitor result without a block end");
      end else begin
        last_mon = exp_mon[slot];
        test_checks++;
        if (cycle - exp_mon_cycle[slot] > MONITOR_BOUND) begin
          fail($sformatf(
               "block %0d result %0d cycles after its last beat",
               blocks_out,
               cycle - exp_mon_cycle[slot]
               ));
        end
        check_int($sformatf("block %0d xcorr_high", blocks_out), int'(tracker_regs_xcorr_high),
                  exp_mon[slot][5]);
        high_seen += longint'(tracker_regs_xcorr_high);
        last_mon_err[0] = int'(exp_mon[slot][2]);
        last_mon_err[1] = int'(exp_mon[slot][3]);
      end
      blocks_out++;
    end else begin
      check_int("xcorr_high outside a block end", longint'(tracker_regs_xcorr_high), 0);
    end
    check_int("MON_POW_X", longint'(tracker_regs_mon_pow[0]), last_mon[0]);
    check_int("MON_POW_Y", longint'(tracker_regs_mon_pow[1]), last_mon[1]);
    check_int("MON_ERR_X", longint'(tracker_regs_mon_err[0]), last_mon[2]);
    check_int("MON_ERR_Y", longint'(tracker_regs_mon_err[1]), last_mon[3]);
    check_int("MON_XCORR", longint'(tracker_regs_mon_xcorr), last_mon[4]);
  endtask

  // Largest deviation of |a|**2 + |b|**2 from 1 over the rotated beats, from
  // the J that the tracker reports with each beat
  task automatic track_norm(int j[4]);
    longint power;
    real deviation;
    power = longint'(j[0]) * j[0] + longint'(j[1]) * j[1] + longint'(j[2]) * j[2] +
        longint'(j[3]) * j[3];
    deviation = real'(power - J_UNIT) / real'(J_UNIT);
    if (deviation < 0.0) deviation = -deviation;
    if (deviation > norm_dev_max) norm_dev_max = deviation;
    if (beats_out >= settle_beats && deviation > norm_dev_settled) norm_dev_settled = deviation;
    if (norm_bound > 0.0) begin
      test_checks++;
      if (deviation > norm_bound) begin
        fail($sformatf(
             "beat %0d | |a|^2+|b|^2 - 1 | = %0.4f above the bound %0.2f",
             beats_out,
             deviation,
             norm_bound
             ));
      end
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_mark = 1'b0;
    in_z = '0;
    in_cfg = '0;
    in_cfg.mu_h = MU_H_RESET;
    in_cfg.mu_j = MU_J_RESET;
    in_cfg.mu_p = MU_P_RESET;
    in_cfg.ntaps = NTAPS_W'(taps_max(LANES));
    in_cfg.period = PERIOD_W'(PERIOD_RESET);
    in_cfg.mon_block = MON_BLOCK_RESET;
    in_cfg.xcorr_thr = '1;
    tracker_model_reset(LANES);
    beats_in = 0;
    beats_out = 0;
    beats_engine = 0;
    blocks_in = 0;
    blocks_out = 0;
    last_j = '{65536, 0, 0, 0};
    last_mon = '{0, 0, 0, 0, 0, 0};
    commit_armed = 1'b0;
    commit_wait = 0;
    last_mark_cycle = -100;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One cycle of stimulus: a commit may change the active copy, then a beat
  // may be presented, marked if a commit waits for it
  task automatic drive_cycle(ref int beats_left);
    bit present;
    in_valid = 1'b0;
    in_mark  = 1'b0;
    if (!commit_armed && cycle > last_mark_cycle + LATENCY_ENGINE && $urandom_range(
            99, 0
        ) < commit_percent) begin
      in_cfg = random_cfg();
      commit_armed = 1'b1;
      commit_wait = urange(0, 20);
    end
    present = beats_left > 0 && $urandom_range(99, 0) >= idle_percent;
    if (present && commit_armed && commit_wait == 0) begin
      present_beat(1'b1);
      commit_armed = 1'b0;
      last_mark_cycle = cycle;
      beats_left--;
    end else if (present) begin
      present_beat(1'b0);
      beats_left--;
    end
    if (commit_armed && commit_wait > 0) begin
      commit_wait--;
    end
  endtask

  task automatic start_test(string name, int beats);
    test_name = name;
    test_errors = 0;
    test_checks = 0;
    norm_dev_max = 0.0;
    norm_dev_settled = 0.0;
    settle_beats = beats / 2;
    j_sat_seen = 0;
    out_sat_seen = 0;
    high_seen = 0;
    marks_seen = 0;
    reset_all();
  endtask

  task automatic finish_test();
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS: %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL: %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // Idle cycles that let every beat in flight come out
  task automatic drain_outputs();
    in_valid = 1'b0;
    in_mark  = 1'b0;
    repeat (40) begin
      check_outputs();
      @(negedge clk);
      cycle++;
    end
  endtask

  // Beats after one commit of in_cfg, taken by the first of them, and the
  // cycles that drain them
  task automatic run_committed(int beats);
    int beats_left;
    commit_armed = 1'b1;
    commit_wait  = 0;
    beats_left   = beats;
    while (beats_left > 0) begin
      check_outputs();
      drive_cycle(beats_left);
      @(negedge clk);
      cycle++;
    end
    drain_outputs();
  endtask

  task automatic run_test(string name, int beats);
    int beats_left;
    int idle;
    start_test(name, beats);
    beats_left = beats;
    while (beats_left > 0) begin
      // Reset with beats in flight: none of them may come out afterwards
      if (reset_period > 0 && beats_in >= reset_period) begin
        reset_all();
      end
      // Outputs of the last edge first, then the next inputs
      check_outputs();
      drive_cycle(beats_left);
      if ($urandom_range(999, 0) < long_idle_percent * 10) begin
        idle = urange(10, 40);
        @(negedge clk);
        cycle++;
        in_valid = 1'b0;
        in_mark  = 1'b0;
        repeat (idle) begin
          check_outputs();
          @(negedge clk);
          cycle++;
        end
      end else begin
        @(negedge clk);
        cycle++;
      end
    end
    drain_outputs();
    check_int("output beats", beats_out, beats_in);
    check_int("engine beats", beats_engine, beats_in);
    check_int("monitor blocks", blocks_out, blocks_in);
    $display(
        "INFO: %s %0d beats, %0d marks, %0d blocks, %0d beats with saturated output, %0d J clamps, %0d xcorr pulses, %0d checks",
        name, beats_in, marks_seen, blocks_in, out_sat_seen, j_sat_seen, high_seen, test_checks);
    finish_test();
  endtask

  task automatic set_test(int idle, int long_idle, int amp, int mode, int commit, bit cm);
    idle_percent = idle;
    long_idle_percent = long_idle;
    amp_mode = amp;
    cfg_mode = mode;
    commit_percent = commit;
    signal_cm = cm;
    signal_qam = 1'b0;
    same_pols = 1'b0;
    norm_bound = 0.0;
    reset_period = 0;
  endtask

  // Regular tests in run order. They share one call of run_test because a
  // timed task is inlined at every call, and seven calls made the testbench
  // take minutes to compile.
  localparam int REGULAR_TESTS = 7;

  task automatic setup_test(int index, int beats, output string name, output int test_beats);
    test_beats = beats;
    case (index)
      // Fixed J: rotation, errors and monitors only
      0: begin
        set_test(50, 2, 4, 3, 3, 1'b0);
        name = "no_adapt";
        test_beats = beats / 2;
      end
      // Adapting loop with random configurations and gaps
      1: begin
        set_test(30, 2, 4, 0, 4, 1'b0);
        name = "adapt_gaps";
      end
      // Inputs inside the output range, so J moves by small steps
      2: begin
        set_test(30, 2, 5, 0, 4, 1'b0);
        name = "adapt_small";
      end
      // Back-to-back beats, so each step is popped as early as it can be
      3: begin
        set_test(0, 0, 4, 0, 3, 1'b0);
        name = "adapt_back_to_back";
      end
      // Any step size: J clamps and the output saturates
      4: begin
        set_test(20, 1, 4, 1, 5, 1'b0);
        name = "clamp";
      end
      // Resets while beats, steps and blocks are in flight
      5: begin
        set_test(20, 0, 5, 0, 6, 1'b0);
        reset_period = 137;
        name = "reset_in_flight";
      end
      // Constant-modulus signal through a polarization rotation
      default: begin
        set_test(20, 1, 0, 2, 1, 1'b1);
        name = "constant_modulus";
      end
    endcase
  endtask

  initial begin
    int beats;
    int test_beats;
    string name;
    int norm_beats;
    int seed;
    bit long_run;
    beats = 3000;
    void'($value$plusargs("beats=%d", beats));
    norm_beats = 200000;
    void'($value$plusargs("norm_beats=%d", norm_beats));
    norm_mu_j = NORM_MU_J;
    void'($value$plusargs("norm_mu_j=%d", norm_mu_j));
    long_run   = $test$plusargs("long");
    fixed_mu_j = 20;
    void'($value$plusargs("mu_j=%d", fixed_mu_j));
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    rot_theta = 0.6;
    rot_phi = 1.1;

    if (!long_run) begin
      for (int index = 0; index < REGULAR_TESTS; index++) begin
        setup_test(index, beats, name, test_beats);
        run_test(name, test_beats);
      end
      // The norm bound at the smallest MU_J of the operating range. It runs
      // after the regular tests, so that leaving it out keeps their stimulus,
      // and the saturation run comes last to keep the norm run's.
      if (norm_beats > 0) begin
        run_norm_long(norm_beats);
      end
      run_saturation();
    end else begin
      // Long run with one commit at a fixed step
      set_test(10, 0, 0, 2, 0, 1'b1);
      run_long(beats);
    end
    $display("DONE: %0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  // The constant-modulus run with one commit at the start, reporting the
  // largest deviation of |a|**2 + |b|**2 from 1 and the final monitor error
  task automatic run_long(int beats);
    real theta;
    real mix;
    start_test("long", beats);
    in_cfg = random_cfg();
    in_cfg.mon_block = 4'd10;
    run_committed(beats);
    check_int("output beats", beats_out, beats_in);
    check_int("monitor blocks", blocks_out, blocks_in);
    // Crosstalk of J times the channel: power of the weaker over the stronger path
    theta = rot_theta;
    mix   = residual_crosstalk(theta);
    $display(
        "INFO: long MU_J %0d, %0d beats, %0d checks, max | |a|^2+|b|^2 - 1 | = %0.3e (%0.3e over the second half), final MON_ERR %0d %0d, crosstalk %0.1f dB, %0d J clamps",
        fixed_mu_j, beats_in, test_checks, norm_dev_max, norm_dev_settled, last_mon_err[0],
        last_mon_err[1], mix, j_sat_seen);
    finish_test();
  endtask

  // Noisy 64-QAM through a rotation that alternates between a rate the loop
  // follows and one it cannot, from full mixing, with the norm checked on
  // every beat
  task automatic run_norm_long(int beats);
    real noise;
    real power2;
    real power4;
    set_test(10, 0, 0, 4, 0, 1'b0);
    start_test("norm_long_run", beats);

    // Gain held to the ring, as the tap updates hold it: E|y|^4 = R2 E|y|^2
    noise = 10.0 ** (-NORM_ESN0_DB / 10.0);
    power2 = 1.0 + noise;
    power4 = NORM_QAM_K4 + 4.0 * noise + 2.0 * noise * noise;
    qam_gain = $sqrt(real'(NORM_RING) / (NORM_SCALE * NORM_SCALE) * power2 / power4);
    qam_sigma = qam_gain * NORM_SCALE * $sqrt(noise / 2.0);
    chan_angle = PI / 4.0;
    chan_axis = 0.0;
    signal_qam = 1'b1;
    norm_bound = NORM_BOUND;

    in_cfg = random_cfg();
    run_committed(beats);
    check_int("output beats", beats_out, beats);
    check_int("engine beats", beats_engine, beats_in);
    check_int("monitor blocks", blocks_out, blocks_in);
    $display(
        "INFO: norm_long_run MU_J %0d, MU_P %0d, %0d beats, %0d checks, max | |a|^2+|b|^2 - 1 | = %0.4f (%0.4f over the second half), bound %0.2f, %0d J clamps",
        norm_mu_j, NORM_MU_P, beats_in, test_checks, norm_dev_max, norm_dev_settled, norm_bound,
        j_sat_seen);
    norm_bound = 0.0;
    signal_qam = 1'b0;
    finish_test();
  endtask

  // Full-scale input, equal on both polarizations and through a fixed J, fills
  // a long block that a commit to MON_BLOCK = 0 then ends at once. Every
  // result passes 2**32 - 1 before the limit. The first block closes with the
  // largest threshold, which the limited cross term must not pass, and the
  // second with the next one down, which it must.
  task automatic run_saturation();
    longint threshold;
    longint pulses;
    set_test(0, 0, 3, 3, 0, 1'b0);
    start_test("monitor_saturation", 2 * SATURATION_BEATS);
    same_pols = 1'b1;
    for (int step = 0; step < 4; step++) begin
      in_cfg = random_cfg();
      in_cfg.ring_shift = '0;
      for (int i = 0; i < RING_ENTRIES; i++) begin
        in_cfg.ring[i] = '0;
      end
      threshold = (step < 2) ? RESULT_MAX : RESULT_MAX - 1;
      in_cfg.xcorr_thr = CNT_W'(threshold);
      in_cfg.mon_block = (step % 2 == 0) ? 4'd15 : 4'd0;
      pulses = high_seen;
      run_committed((step % 2 == 0) ? SATURATION_BEATS : 1);
      if (step % 2 == 1) begin
        for (int i = 0; i < 5; i++) begin
          check_int($sformatf("block %0d expected result %0d", blocks_out - 1, i), last_mon[i],
                    RESULT_MAX);
        end
        check_int("MON_POW_X limited", longint'(tracker_regs_mon_pow[0]), RESULT_MAX);
        check_int("MON_POW_Y limited", longint'(tracker_regs_mon_pow[1]), RESULT_MAX);
        check_int("MON_ERR_X limited", longint'(tracker_regs_mon_err[0]), RESULT_MAX);
        check_int("MON_ERR_Y limited", longint'(tracker_regs_mon_err[1]), RESULT_MAX);
        check_int("MON_XCORR limited", longint'(tracker_regs_mon_xcorr), RESULT_MAX);
        check_int($sformatf("xcorr pulses at XCORR_THR %0d", threshold), high_seen - pulses,
                  (threshold < RESULT_MAX) ? 1 : 0);
      end
    end
    check_int("output beats", beats_out, beats_in);
    check_int("monitor blocks", blocks_out, 2);
    $display("INFO: %s %0d beats, %0d blocks, %0d xcorr pulses, %0d checks", test_name, beats_in,
             blocks_in, high_seen, test_checks);
    finish_test();
  endtask

  // 10 log10 of |weaker|**2 / |stronger|**2 over the first row of J H
  function automatic real residual_crosstalk(real theta);
    real a_re, a_im, b_re, b_im, c, s, p_re, p_im;
    real m11_re, m11_im, m12_re, m12_im, p11, p12;
    a_re = real'(last_j[0]) / 65536.0;
    a_im = real'(last_j[1]) / 65536.0;
    b_re = real'(last_j[2]) / 65536.0;
    b_im = real'(last_j[3]) / 65536.0;
    c = $cos(theta);
    s = $sin(theta);
    p_re = $cos(rot_phi);
    p_im = $sin(-rot_phi);
    // x output: a (c sx - s e^(j phi) sy) + b (s e^(-j phi) sx + c sy)
    m11_re = a_re * c + s * (b_re * p_re - b_im * p_im);
    m11_im = a_im * c + s * (b_re * p_im + b_im * p_re);
    m12_re = b_re * c - s * (a_re * p_re + a_im * p_im);
    m12_im = b_im * c - s * (a_im * p_re - a_re * p_im);
    p11 = m11_re * m11_re + m11_im * m11_im;
    p12 = m12_re * m12_re + m12_im * m12_im;
    if (p11 > p12) return 10.0 * $log10(p12 / p11 + 1e-12);
    return 10.0 * $log10(p11 / (p12 + 1e-12) + 1e-12);
  endfunction

endmodule
