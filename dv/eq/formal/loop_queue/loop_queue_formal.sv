// Formal harness: the step of beat k, pushed by lth_eq_tracker_loop, is the one
// that forms J of beat k + D_J
module loop_queue_formal
  import lth_eq_pkg::*;
  import lth_eq_tracker_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             in_valid,
    input logic                                             in_mark,
    input lth_eq_cfg_t                                      in_cfg,
    input logic         [PHASE_LANES-1:0][PHASE_TERM_W-1:0] lane_phase,
    input lth_eq_grad_t [      LANES-1:0]                   lane_grad,
    input logic                                             pick
);

  localparam int S_PUSH = s_push(LANES);
  localparam int PRELOAD = D_J - 1;
  localparam int COUNT_W = $clog2(D_J + 1);
  localparam int PTR_W = $clog2(D_J);

  localparam logic signed [J_W-1:0] J_HIGH = J_W'((1 << (J_W - 1)) - 1);
  localparam logic signed [J_W-1:0] J_LOW = -J_W'(1 << (J_W - 1));

  // sat(J + step, 18) on each component
  function automatic logic signed [J_W-1:0] add_part(logic signed [J_W-1:0] value,
                                                     logic signed [J_W-1:0] step);
    logic signed [J_W:0] sum;

    sum = (J_W + 1)'(value) + (J_W + 1)'(step);
    if (sum > (J_W + 1)'(J_HIGH)) begin
      return J_HIGH;
    end else if (sum < (J_W + 1)'(J_LOW)) begin
      return J_LOW;
    end
    return J_W'(sum);
  endfunction

  function automatic lth_eq_j_t add_step(lth_eq_j_t value, lth_eq_j_t step);
    lth_eq_j_t result;

    result.a.re = add_part(value.a.re, step.a.re);
    result.a.im = add_part(value.a.im, step.a.im);
    result.b.re = add_part(value.b.re, step.b.re);
    result.b.im = add_part(value.b.im, step.b.im);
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

  // Beat valid by stage, as the tracker builds it
  logic [S_PUSH:1] valid_history;
  logic [S_GRAD:0] beat_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[S_PUSH-1:1], in_valid};
    end
  end

  assign beat_valid = {valid_history[S_GRAD:1], in_valid};

  lth_eq_j_t lane_j;
  lth_eq_j_t regs_j;
  logic      regs_j_sat;
  lth_eq_j_t adapt_j;

  lth_eq_tracker_loop #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_cfg            (in_cfg),
      .beat_valid        (beat_valid),
      .in_mark           (in_mark),
      .lane_loop_phase_s5(lane_phase),
      .lane_loop_grad_s7 (lane_grad),
      .loop_lane_j_s0    (lane_j),
      .loop_regs_j       (regs_j),
      .loop_regs_j_sat_s3(regs_j_sat),
      .loop_adapt_j_s7   (adapt_j)
  );

  // Beats since reset, up to the preload
  logic [COUNT_W-1:0] beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats <= '0;
    end else if (in_valid && beats != COUNT_W'(PRELOAD)) begin
      beats <= beats + 1'b1;
    end
  end

  // Followed beat k, picked by the solver as it enters. Its step is the one
  // pushed S_PUSH cycles later, and beat k + D_J - 1, found with D_J - 2 beats
  // behind k, adds it into J for beat k + D_J.
  logic picked;
  logic [S_PUSH:1] followed_history;
  logic recorded;
  logic consumed;
  lth_eq_j_t followed_step;
  logic [PTR_W-1:0] followed_slot;
  logic [COUNT_W-1:0] behind;
  logic followed_pop;

  assign followed_pop = in_valid && recorded && !consumed && behind == COUNT_W'(D_J - 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked <= 1'b0;
      followed_history <= '0;
      recorded <= 1'b0;
      consumed <= 1'b0;
      behind <= '0;
    end else begin
      followed_history <= {followed_history[S_PUSH-1:1], in_valid && pick && !picked};
      if (in_valid && pick) begin
        picked <= 1'b1;
      end
      if (picked && in_valid && behind != COUNT_W'(D_J)) begin
        behind <= behind + 1'b1;
      end
      if (followed_history[S_PUSH]) begin
        recorded <= 1'b1;
      end
      if (followed_pop) begin
        consumed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (followed_history[S_PUSH]) begin
      followed_step <= dut.step_push;
      followed_slot <= dut.queue_write_ptr;
    end
  end

  // Expected J of the next beat: a zero step for the first D_J - 1 beats,
  // the followed step for beat k + D_J
  logic check_next;
  lth_eq_j_t expected_j;
  lth_eq_j_t past_j;
  logic past_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_next <= 1'b0;
      past_pop <= 1'b0;
    end else begin
      check_next <= in_valid && (beats != COUNT_W'(PRELOAD) || followed_pop);
      past_pop <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    past_j <= lane_j;
    if (in_valid) begin
      expected_j <= add_step(lane_j, (beats != COUNT_W'(PRELOAD)) ? '0 : followed_step);
    end
  end

  // Properties
  logic started_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_twice <= 1'b0;
    end else begin
      started_twice <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (dut.queue_push == valid_history[S_PUSH]);
      if (followed_history[S_PUSH]) begin
        assert (!consumed);
      end
      if (picked && in_valid && behind == COUNT_W'(D_J - 2)) begin
        assert (recorded && !consumed);
      end
      if (started_twice && check_next) begin
        assert (lane_j == expected_j);
      end
      if (started_twice && !past_pop) begin
        assert (lane_j == past_j);
      end
    end
  end

  // Lemmas for the induction: pipeline valids, queue fill and the slot of
  // the followed step
  logic [COUNT_W-1:0] in_flight;
  logic [PTR_W-1:0] ahead;

  logic [S_PUSH:1][COUNT_W-1:0] younger;

  always_comb begin
    in_flight = '0;
    for (int stage = 1; stage <= S_PUSH; stage++) begin
      younger[stage] = in_flight;
      in_flight = in_flight + COUNT_W'(valid_history[stage]);
    end
  end

  assign ahead = dut.queue_zeros + (followed_slot - dut.queue_read_ptr);

  always_comb begin
    if (started && rst_n) begin
      assert (dut.rate_valid == valid_history[S_PUSH-1]);
      assert (dut.step_valid == valid_history[S_PUSH]);
      assert (dut.u_grad_tree.out_valid == valid_history[S_PUSH-2]);
      assert (COUNT_W'(dut.queue_zeros) + COUNT_W'(PTR_W'(dut.queue_write_ptr - dut.queue_read_ptr))
              + in_flight == COUNT_W'(PRELOAD));
      if (dut.queue_zeros != '0) begin
        assert (dut.queue_read_ptr == '0);
        assert (COUNT_W'(dut.queue_zeros) == COUNT_W'(PRELOAD) - beats);
      end else begin
        assert (beats == COUNT_W'(PRELOAD));
      end
      if (!picked) begin
        assert (followed_history == '0 && behind == '0 && !recorded);
      end
      if (picked && !recorded) begin
        assert (behind <= COUNT_W'(S_PUSH));
        assert ($countones(followed_history) == 1);
      end
      for (int stage = 1; stage <= S_PUSH; stage++) begin
        if (followed_history[stage]) begin
          assert (valid_history[stage] && behind == younger[stage]);
        end
      end
      if (recorded) begin
        assert (followed_history == '0);
      end
      if (consumed) begin
        assert (recorded && behind >= COUNT_W'(D_J - 1) && behind <= COUNT_W'(D_J));
      end
      if (recorded && !consumed) begin
        assert (behind <= COUNT_W'(D_J - 2));
        assert (COUNT_W'(PTR_W'(dut.queue_write_ptr - followed_slot - 1'b1)) + in_flight == behind);
        assert (ahead == PTR_W'(D_J - 2 - behind));
        assert (dut.queue_mem[followed_slot] == followed_step);
      end
    end
  end

  // Reachability: the followed step is added in after a gap
  always_comb begin
    if (started && rst_n) begin
      cover (followed_pop && !past_pop);
    end
  end

endmodule
