// Tap engine of the equalizer. The errors of each beat are turned back through
// J and correlated with the beat's gradient samples into one accumulator per
// filter and tap. At a period end we update the working taps by MU_H inside
// the NTAPS window, or replace them with the load set for a pending
// initialization, then transform them into the idle bank one bin a cycle and
// ask the filter to swap at the period's last beat plus U.
module lth_eq_adapt
  import lth_eq_pkg::*;
  import lth_eq_adapt_pkg::*;
#(
    parameter int LANES = 128,
    localparam int N = points(LANES),
    localparam int BIN_W = $clog2(N),
    localparam int SPAN = grad_span(LANES),
    localparam int TAPS = taps_max(LANES)
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // ADAPT_H, MU_H, NTAPS, PERIOD and INIT only
    input lth_eq_cfg_t in_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tracker_adapt_valid,
    input logic tracker_adapt_mark,
    input lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] tracker_adapt_err,
    input lth_eq_j_t tracker_adapt_j,
    /* verilator lint_off UNUSEDSIGNAL */  // equals tracker_adapt_valid, see the checker
    input logic ingress_adapt_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input lth_eq_smp_t [POLS-1:0][SPAN-1:0] ingress_adapt_smp,
    input logic regs_adapt_load_write,
    input logic [1:0] regs_adapt_load_filter,
    input logic [TAP_INDEX_W-1:0] regs_adapt_load_index,
    input logic regs_adapt_load_imag,
    input logic signed [HT_W-1:0] regs_adapt_load_value,
    input logic regs_adapt_tap_set,
    input logic [1:0] regs_adapt_tap_filter,
    input logic [TAP_INDEX_W-1:0] regs_adapt_tap_index,
    output lth_eq_ttap_t adapt_regs_tap,
    output logic adapt_filter_write,
    output logic [BIN_W-1:0] adapt_filter_write_bin,
    output lth_eq_ftap_t [FILTERS-1:0] adapt_filter_write_taps,
    output logic adapt_filter_swap,
    output logic [BEAT_W-1:0] adapt_filter_swap_beat,
    output logic adapt_regs_init_pending,
    output logic adapt_regs_update,
    output logic adapt_regs_tap_sat
);

  localparam int CENTRE = centre(LANES);
  localparam int ROT_PRODUCT_W = J_W + E_W;
  localparam int ROT_W = ROT_PRODUCT_W + 2;
  localparam int ROT_SHIFT = J_FRAC;
  localparam int ROT_ROUNDED_W = ROT_W - ROT_SHIFT;
  localparam int UPDATE_W = STEP_W + 1;
  localparam logic [BEAT_W-1:0] SWAP_DELAY = swap_delay(LANES);

  localparam logic signed [ROT_W-1:0] ROT_BIAS = ROT_W'(1) <<< (ROT_SHIFT - 1);
  localparam logic signed [ROT_ROUNDED_W-1:0] E_HIGH = ROT_ROUNDED_W'((1 << (E_W - 1)) - 1);
  localparam logic signed [ROT_ROUNDED_W-1:0] E_LOW = -ROT_ROUNDED_W'(1 << (E_W - 1));
  localparam logic signed [UPDATE_W-1:0] TAP_HIGH = UPDATE_W'((1 << (HT_W - 1)) - 1);
  localparam logic signed [UPDATE_W-1:0] TAP_LOW = -UPDATE_W'(1 << (HT_W - 1));

  typedef lth_eq_ttap_t [FILTERS-1:0][TAPS-1:0] taps_t;

  // Fields of the active configuration that the engine keeps
  typedef struct packed {
    logic adapt_h;
    logic [MU_W-1:0] mu_h;
    logic [NTAPS_W-1:0] ntaps;
    logic [PERIOD_W-1:0] period;
  } engine_cfg_t;

  // What a period end carries down the pipeline
  typedef struct packed {
    logic valid;
    logic init;
    logic adapt_h;
    logic [MU_W-1:0] mu_h;
    logic [NTAPS_W-1:0] ntaps;
    logic [BEAT_W-1:0] beat;
  } period_end_t;

  typedef struct packed {
    logic signed [ROT_W-1:0] re;
    logic signed [ROT_W-1:0] im;
  } rot_t;

  localparam engine_cfg_t CFG_RESET = '{
      adapt_h: 1'b0,
      mu_h: MU_W'(MU_H_RESET),
      ntaps: NTAPS_W'(TAPS),
      period: PERIOD_W'(PERIOD_RESET)
  };

  function automatic taps_t identity();
    taps_t taps;

    taps = '0;
    taps[0][CENTRE].re = HT_W'(1 << HT_FRAC);
    taps[FILTERS-1][CENTRE].re = HT_W'(1 << HT_FRAC);
    return taps;
  endfunction

  // |t - C| <= (NTAPS - 1) / 2
  function automatic logic in_window(int t, logic [NTAPS_W-1:0] ntaps);
    int distance;

    distance = (t > CENTRE) ? t - CENTRE : CENTRE - t;
    return int'(ntaps) >= 2 * distance + 1;
  endfunction

  function automatic logic signed [ROT_PRODUCT_W-1:0] mul(logic signed [J_W-1:0] j_part,
                                                          logic signed [E_W-1:0] e_part);
    return ROT_PRODUCT_W'(j_part) * ROT_PRODUCT_W'(e_part);
  endfunction

  function automatic logic signed [E_W-1:0] round_error(logic signed [ROT_W-1:0] value);
    logic signed [ROT_ROUNDED_W-1:0] rounded;

    rounded = ROT_ROUNDED_W'((value + ROT_BIAS) >>> ROT_SHIFT);
    if (rounded > E_HIGH) begin
      rounded = E_HIGH;
    end else if (rounded < E_LOW) begin
      rounded = E_LOW;
    end
    return E_W'(rounded);
  endfunction

  // Beat count, period count and configuration copy
  logic marked_s0;
  engine_cfg_t cfg_q;
  engine_cfg_t cfg_s0;
  logic [PERIOD_W-1:0] count_q;
  logic [BEAT_W-1:0] beat_q;
  logic period_end_s0;
  logic init_wait_q;
  logic init_s0;

  assign marked_s0 = tracker_adapt_valid & tracker_adapt_mark;
  assign cfg_s0 = marked_s0 ?
      '{adapt_h: in_cfg.adapt_h, mu_h: in_cfg.mu_h, ntaps: in_cfg.ntaps, period: in_cfg.period}
      : cfg_q;
  assign period_end_s0 = tracker_adapt_valid && ({1'b0, count_q} + 1'b1 >= {1'b0, cfg_s0.period});
  assign init_s0 = init_wait_q | (marked_s0 & in_cfg.init);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
      count_q <= '0;
      beat_q <= '0;
      init_wait_q <= 1'b0;
    end else if (tracker_adapt_valid) begin
      cfg_q <= cfg_s0;
      count_q <= period_end_s0 ? '0 : count_q + 1'b1;
      beat_q <= beat_q + 1'b1;
      init_wait_q <= init_s0 & ~period_end_s0;
    end
  end

  // Period end pipeline, one stage per cycle down to the update
  period_end_t end_s0;
  period_end_t end_s1;
  period_end_t end_s2;
  period_end_t end_s3;
  period_end_t end_s4;
  /* verilator lint_off UNUSEDSIGNAL */  // MU_H has been used by the last stage
  period_end_t end_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign end_s0 = '{
          valid: period_end_s0,
          init: init_s0,
          adapt_h: cfg_s0.adapt_h,
          mu_h: cfg_s0.mu_h,
          ntaps: cfg_s0.ntaps,
          beat: beat_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s1 <= '0;
      end_s2 <= '0;
      end_s3 <= '0;
      end_s4 <= '0;
      end_s5 <= '0;
    end else begin
      end_s1 <= end_s0;
      end_s2 <= end_s1;
      end_s3 <= end_s2;
      end_s4 <= end_s3;
      end_s5 <= end_s4;
    end
  end

  // Back-rotation products, ez_x = conj(a) e_x - b e_y and ez_y = conj(b) e_x + a e_y
  logic valid_s1;
  logic valid_s2;
  rot_t [POLS-1:0][GRAD_LANES-1:0] rot_s0;
  rot_t [POLS-1:0][GRAD_LANES-1:0] rot_s1;
  lth_eq_smp_t [POLS-1:0][SPAN-1:0] smp_s1;
  lth_eq_smp_t [POLS-1:0][SPAN-1:0] smp_s2;
  lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] ez_s2;

  always_comb begin
    for (int n = 0; n < GRAD_LANES; n++) begin
      lth_eq_jval_t a;
      lth_eq_jval_t b;
      lth_eq_err_t  ex;
      lth_eq_err_t  ey;

      a = tracker_adapt_j.a;
      b = tracker_adapt_j.b;
      ex = tracker_adapt_err[0][n];
      ey = tracker_adapt_err[1][n];
      rot_s0[0][n].re = ROT_W'(mul(a.re, ex.re)) + ROT_W'(mul(a.im, ex.im)) -
          ROT_W'(mul(b.re, ey.re)) + ROT_W'(mul(b.im, ey.im));
      rot_s0[0][n].im = ROT_W'(mul(a.re, ex.im)) - ROT_W'(mul(a.im, ex.re)) -
          ROT_W'(mul(b.re, ey.im)) - ROT_W'(mul(b.im, ey.re));
      rot_s0[1][n].re = ROT_W'(mul(b.re, ex.re)) + ROT_W'(mul(b.im, ex.im)) +
          ROT_W'(mul(a.re, ey.re)) - ROT_W'(mul(a.im, ey.im));
      rot_s0[1][n].im = ROT_W'(mul(b.re, ex.im)) - ROT_W'(mul(b.im, ex.re)) +
          ROT_W'(mul(a.re, ey.im)) + ROT_W'(mul(a.im, ey.re));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= tracker_adapt_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tracker_adapt_valid) begin
      rot_s1 <= rot_s0;
      smp_s1 <= ingress_adapt_smp;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      smp_s2 <= smp_s1;
      for (int pol = 0; pol < POLS; pol++) begin
        for (int n = 0; n < GRAD_LANES; n++) begin
          ez_s2[pol][n].re <= round_error(rot_s1[pol][n].re);
          ez_s2[pol][n].im <= round_error(rot_s1[pol][n].im);
        end
      end
    end
  end

  // Correlation accumulators
  lth_eq_step_t [FILTERS-1:0][TAPS-1:0] step_s5;

  lth_eq_adapt_acc #(
      .LANES(LANES)
  ) u_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_s2(valid_s2),
      .in_ez_s2   (ez_s2),
      .in_smp_s2  (smp_s2),
      .in_take_s4 (end_s4.valid),
      .in_mu_h_s4 (end_s4.mu_h),
      .out_step_s5(step_s5)
  );

  // Tap update, initialization and window
  taps_t taps_q;
  taps_t taps_next;
  taps_t load_q;
  logic  time_sat_s5;

  always_comb begin
    time_sat_s5 = 1'b0;
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int t = 0; t < TAPS; t++) begin
        logic signed [UPDATE_W-1:0] diff_re;
        logic signed [UPDATE_W-1:0] diff_im;
        logic clamped;

        diff_re = UPDATE_W'(taps_q[filter][t].re) - UPDATE_W'(step_s5[filter][t].re);
        diff_im = UPDATE_W'(taps_q[filter][t].im) - UPDATE_W'(step_s5[filter][t].im);
        clamped = diff_re > TAP_HIGH || diff_re < TAP_LOW || diff_im > TAP_HIGH || diff_im < TAP_LOW;
        if (end_s5.adapt_h) begin
          if (clamped && in_window(t, end_s5.ntaps)) begin
            time_sat_s5 = 1'b1;
          end
          diff_re = (diff_re > TAP_HIGH) ? TAP_HIGH : (diff_re < TAP_LOW) ? TAP_LOW : diff_re;
          diff_im = (diff_im > TAP_HIGH) ? TAP_HIGH : (diff_im < TAP_LOW) ? TAP_LOW : diff_im;
          taps_next[filter][t].re = HT_W'(diff_re);
          taps_next[filter][t].im = HT_W'(diff_im);
        end else begin
          taps_next[filter][t] = taps_q[filter][t];
        end
        if (!in_window(t, end_s5.ntaps)) begin
          taps_next[filter][t] = '0;
        end
      end
    end
  end

  // An initialization takes the load set in the cycle its period end arrives,
  // as the pending flag clears, so a load-set write made after the flag has
  // cleared cannot reach it.
  taps_t init_taps;
  logic  init_take_s0;

  assign init_take_s0 = period_end_s0 & init_s0;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int t = 0; t < TAPS; t++) begin
        init_taps[filter][t] = in_window(t, cfg_s0.ntaps) ? load_q[filter][t] : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= identity();
    end else if (init_take_s0) begin
      taps_q <= init_taps;
    end else if (end_s5.valid && !end_s5.init) begin
      taps_q <= taps_next;
    end
  end

  // Load set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= identity();
    end else if (regs_adapt_load_write) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int t = 0; t < TAPS; t++) begin
          if (regs_adapt_load_filter == 2'(filter) && regs_adapt_load_index == TAP_INDEX_W'(t))
          begin
            if (regs_adapt_load_imag) begin
              load_q[filter][t].im <= regs_adapt_load_value;
            end else begin
              load_q[filter][t].re <= regs_adapt_load_value;
            end
          end
        end
      end
    end
  end

  // Readback
  always_comb begin
    adapt_regs_tap = '0;
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int t = 0; t < TAPS; t++) begin
        if (regs_adapt_tap_filter == 2'(filter) && regs_adapt_tap_index == TAP_INDEX_W'(t)) begin
          adapt_regs_tap = regs_adapt_tap_set ? load_q[filter][t] : taps_q[filter][t];
        end
      end
    end
  end

  // Pulses to the registers and the transform start, with the new taps
  logic update_s6;
  logic time_sat_s6;
  logic start_s6;
  logic [BEAT_W-1:0] swap_beat_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s6   <= 1'b0;
      time_sat_s6 <= 1'b0;
      start_s6    <= 1'b0;
    end else begin
      update_s6   <= end_s5.valid & ~end_s5.init & end_s5.adapt_h;
      time_sat_s6 <= end_s5.valid & ~end_s5.init & end_s5.adapt_h & time_sat_s5;
      start_s6    <= end_s5.valid & (end_s5.init | end_s5.adapt_h);
    end
  end

  always_ff @(posedge clk) begin
    if (end_s5.valid) begin
      swap_beat_s6 <= end_s5.beat + SWAP_DELAY;
    end
  end

  // Tap transform into the idle bank
  /* verilator lint_off UNUSEDSIGNAL */  // for the checker
  logic dft_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dft_sat;

  lth_eq_adapt_dft #(
      .LANES(LANES)
  ) u_dft (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_start     (start_s6),
      .in_swap_beat (swap_beat_s6),
      .in_taps      (taps_q),
      .out_busy     (dft_busy),
      .out_write    (adapt_filter_write),
      .out_bin      (adapt_filter_write_bin),
      .out_taps     (adapt_filter_write_taps),
      .out_sat      (dft_sat),
      .out_swap     (adapt_filter_swap),
      .out_swap_beat(adapt_filter_swap_beat)
  );

  // Status
  assign adapt_regs_update = update_s6;
  assign adapt_regs_tap_sat = time_sat_s6 | dft_sat;
  assign adapt_regs_init_pending = init_wait_q;

endmodule
