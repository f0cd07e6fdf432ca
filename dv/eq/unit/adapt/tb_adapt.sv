// Unit testbench of lth_eq_adapt against a model written from the interface specification
module tb_adapt;
  import lth_eq_pkg::*;

  parameter int LANES = 4;
  parameter int CYCLES = 8000;

  localparam int N = points(LANES);
  localparam int BIN_W = $clog2(N);
  localparam int SPAN = grad_span(LANES);
  localparam int TAPS = taps_max(LANES);
  localparam int C = centre(LANES);
  localparam int U = N + 64;

  // Engine pipeline: cycles from a period end's arrival to the updated working
  // taps (with the update and time-clamp pulses), to the initialized working
  // taps, and to the first bank write
  localparam longint TAPS_DELAY = 6;
  localparam longint INIT_DELAY = 1;
  localparam longint WRITE_DELAY = 11;

  // Beat k + U reaches the filter no earlier than this many cycles after beat k reached the engine
  localparam int DEADLINE = U + t_filter_in(LANES) - t_error(LANES);

  typedef struct {
    longint re;
    longint im;
  } cplx_t;

  typedef cplx_t taps_t[FILTERS][TAPS];

  typedef struct {
    int bin;
    cplx_t taps[FILTERS];
  } write_t;

  // Clock, reset and ports
  logic clk;
  logic rst_n = 1'b0;
  lth_eq_cfg_t in_cfg = '0;
  logic tracker_adapt_valid = 1'b0;
  logic tracker_adapt_mark = 1'b0;
  lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] tracker_adapt_err = '0;
  lth_eq_j_t tracker_adapt_j = '0;
  logic ingress_adapt_valid = 1'b0;
  lth_eq_smp_t [POLS-1:0][SPAN-1:0] ingress_adapt_smp = '0;
  logic regs_adapt_load_write = 1'b0;
  logic [1:0] regs_adapt_load_filter = '0;
  logic [TAP_INDEX_W-1:0] regs_adapt_load_index = '0;
  logic regs_adapt_load_imag = 1'b0;
  logic signed [HT_W-1:0] regs_adapt_load_value = '0;
  logic regs_adapt_tap_set = 1'b0;
  logic [1:0] regs_adapt_tap_filter = '0;
  logic [TAP_INDEX_W-1:0] regs_adapt_tap_index = '0;
  lth_eq_ttap_t adapt_regs_tap;
  logic adapt_filter_write;
  logic [BIN_W-1:0] adapt_filter_write_bin;
  lth_eq_ftap_t [FILTERS-1:0] adapt_filter_write_taps;
  logic adapt_filter_swap;
  logic [BEAT_W-1:0] adapt_filter_swap_beat;
  logic adapt_regs_init_pending;
  logic adapt_regs_update;
  logic adapt_regs_tap_sat;

  lth_eq_adapt #(
      .LANES(LANES)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (in_cfg),
      .tracker_adapt_valid    (tracker_adapt_valid),
      .tracker_adapt_mark     (tracker_adapt_mark),
      .tracker_adapt_err      (tracker_adapt_err),
      .tracker_adapt_j        (tracker_adapt_j),
      .ingress_adapt_valid    (ingress_adapt_valid),
      .ingress_adapt_smp      (ingress_adapt_smp),
      .regs_adapt_load_write  (regs_adapt_load_write),
      .regs_adapt_load_filter (regs_adapt_load_filter),
      .regs_adapt_load_index  (regs_adapt_load_index),
      .regs_adapt_load_imag   (regs_adapt_load_imag),
      .regs_adapt_load_value  (regs_adapt_load_value),
      .regs_adapt_tap_set     (regs_adapt_tap_set),
      .regs_adapt_tap_filter  (regs_adapt_tap_filter),
      .regs_adapt_tap_index   (regs_adapt_tap_index),
      .adapt_regs_tap         (adapt_regs_tap),
      .adapt_filter_write     (adapt_filter_write),
      .adapt_filter_write_bin (adapt_filter_write_bin),
      .adapt_filter_write_taps(adapt_filter_write_taps),
      .adapt_filter_swap      (adapt_filter_swap),
      .adapt_filter_swap_beat (adapt_filter_swap_beat),
      .adapt_regs_init_pending(adapt_regs_init_pending),
      .adapt_regs_update      (adapt_regs_update),
      .adapt_regs_tap_sat     (adapt_regs_tap_sat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Spec arithmetic
  function automatic longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(longint value, int width);
    longint high;
    longint low;

    high = (64'sd1 <<< (width - 1)) - 1;
    low  = -(64'sd1 <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic bit clamps(longint value, int width);
    return sat(value, width) != value;
  endfunction

  function automatic cplx_t cmul(cplx_t x, cplx_t y);
    cplx_t result;

    result.re = x.re * y.re - x.im * y.im;
    result.im = x.re * y.im + x.im * y.re;
    return result;
  endfunction

  function automatic cplx_t conj(cplx_t x);
    cplx_t result;

    result.re = x.re;
    result.im = -x.im;
    return result;
  endfunction

  function automatic cplx_t cadd(cplx_t x, cplx_t y);
    cplx_t result;

    result.re = x.re + y.re;
    result.im = x.im + y.im;
    return result;
  endfunction

  function automatic cplx_t csub(cplx_t x, cplx_t y);
    cplx_t result;

    result.re = x.re - y.re;
    result.im = x.im - y.im;
    return result;
  endfunction

  // TW(m) from its definition, not from the generated table
  cplx_t tw_table[N];

  function automatic longint round_away(real value);
    return (value >= 0.0) ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic void build_twiddles();
    real pi;

    pi = 3.14159265358979323846;
    for (int m = 0; m < N; m++) begin
      tw_table[m].re = round_away(65536.0 * $cos(2.0 * pi * m / N));
      tw_table[m].im = round_away(-65536.0 * $sin(2.0 * pi * m / N));
    end
  endfunction

  // Model state, reset by rst_n
  longint beat;
  int count;
  bit cfg_adapt_h;
  int cfg_mu_h;
  int cfg_ntaps;
  int cfg_period;
  bit init_wait;
  cplx_t acc[FILTERS][TAPS];
  taps_t working;
  taps_t visible;
  taps_t load;
  taps_t next_visible;
  longint visible_at;

  // Expected outputs by cycle
  write_t exp_write[longint];
  longint exp_swap[longint];
  bit exp_update[longint];
  bit exp_sat[longint];

  // Results and coverage
  longint cycle;
  int errors;
  int checks;
  int period_ends;
  int updates;
  int inits;
  int idle_ends;
  int time_clamps;
  int freq_clamps;
  int exact_bins;
  int bins_checked;
  int swaps_checked;
  int reads_checked;
  int load_writes;
  int resets;
  int marks;
  int ez_clamps;
  int self_served;

  function automatic void identity(ref taps_t taps);
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        taps[f][t].re = 0;
        taps[f][t].im = 0;
      end
    end
    taps[0][C].re = 64'sd1 <<< 20;
    taps[3][C].re = 64'sd1 <<< 20;
  endfunction

  function automatic void model_reset();
    beat = 0;
    count = 0;
    cfg_adapt_h = 1'b0;
    cfg_mu_h = 24;
    cfg_ntaps = TAPS;
    cfg_period = 1024;
    init_wait = 1'b0;
    visible_at = -1;
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        acc[f][t].re = 0;
        acc[f][t].im = 0;
      end
    end
    identity(working);
    identity(visible);
    identity(load);
    exp_write.delete();
    exp_swap.delete();
    exp_update.delete();
    exp_sat.delete();
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // The engine's flag rises in the cycle after it takes the marked beat
  function automatic bit model_pending();
    return init_wait;
  endfunction

  // Every commit before the first period end after a reset turns adaptation
  // on with a small step, so that this period end updates the taps from all
  // that was accumulated since the reset
  bit adapt_after_reset;

  // Period end of beat k: update or initialization, window, transform
  function automatic void period_end(bit init, bit adapt_h, int mu_h, int ntaps);
    bit time_clamp;
    bit transform;

    period_ends++;
    adapt_after_reset = 1'b0;
    time_clamp = 1'b0;
    transform  = init || adapt_h;
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        bit in_window;

        in_window = (t > C ? t - C : C - t) <= (ntaps - 1) / 2;
        if (init) begin
          working[f][t] = load[f][t];
        end else if (adapt_h && in_window) begin
          cplx_t value;

          value.re = working[f][t].re - rnd(acc[f][t].re, mu_h);
          value.im = working[f][t].im - rnd(acc[f][t].im, mu_h);
          if (clamps(value.re, HT_W) || clamps(value.im, HT_W)) time_clamp = 1'b1;
          working[f][t].re = sat(value.re, HT_W);
          working[f][t].im = sat(value.im, HT_W);
        end
        if (!in_window) begin
          working[f][t].re = 0;
          working[f][t].im = 0;
        end
        acc[f][t].re = 0;
        acc[f][t].im = 0;
      end
    end

    next_visible = working;
    visible_at   = cycle + (init ? INIT_DELAY : TAPS_DELAY);
    if (init) begin
      inits++;
    end else if (adapt_h) begin
      updates++;
      exp_update[cycle+TAPS_DELAY] = 1'b1;
    end else begin
      idle_ends++;
    end
    if (time_clamp) begin
      time_clamps++;
      exp_sat[cycle+TAPS_DELAY] = 1'b1;
    end

    if (transform) begin
      for (int k = 0; k < N; k++) begin
        write_t bank;
        bit freq_clamp;

        bank.bin   = k;
        freq_clamp = 1'b0;
        for (int f = 0; f < FILTERS; f++) begin
          cplx_t sum;

          sum.re = 0;
          sum.im = 0;
          for (int t = 0; t < TAPS; t++) begin
            sum = cadd(sum, cmul(working[f][t], tw_table[(t*k)%N]));
          end
          bank.taps[f].re = sat(rnd(sum.re, 20), HF_W);
          bank.taps[f].im = sat(rnd(sum.im, 20), HF_W);
          if (clamps(rnd(sum.re, 20), HF_W) || clamps(rnd(sum.im, 20), HF_W)) freq_clamp = 1'b1;
        end
        exp_write[cycle+WRITE_DELAY+longint'(k)] = bank;
        if (!freq_clamp) exact_bins++;
        if (freq_clamp) begin
          freq_clamps++;
          exp_sat[cycle+WRITE_DELAY+longint'(k)] = 1'b1;
        end
      end
      exp_swap[cycle+WRITE_DELAY+longint'(N)] = (beat + longint'(U)) & 64'hFFFF_FFFF;
    end
  endfunction

  // One beat at the engine's input
  function automatic void model_beat(bit marked, bit cfg_init, bit adapt_h, int mu_h, int ntaps,
                                     int period);
    cplx_t ez[POLS][GRAD_LANES];
    cplx_t a;
    cplx_t b;
    bit end_of_period;

    if (marked) begin
      marks++;
      cfg_adapt_h = adapt_h;
      cfg_mu_h = mu_h;
      cfg_ntaps = ntaps;
      cfg_period = period;
      if (cfg_init) init_wait = 1'b1;
    end

    // Back-rotation
    a.re = longint'(tracker_adapt_j.a.re);
    a.im = longint'(tracker_adapt_j.a.im);
    b.re = longint'(tracker_adapt_j.b.re);
    b.im = longint'(tracker_adapt_j.b.im);
    for (int n = 0; n < GRAD_LANES; n++) begin
      cplx_t ex;
      cplx_t ey;
      cplx_t value;

      ex.re = longint'(tracker_adapt_err[0][n].re);
      ex.im = longint'(tracker_adapt_err[0][n].im);
      ey.re = longint'(tracker_adapt_err[1][n].re);
      ey.im = longint'(tracker_adapt_err[1][n].im);
      value = csub(cmul(conj(a), ex), cmul(b, ey));
      ez[0][n].re = sat(rnd(value.re, 16), E_W);
      ez[0][n].im = sat(rnd(value.im, 16), E_W);
      if (ez[0][n].re != rnd(value.re, 16) || ez[0][n].im != rnd(value.im, 16)) ez_clamps++;
      value = cadd(cmul(conj(b), ex), cmul(a, ey));
      ez[1][n].re = sat(rnd(value.re, 16), E_W);
      ez[1][n].im = sat(rnd(value.im, 16), E_W);
    end

    // Correlation, block position N/2 + 2n - t is gradient sample 2C + 2n - t
    for (int p = 0; p < POLS; p++) begin
      for (int q = 0; q < POLS; q++) begin
        for (int t = 0; t < TAPS; t++) begin
          cplx_t sum;

          sum.re = 0;
          sum.im = 0;
          for (int n = 0; n < GRAD_LANES; n++) begin
            cplx_t x;
            int position;

            position = N / 2 + 2 * n - t;
            x.re = longint'(ingress_adapt_smp[q][position-grad_first(LANES)].re);
            x.im = longint'(ingress_adapt_smp[q][position-grad_first(LANES)].im);
            sum = cadd(sum, cmul(ez[p][n], conj(x)));
          end
          acc[2*p+q][t].re = sat(acc[2*p+q][t].re + sum.re, ACC_W);
          acc[2*p+q][t].im = sat(acc[2*p+q][t].im + sum.im, ACC_W);
        end
      end
    end

    // Period count
    end_of_period = count + 1 >= cfg_period;
    if (end_of_period && marked && cfg_init) self_served++;
    if (end_of_period) begin
      count = 0;
      period_end(init_wait, cfg_adapt_h, cfg_mu_h, cfg_ntaps);
      init_wait = 1'b0;
    end else begin
      count++;
    end
    beat++;
  endfunction

  // Stimulus
  int density;
  int mark_rate;
  int init_rate;
  int load_rate;
  int load_walk;
  int big_error_rate;
  int big_load_rate;
  bit j_random;

  // Every third stretch of 1000 cycles drives the taps into their clamps, and
  // the calm ones bring them back, rewriting the whole load set with moderate
  // taps
  bit wild;
  int small_mu_rate;

  function automatic void draw_stretch();
    wild = ((cycle + 1) / 1000) % 3 == 1;
    big_error_rate = wild ? int'($urandom_range(30, 70)) : 0;
    big_load_rate = wild ? int'($urandom_range(10, 40)) : 0;
    small_mu_rate = wild ? 60 : 0;
    init_rate = wild ? 20 : 50;
    j_random = wild && $urandom_range(1) == 1;
  endfunction

  function automatic logic signed [E_W-1:0] draw_error();
    if (int'($urandom_range(99)) < big_error_rate) return E_W'($urandom);
    return E_W'(int'($urandom_range(2047)) - 1024);
  endfunction

  function automatic lth_eq_cfg_t draw_cfg();
    lth_eq_cfg_t cfg;
    int roll;

    for (int i = 0; i < $bits(cfg); i++) begin
      cfg[i] = 1'($urandom);
    end
    cfg.adapt_h = $urandom_range(99) < 60;
    cfg.init = int'($urandom_range(99)) < init_rate;
    roll = int'($urandom_range(99));
    if (roll < small_mu_rate) cfg.mu_h = MU_W'($urandom_range(0, 4));
    else if (roll < 75) cfg.mu_h = MU_W'($urandom_range(14, 26));
    else if (roll < 90) cfg.mu_h = MU_W'($urandom_range(23, 47));
    else cfg.mu_h = MU_W'($urandom_range(48, 63));
    cfg.ntaps = NTAPS_W'(2 * $urandom_range(0, (TAPS - 1) / 2) + 1);
    if ($urandom_range(3) == 0) cfg.ntaps = NTAPS_W'(TAPS);
    cfg.period =
        PERIOD_W'(U + (($urandom_range(3) == 0) ? $urandom_range(0, 200) : $urandom_range(0, 8)));
    return cfg;
  endfunction

  task automatic drive_cycle();
    bit marked_init;

    @(negedge clk);
    tracker_adapt_valid = int'($urandom_range(99)) < density;
    ingress_adapt_valid = tracker_adapt_valid;
    tracker_adapt_mark  = $urandom_range(1) == 1;
    if (tracker_adapt_valid && int'($urandom_range(999)) < (wild ? 2 : 1) * mark_rate) begin
      tracker_adapt_mark = 1'b1;
      in_cfg = draw_cfg();
      if (adapt_after_reset) begin
        in_cfg.adapt_h = 1'b1;
        in_cfg.init = 1'b0;
        in_cfg.mu_h = MU_W'($urandom_range(14, 18));
      end
    end else begin
      tracker_adapt_mark = tracker_adapt_valid ? 1'b0 : tracker_adapt_mark;
      in_cfg = draw_cfg();
      in_cfg.period = PERIOD_W'($urandom);
    end
    for (int pol = 0; pol < POLS; pol++) begin
      for (int n = 0; n < GRAD_LANES; n++) begin
        tracker_adapt_err[pol][n].re = draw_error();
        tracker_adapt_err[pol][n].im = draw_error();
      end
      for (int i = 0; i < SPAN; i++) begin
        ingress_adapt_smp[pol][i] = 20'($urandom);
      end
    end
    if (j_random) begin
      tracker_adapt_j = 72'({$urandom, $urandom, $urandom});
    end else begin
      tracker_adapt_j.a.re = J_W'(65536 + int'($urandom_range(0, 4000)) - 2000);
      tracker_adapt_j.a.im = J_W'(int'($urandom_range(0, 4000)) - 2000);
      tracker_adapt_j.b.re = J_W'(int'($urandom_range(0, 4000)) - 2000);
      tracker_adapt_j.b.im = J_W'(int'($urandom_range(0, 4000)) - 2000);
    end
    if (cycle % 1000 == 999) draw_stretch();

    // Load-set writes stay clear of a pending initialization, including the
    // cycle in which only the registers show it
    marked_init = tracker_adapt_valid && tracker_adapt_mark && in_cfg.init;
    regs_adapt_load_write = !model_pending() && !marked_init &&
        int'($urandom_range(99)) < load_rate;
    if (wild) begin
      regs_adapt_load_filter = 2'($urandom);
      regs_adapt_load_index  = TAP_INDEX_W'($urandom_range(0, TAPS - 1));
      regs_adapt_load_imag   = 1'($urandom);
    end else begin
      regs_adapt_load_filter = 2'(load_walk / (2 * TAPS));
      regs_adapt_load_index  = TAP_INDEX_W'((load_walk / 2) % TAPS);
      regs_adapt_load_imag   = 1'(load_walk % 2);
      if (regs_adapt_load_write) load_walk = (load_walk + 1) % (2 * FILTERS * TAPS);
    end
    if (int'($urandom_range(99)) < big_load_rate) begin
      regs_adapt_load_value = HT_W'($urandom);
    end else if (int'(regs_adapt_load_index) == C && !regs_adapt_load_imag &&
                 (regs_adapt_load_filter == 0 || regs_adapt_load_filter == 3)) begin
      regs_adapt_load_value = HT_W'((1 << HT_FRAC) + int'($urandom_range(0, 1 << 17)) - (1 << 16));
    end else begin
      regs_adapt_load_value = HT_W'(int'($urandom_range(0, 1 << 16)) - (1 << 15));
    end
    regs_adapt_tap_set = 1'($urandom);
    regs_adapt_tap_filter = 2'($urandom);
    regs_adapt_tap_index = TAP_INDEX_W'($urandom_range(0, TAPS - 1));

    #1;
    check_outputs();

    if (tracker_adapt_valid) begin
      model_beat(tracker_adapt_mark, in_cfg.init, in_cfg.adapt_h, int'(in_cfg.mu_h),
                 int'(in_cfg.ntaps), int'(in_cfg.period));
    end
    if (regs_adapt_load_write) begin
      longint value;

      value = longint'(regs_adapt_load_value);
      load_writes++;
      if (regs_adapt_load_imag)
        load[regs_adapt_load_filter][int'(regs_adapt_load_index)].im = value;
      else load[regs_adapt_load_filter][int'(regs_adapt_load_index)].re = value;
    end
    cycle++;
  endtask

  function automatic void check_outputs();
    cplx_t expected_tap;
    string what;

    if (cycle == visible_at) visible = next_visible;

    // Bank writes
    if (exp_write.exists(cycle)) begin
      write_t bank;

      bank = exp_write[cycle];
      check(adapt_filter_write === 1'b1, $sformatf("bin %0d not written", bank.bin));
      if (adapt_filter_write === 1'b1) begin
        bins_checked++;
        check(int'(adapt_filter_write_bin) == bank.bin, $sformatf(
              "bin %0d written as %0d", bank.bin, adapt_filter_write_bin));
        for (int f = 0; f < FILTERS; f++) begin
          check(
              longint'(adapt_filter_write_taps[f].re) == bank.taps[f].re &&
                longint'(adapt_filter_write_taps[f].im) == bank.taps[f].im,
              $sformatf(
              "bin %0d filter %0d: expected (%0d, %0d), got (%0d, %0d)",
              bank.bin,
              f,
              bank.taps[f].re,
              bank.taps[f].im,
              longint'(adapt_filter_write_taps[f].re),
              longint'(adapt_filter_write_taps[f].im)
              ));
        end
      end
      exp_write.delete(cycle);
    end else begin
      check(adapt_filter_write === 1'b0, "unexpected bank write");
    end

    // Swap
    if (exp_swap.exists(cycle)) begin
      check(adapt_filter_swap === 1'b1, "swap missing");
      check(longint'(adapt_filter_swap_beat) == exp_swap[cycle], $sformatf(
            "swap beat %0d, expected %0d", adapt_filter_swap_beat, exp_swap[cycle]));
      swaps_checked++;
      exp_swap.delete(cycle);
    end else begin
      check(adapt_filter_swap === 1'b0, "unexpected swap");
    end

    // Pulses
    check(adapt_regs_update === exp_update.exists(cycle), $sformatf(
          "update pulse %b, expected %b", adapt_regs_update, exp_update.exists(cycle)));
    check(adapt_regs_tap_sat === exp_sat.exists(cycle), $sformatf(
          "tap clamp pulse %b, expected %b", adapt_regs_tap_sat, exp_sat.exists(cycle)));
    if (exp_update.exists(cycle)) exp_update.delete(cycle);
    if (exp_sat.exists(cycle)) exp_sat.delete(cycle);

    // Pending flag
    check(adapt_regs_init_pending === model_pending(), $sformatf(
          "pending %b, expected %b", adapt_regs_init_pending, model_pending()));

    // Readback
    expected_tap = regs_adapt_tap_set ? load[regs_adapt_tap_filter][int'(regs_adapt_tap_index)] :
        visible[regs_adapt_tap_filter][int'(regs_adapt_tap_index)];
    what = $sformatf(
        "read set %0d filter %0d index %0d: expected (%0d, %0d), got (%0d, %0d)",
        regs_adapt_tap_set,
        regs_adapt_tap_filter,
        regs_adapt_tap_index,
        expected_tap.re,
        expected_tap.im,
        longint'(adapt_regs_tap.re),
        longint'(adapt_regs_tap.im)
    );
    check(
        longint'(adapt_regs_tap.re) == expected_tap.re &&
          longint'(adapt_regs_tap.im) == expected_tap.im,
        what);
    reads_checked++;
  endfunction

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    tracker_adapt_valid = 1'b0;
    ingress_adapt_valid = 1'b0;
    regs_adapt_load_write = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle++;
    end
    cycle++;
    model_reset();
    rst_n = 1'b1;
    resets++;
    adapt_after_reset = 1'b1;
  endtask

  initial begin
    int seed;
    string name;
    longint reset_cycle;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "adapt";
    process::self().srandom(seed);
    build_twiddles();

    density   = int'($urandom_range(55, 100));
    mark_rate = int'($urandom_range(8, 14));
    load_rate = int'($urandom_range(20, 40));
    load_walk = 0;
    draw_stretch();
    reset_cycle = longint'(CYCLES) * 11 / 16 + longint'($urandom_range(0, 200));
    $display("%s: LANES %0d, density %0d%%, mark rate %0d/1000, seed %0d", name, LANES, density,
             mark_rate, seed);

    if (WRITE_DELAY + longint'(N) >= longint'(DEADLINE)) begin
      fail($sformatf(
           "swap at %0d cycles misses the deadline of %0d", WRITE_DELAY + longint'(N), DEADLINE));
    end

    cycle = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < longint'(CYCLES)) begin
      if (cycle == reset_cycle) pulse_reset();
      drive_cycle();
    end

    // Drain: every scheduled event must have been seen
    repeat (int'(WRITE_DELAY) + N + 4) drive_cycle_idle();
    check(exp_write.num() == 0 && exp_swap.num() == 0, "events left at the end");

    $display("%s: %0d checks, %0d period ends (%0d updates, %0d initializations, %0d idle)", name,
             checks, period_ends, updates, inits, idle_ends);
    $display("%s: %0d time clamps, %0d bins with a clamp, %0d without, %0d bins, %0d swaps", name,
             time_clamps, freq_clamps, exact_bins, bins_checked, swaps_checked);
    $display("%s: %0d reads, %0d load writes, %0d marks, %0d error clamps, %0d resets", name,
             reads_checked, load_writes, marks, ez_clamps, resets);
    $display("%s: %0d initializations served by their own marked beat", name, self_served);
    if (updates == 0 || inits == 0 || idle_ends == 0 || time_clamps == 0 || freq_clamps == 0 ||
        resets == 0 || swaps_checked == 0 || exact_bins < 50) begin
      fail("a case was not reached");
    end
    if (errors == 0) $display("PASS: %s", name);
    else $display("FAIL: %s (%0d errors)", name, errors);
    $finish;
  end

  task automatic drive_cycle_idle();
    @(negedge clk);
    tracker_adapt_valid   = 1'b0;
    ingress_adapt_valid   = 1'b0;
    regs_adapt_load_write = 1'b0;
    #1;
    check_outputs();
    cycle++;
  endtask

endmodule
