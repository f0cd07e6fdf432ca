// Formal harness: the tap engine and the filter meet at the idle bank. Every
// beat reads the taps of the last transform whose swap beat it has reached,
// and a transform takes effect exactly at beat b + U, b being the last beat of
// its period. The engine's tap values are cut to free values, so the proof
// follows any data. A beat's products read the active bank one cycle after
// the beat enters, because the bins register the beat and the exchange.
module bank_swap_formal
  import lth_eq_pkg::*;
#(
    parameter int LANES = 4,
    localparam int N = points(LANES),
    localparam int BIN_W = $clog2(N),
    localparam int SPAN = grad_span(LANES)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   in_valid,
    input logic                                   in_mark,
    input lth_eq_cfg_t                            cfg,
    input logic                                   load_write,
    input logic        [                     1:0] load_filter,
    input logic        [       TAP_INDEX_W-1:0]   load_index,
    input logic                                   load_imag,
    input logic signed [              HT_W-1:0]   load_value,
    input logic        [BIN_W-2:0]                pick_pair,
    input logic                                   pick_half,
    input logic        [                     1:0] pick_filter
);

  localparam int U = swap_delay(LANES);
  localparam int ENGINE_DELAY = t_error(LANES) - t_filter_in(LANES);
  localparam int CENTRE = centre(LANES);
  localparam int COUNT_W = $clog2(ENGINE_DELAY + 1);

  // TW(m) from the specification, halves away from zero
  function automatic logic signed [HF_W-1:0] round_away(real value);
    return (value < 0.0) ? -HF_W'($rtoi(-value + 0.5)) : HF_W'($rtoi(value + 0.5));
  endfunction

  function automatic lth_eq_ftap_t [N-1:0] twiddle_table();
    lth_eq_ftap_t [N-1:0] result;

    for (int m = 0; m < N; m++) begin
      real angle;

      angle = 2.0 * 3.14159265358979323846 * real'(m) / real'(N);
      result[m].re = round_away(65536.0 * $cos(angle));
      result[m].im = round_away(-65536.0 * $sin(angle));
    end
    return result;
  endfunction

  localparam lth_eq_ftap_t [N-1:0] TW = twiddle_table();

  function automatic logic [BIN_W-1:0] bit_reverse(logic [BIN_W-1:0] value);
    logic [BIN_W-1:0] result;

    for (int b = 0; b < BIN_W; b++) begin
      result[b] = value[BIN_W-1-b];
    end
    return result;
  endfunction

  // Start in reset
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The followed tap: one filter of one bin, held for the whole run
  logic [BIN_W-2:0] pair;
  logic half;
  logic [1:0] filter;

  always_ff @(posedge clk) begin
    pair   <= pair;
    half   <= half;
    filter <= filter;
  end

  always_comb begin
    assume (pick_pair == pair && pick_half == half && pick_filter == filter);
  end

  // Bin k sits at forward position bitrev(k), so pair i holds bins
  // bitrev(2i) and bitrev(2i) + N/2
  logic [BIN_W-1:0] bin;
  lth_eq_ftap_t identity_tap;

  assign bin = bit_reverse({pair, 1'b0}) + (half ? BIN_W'(N / 2) : '0);
  assign identity_tap = (filter == 2'd0 || filter == 2'd3) ?
      TW[BIN_W'(CENTRE)*bin] : '0;

  // Beats reach the engine ENGINE_DELAY cycles after the filter, and a
  // committed UPDATE_PERIOD is legal
  logic [ENGINE_DELAY:1] valid_history;
  logic [ENGINE_DELAY:1] mark_history;
  logic engine_valid;
  logic engine_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history  <= '0;
    end else begin
      valid_history <= {valid_history[ENGINE_DELAY-1:1], in_valid};
      mark_history  <= {mark_history[ENGINE_DELAY-1:1], in_valid & in_mark};
    end
  end

  assign engine_valid = valid_history[ENGINE_DELAY];
  assign engine_mark  = mark_history[ENGINE_DELAY];

  always_comb begin
    if (engine_mark) begin
      assume (cfg.period >= PERIOD_W'(U));
    end
  end

  // Engine and filter
  lth_eq_ttap_t engine_tap;
  logic filter_write;
  logic [BIN_W-1:0] filter_write_bin;
  lth_eq_ftap_t [FILTERS-1:0] filter_write_taps;
  logic filter_swap;
  logic [BEAT_W-1:0] filter_swap_beat;
  logic init_pending;
  logic update;
  logic tap_sat;
  logic out_valid;
  logic out_mark;
  lth_eq_cplx_t [POLS-1:0][N/2-1:0] out_bins;

  lth_eq_adapt #(
      .LANES(LANES)
  ) u_adapt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (cfg),
      .tracker_adapt_valid    (engine_valid),
      .tracker_adapt_mark     (engine_mark),
      .tracker_adapt_err      ('0),
      .tracker_adapt_j        ('0),
      .ingress_adapt_valid    (engine_valid),
      .ingress_adapt_smp      ('0),
      .regs_adapt_load_write  (load_write),
      .regs_adapt_load_filter (load_filter),
      .regs_adapt_load_index  (load_index),
      .regs_adapt_load_imag   (load_imag),
      .regs_adapt_load_value  (load_value),
      .regs_adapt_tap_set     (1'b0),
      .regs_adapt_tap_filter  (2'd0),
      .regs_adapt_tap_index   ('0),
      .adapt_regs_tap         (engine_tap),
      .adapt_filter_write     (filter_write),
      .adapt_filter_write_bin (filter_write_bin),
      .adapt_filter_write_taps(filter_write_taps),
      .adapt_filter_swap      (filter_swap),
      .adapt_filter_swap_beat (filter_swap_beat),
      .adapt_regs_init_pending(init_pending),
      .adapt_regs_update      (update),
      .adapt_regs_tap_sat     (tap_sat)
  );

  lth_eq_filter #(
      .LANES(LANES)
  ) u_filter (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_valid               (in_valid),
      .in_mark                (in_mark),
      .in_bins                ('0),
      .adapt_filter_write     (filter_write),
      .adapt_filter_write_bin (filter_write_bin),
      .adapt_filter_write_taps(filter_write_taps),
      .adapt_filter_swap      (filter_swap),
      .adapt_filter_swap_beat (filter_swap_beat),
      .out_valid              (out_valid),
      .out_mark               (out_mark),
      .out_bins               (out_bins)
  );

  // Taps in use by the followed pair
  lth_eq_ftap_t [N/2-1:0] pair_active;
  lth_eq_ftap_t [N/2-1:0] pair_idle;

  for (genvar index = 0; index < N / 2; index++) begin : g_pair
    assign pair_active[index] = u_filter.g_pair[index].u_bin.active_q[half][filter];
    assign pair_idle[index] = u_filter.g_pair[index].u_bin.idle_q[half][filter];
  end

  // Period rule of the specification, counted at the engine
  logic [BEAT_W-1:0] engine_beat;
  logic [PERIOD_W-1:0] count;
  logic [PERIOD_W-1:0] period;
  logic adapt_h;
  logic init_wait;
  logic [PERIOD_W-1:0] beat_period;
  logic beat_adapt_h;
  logic beat_init;
  logic period_end;
  logic transform;

  assign beat_period = engine_mark ? cfg.period : period;
  assign beat_adapt_h = engine_mark ? cfg.adapt_h : adapt_h;
  assign beat_init = init_wait || (engine_mark && cfg.init);
  assign period_end = engine_valid && 32'(count) + 1 >= 32'(beat_period);
  assign transform = period_end && (beat_init || beat_adapt_h);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_beat <= '0;
      count <= '0;
      period <= PERIOD_W'(PERIOD_RESET);
      adapt_h <= 1'b0;
      init_wait <= 1'b0;
    end else if (engine_valid) begin
      engine_beat <= engine_beat + 1'b1;
      count <= period_end ? '0 : count + 1'b1;
      period <= beat_period;
      adapt_h <= beat_adapt_h;
      init_wait <= beat_init && !period_end;
    end
  end

  // Expected swap: open from the period end until beat b + U reaches the
  // filter. The transform's value of the followed tap is taken from the write
  // of its bin.
  logic [BEAT_W-1:0] filter_beat;
  logic open;
  logic armed;
  logic written;
  logic [BEAT_W-1:0] swap_beat;
  logic fresh;
  lth_eq_ftap_t current;
  lth_eq_ftap_t next;
  logic switching;
  lth_eq_ftap_t expected;

  assign switching = in_valid && open && filter_beat == swap_beat;
  assign expected = fresh ? identity_tap : current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_beat <= '0;
      open <= 1'b0;
      armed <= 1'b0;
      written <= 1'b0;
      swap_beat <= '0;
      fresh <= 1'b1;
    end else begin
      if (in_valid) begin
        filter_beat <= filter_beat + 1'b1;
      end
      if (transform) begin
        open <= 1'b1;
        armed <= 1'b0;
        written <= 1'b0;
        swap_beat <= engine_beat + BEAT_W'(U);
      end else if (switching) begin
        open <= 1'b0;
        armed <= 1'b0;
        written <= 1'b0;
        fresh <= 1'b0;
      end
      if (filter_swap && !switching) begin
        armed <= 1'b1;
      end
      if (filter_write && filter_write_bin == bin && !switching) begin
        written <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (filter_write && filter_write_bin == bin) begin
      next <= filter_write_taps[filter];
    end
    if (switching) begin
      current <= next;
    end else if (fresh) begin
      current <= identity_tap;
    end
  end

  // The tap each beat must read, checked when its products are formed
  logic read_valid;
  lth_eq_ftap_t read_tap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_tap <= switching ? next : expected;
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      if (read_valid) begin
        assert (u_filter.valid_q[0]);
        assert (pair_active[pair] == read_tap);
      end
      if (switching) begin
        assert (armed && written);
      end
      if (transform) begin
        assert (!open);
      end
      if (filter_write) begin
        assert (open && !armed);
      end
      if (filter_swap) begin
        assert (open && !armed && filter_swap_beat == swap_beat);
      end
    end
  end

  // Lemmas for the induction: beats between filter and engine, the period
  // count, and the transform's progress in cycles since the period end
  localparam int SINCE_W = 6;

  logic [COUNT_W-1:0] in_flight;
  logic [SINCE_W-1:0] since;

  typedef struct packed {
    logic valid;
    logic init;
    logic adapt_h;
    logic [BEAT_W-1:0] beat;
  } period_end_view_t;

  period_end_view_t period_ends[1:5];

  // Swap state of the previous cycle, which the bins' banks follow
  logic bank_open;
  logic bank_armed;
  logic bank_written;
  logic bank_due;
  logic bank_write;
  logic bank_exchange;
  lth_eq_ftap_t bank_next;
  lth_eq_ftap_t bank_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open     <= 1'b0;
      bank_armed    <= 1'b0;
      bank_written  <= 1'b0;
      bank_due      <= 1'b0;
      bank_write    <= 1'b0;
      bank_exchange <= 1'b0;
    end else begin
      bank_open     <= open;
      bank_armed    <= armed;
      bank_written  <= written;
      bank_due      <= u_filter.due_q;
      bank_write    <= filter_write;
      bank_exchange <= u_filter.exchange;
    end
  end

  always_ff @(posedge clk) begin
    bank_next     <= next;
    bank_expected <= expected;
  end

  assign period_ends[1] = '{u_adapt.end_s1.valid, u_adapt.end_s1.init, u_adapt.end_s1.adapt_h, u_adapt.end_s1.beat};
  assign period_ends[2] = '{u_adapt.end_s2.valid, u_adapt.end_s2.init, u_adapt.end_s2.adapt_h, u_adapt.end_s2.beat};
  assign period_ends[3] = '{u_adapt.end_s3.valid, u_adapt.end_s3.init, u_adapt.end_s3.adapt_h, u_adapt.end_s3.beat};
  assign period_ends[4] = '{u_adapt.end_s4.valid, u_adapt.end_s4.init, u_adapt.end_s4.adapt_h, u_adapt.end_s4.beat};
  assign period_ends[5] = '{u_adapt.end_s5.valid, u_adapt.end_s5.init, u_adapt.end_s5.adapt_h, u_adapt.end_s5.beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since <= '1;
    end else if (period_end) begin
      since <= '0;
    end else if (since != '1) begin
      since <= since + 1'b1;
    end
  end

  always_comb begin
    in_flight = '0;
    for (int age = 1; age <= ENGINE_DELAY; age++) begin
      in_flight = in_flight + COUNT_W'(valid_history[age]);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (u_filter.beat_q == filter_beat);
      assert (u_filter.beat_after_q == filter_beat + 1'b1);
      assert (filter_beat - engine_beat == BEAT_W'(in_flight));
      assert (u_adapt.beat_q == engine_beat);
      assert (u_adapt.count_q == count);
      assert (u_adapt.cfg_q.period == period);
      assert (u_adapt.cfg_q.adapt_h == adapt_h);
      assert (u_adapt.init_wait_q == init_wait);
      assert (period >= PERIOD_W'(U));
      if (open) begin
        assert (32'(count) + 32'(in_flight) <= U - 1);
        assert (swap_beat == engine_beat + BEAT_W'(U - 1) - BEAT_W'(count));
      end
      if (since != '1) begin
        assert (32'(count) <= 32'(since));
      end
      for (int stage = 1; stage <= 5; stage++) begin
        assert (period_ends[stage].valid == (since == SINCE_W'(stage - 1)));
        if (period_ends[stage].valid) begin
          assert ((period_ends[stage].init || period_ends[stage].adapt_h) == open);
        end
        if (open && since == SINCE_W'(stage - 1)) begin
          assert (period_ends[stage].beat + BEAT_W'(U) == swap_beat);
        end
      end
      assert (u_adapt.start_s6 == (open && since == SINCE_W'(5)));
      if (open && since >= SINCE_W'(5)) begin
        assert (u_adapt.swap_beat_s6 == swap_beat);
      end
      if (open && since >= SINCE_W'(6)) begin
        assert (u_adapt.u_dft.out_swap_beat == swap_beat);
      end
      assert (u_adapt.u_dft.run_d0 == (open && since >= SINCE_W'(6) && since <= SINCE_W'(21)));
      assert (u_adapt.u_dft.run_d1 == (open && since >= SINCE_W'(7) && since <= SINCE_W'(22)));
      assert (u_adapt.u_dft.run_d2 == (open && since >= SINCE_W'(8) && since <= SINCE_W'(23)));
      assert (u_adapt.u_dft.run_d3 == (open && since >= SINCE_W'(9) && since <= SINCE_W'(24)));
      assert (u_adapt.u_dft.run_d4 == (open && since >= SINCE_W'(10) && since <= SINCE_W'(25)));
      assert (u_adapt.u_dft.out_swap == (open && since == SINCE_W'(26)));
      if (u_adapt.u_dft.run_d0) begin
        assert (u_adapt.u_dft.bin_d0 == BIN_W'(since - SINCE_W'(6)));
      end
      if (u_adapt.u_dft.run_d1) begin
        assert (u_adapt.u_dft.bin_d1 == BIN_W'(since - SINCE_W'(7)));
      end
      if (u_adapt.u_dft.run_d2) begin
        assert (u_adapt.u_dft.bin_d2 == BIN_W'(since - SINCE_W'(8)));
      end
      if (u_adapt.u_dft.run_d3) begin
        assert (u_adapt.u_dft.bin_d3 == BIN_W'(since - SINCE_W'(9)));
      end
      if (u_adapt.u_dft.run_d4) begin
        assert (u_adapt.u_dft.out_bin == BIN_W'(since - SINCE_W'(10)));
      end
      if (open) begin
        assert (written == (since > SINCE_W'(10) + SINCE_W'(bin)));
        assert (armed == (since > SINCE_W'(26)));
      end
      if (!open) begin
        assert (!armed && !u_filter.armed_q && !u_filter.due_q);
      end
      if (armed) begin
        assert (written);
      end
      if (open && !armed) begin
        assert (!u_filter.armed_q && !u_filter.due_q);
      end
      if (open && armed) begin
        assert (u_filter.armed_q && u_filter.swap_beat_q == swap_beat);
        assert (u_filter.due_q == (filter_beat == swap_beat));
      end

      // Writes and exchanges in flight to the bins
      assert (u_filter.write_q == bank_write);
      if (u_filter.write_q && u_filter.write_bin_q == bin) begin
        assert (u_filter.write_taps_q[filter] == next);
      end

      // Banks, one cycle behind the swap state
      assert (pair_active[pair] == (bank_due ? bank_next : bank_expected));
      if (bank_open && bank_armed && !bank_due) begin
        assert (pair_idle[pair] == bank_next);
      end
      if (bank_open && bank_written && !bank_armed) begin
        assert (pair_idle[pair] == bank_next);
      end
    end
  end

  for (genvar index = 0; index < N / 2; index++) begin : g_exchange
    always_comb begin
      if (started && rst_n) begin
        assert (u_filter.g_pair[index].u_bin.exchange == bank_exchange);
      end
    end
  end

  // Reachability: a beat that reads a new bank
  always_comb begin
    if (started && rst_n) begin
      cover (switching && next != current);
    end
  end

endmodule
