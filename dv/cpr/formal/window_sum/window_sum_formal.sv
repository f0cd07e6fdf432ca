// Formal harness: lth_window_sum against a direct centred sum over the stream.
// Our reference keeps the beats in its own valid pipeline and, when a beat
// reaches cycle 3, sums the window of the beat before it straight from the
// terms of the last three beats.
module window_sum_formal #(
    parameter int LANES  = 4,
    parameter int TERM_W = 3,
    parameter int SUM_W  = 5,
    parameter int HALF_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic signed [LANES-1:0][TERM_W-1:0] term,
    input logic [HALF_W-1:0] half
);

  localparam int LATENCY = 4;
  localparam int SHIFT_W = $clog2(LANES);

  typedef logic [SUM_W-1:0] word_t;
  typedef logic signed [LANES-1:0][TERM_W-1:0] beat_t;

  logic dut_valid;
  logic signed [LANES-1:0][SUM_W-1:0] dut_sum;

  lth_window_sum #(
      .LANES (LANES),
      .TERM_W(TERM_W),
      .SUM_W (SUM_W),
      .HALF_W(HALF_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid),
      .in_term(term),
      .in_half(half),
      .out_valid(dut_valid),
      .out_sum(dut_sum)
  );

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

  // h never exceeds LANES-1
  always_comb begin
    if (valid) begin
      assume (half <= HALF_W'(LANES - 1));
    end
  end

  // Release timing: the window of beat k-1 leaves 4 cycles after beat k
  logic seen;
  logic [LATENCY-1:0] release_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
      release_pipe <= '0;
    end else begin
      if (valid) begin
        seen <= 1'b1;
      end
      release_pipe <= {release_pipe[LATENCY-2:0], valid && seen};
    end
  end

  // Beat pipeline of the reference
  logic [2:0] stage_valid;
  logic [3:1] stage_loaded;
  logic loaded_behind;
  beat_t [3:1] stage_term;
  logic [3:1][HALF_W-1:0] stage_half;
  beat_t term_behind;
  beat_t term_behind_twice;
  logic [HALF_W-1:0] half_behind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_loaded <= '0;
      loaded_behind <= 1'b0;
      term_behind <= '0;
      term_behind_twice <= '0;
      half_behind <= '0;
    end else begin
      stage_valid <= {stage_valid[1:0], valid};
      if (valid) begin
        stage_loaded[1] <= 1'b1;
      end
      if (stage_valid[0]) begin
        stage_loaded[2] <= 1'b1;
      end
      if (stage_valid[1]) begin
        stage_loaded[3] <= 1'b1;
      end
      if (stage_valid[2]) begin
        loaded_behind <= 1'b1;
        term_behind <= stage_term[3];
        term_behind_twice <= term_behind;
        half_behind <= stage_half[3];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      stage_term[1] <= term;
      stage_half[1] <= half;
    end
    if (stage_valid[0]) begin
      stage_term[2] <= stage_term[1];
      stage_half[2] <= stage_half[1];
    end
    if (stage_valid[1]) begin
      stage_term[3] <= stage_term[2];
      stage_half[3] <= stage_half[2];
    end
  end

  // Direct centred sum of the beat behind the one at cycle 3
  word_t [LANES-1:0] window;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window[lane] = '0;
      for (int offset = -(LANES - 1); offset <= LANES - 1; offset++) begin
        int position;
        logic signed [TERM_W-1:0] value;
        position = lane + offset;
        if (position < 0) begin
          value = term_behind_twice[position+LANES];
        end else if (position < LANES) begin
          value = term_behind[position];
        end else begin
          value = stage_term[3][position-LANES];
        end
        if (offset <= int'(half_behind) && -offset <= int'(half_behind)) begin
          window[lane] = window[lane] + SUM_W'(value);
        end
      end
    end
  end

  logic expect_loaded;
  word_t [LANES-1:0] expect_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_loaded <= 1'b0;
    end else if (stage_valid[2]) begin
      expect_loaded <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      expect_sum <= window;
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (dut_valid == release_pipe[LATENCY-1]);
      assert (!dut_valid || expect_loaded);
      if (dut_valid) begin
        assert (dut_sum == expect_sum);
      end
    end
  end

  // Induction lemmas: every register of the window sum against the beats of
  // the reference pipeline. Sums are modulo 2**SUM_W, and the running base
  // cancels out of every difference.
  function automatic word_t prefix(beat_t beat, int lane);
    prefix = '0;
    for (int i = 0; i <= lane; i++) begin
      prefix = prefix + SUM_W'(beat[i]);
    end
  endfunction

  function automatic word_t suffix(beat_t beat, int lane);
    suffix = '0;
    for (int i = lane + 1; i < LANES; i++) begin
      suffix = suffix + SUM_W'(beat[i]);
    end
  endfunction

  logic [SHIFT_W-1:0] lower_behind;

  assign lower_behind = SHIFT_W'(LANES - 1) - SHIFT_W'(half_behind);

  always_comb begin
    if (started && rst_n) begin
      assert (dut.valid_q[0] == stage_valid);
      assert (dut.primed == loaded_behind);
      assert (dut.release_q == release_pipe[LATENCY-1]);
      assert (half_behind <= HALF_W'(LANES - 1));
      assert (!loaded_behind || stage_loaded[3]);
      assert (!stage_valid[0] || stage_loaded[1]);
      assert (!stage_valid[1] || stage_loaded[2]);
      assert (!stage_valid[2] || stage_loaded[3]);
      assert (!stage_loaded[2] || stage_loaded[1]);
      assert (!stage_loaded[3] || stage_loaded[2]);
      assert (seen == stage_loaded[1]);
      assert (!stage_loaded[1] || stage_loaded[2] || stage_valid[0]);
      assert (!stage_loaded[2] || stage_loaded[3] || stage_valid[1]);
      assert (!stage_loaded[3] || loaded_behind || stage_valid[2]);
      assert (release_pipe[0] == (stage_valid[0] && stage_loaded[2]));
      assert (release_pipe[1] == (stage_valid[1] && stage_loaded[3]));
      assert (release_pipe[2] == (stage_valid[2] && loaded_behind));
      assert (expect_loaded == loaded_behind);
      if (stage_loaded[1]) begin
        assert (dut.half_q1 == SHIFT_W'(stage_half[1]));
        assert (stage_half[1] <= HALF_W'(LANES - 1));
      end
      if (stage_loaded[2]) begin
        assert (dut.half_q2 == SHIFT_W'(stage_half[2]));
        assert (stage_half[2] <= HALF_W'(LANES - 1));
      end
      if (stage_loaded[3]) begin
        assert (dut.half_q3 == SHIFT_W'(stage_half[3]));
        assert (stage_half[3] <= HALF_W'(LANES - 1));
        assert (dut.base_q[0] == dut.cumulative_q3[LANES-1]);
      end else begin
        assert (dut.base_q[0] == '0);
        assert (dut.behind_q[LANES-1] == '0);
      end
      if (loaded_behind) begin
        assert (dut.upper_select_q == {half_behind[1], half_behind[0], half_behind[0]});
        assert (dut.lower_select_q == {lower_behind[1], lower_behind[0], lower_behind[0]});
      end else begin
        assert (dut.upper_select_q == '0);
        assert (dut.lower_select_q == '0);
        assert (half_behind == '0);
        assert (term_behind == '0 && term_behind_twice == '0);
        for (int lane = 0; lane < LANES; lane++) begin
          assert (dut.behind_q[lane] == '0 && dut.behind_twice_q[lane] == '0);
        end
      end
      if (expect_loaded) begin
        assert (dut.out_sum == expect_sum);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (stage_loaded[1]) begin
          assert (dut.prefix_q1[lane].sum + dut.prefix_q1[lane].carry ==
              prefix(stage_term[1], lane));
        end
        if (stage_loaded[2]) begin
          assert (dut.prefix_q2[lane].sum + dut.prefix_q2[lane].carry ==
              prefix(stage_term[2], lane));
        end
        if (stage_loaded[3]) begin
          assert (dut.cumulative_q3[LANES-1] - dut.cumulative_q3[lane] ==
              suffix(stage_term[3], lane));
          if (!stage_valid[2]) begin
            assert (dut.behind_q[lane] == dut.cumulative_q3[lane]);
          end else begin
            assert (dut.cumulative_q3[lane] - dut.behind_q[LANES-1] == prefix(stage_term[3], lane));
          end
        end
        assert (dut.behind_q[LANES-1] - dut.behind_q[lane] == suffix(term_behind, lane));
        assert (dut.behind_q[lane] - dut.behind_twice_q[LANES-1] == prefix(term_behind, lane));
        assert (dut.behind_twice_q[LANES-1] - dut.behind_twice_q[lane] ==
            suffix(term_behind_twice, lane));
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n && dut_valid) begin
      cover (expect_sum[0] == word_t'(7) && half_behind == HALF_W'(LANES - 1));
    end
  end

endmodule
