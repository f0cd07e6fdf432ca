// Formal harness: the stage-1 weight and window copies against the configuration of each beat
module stage1_copy_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic mark,
    input lth_cfg_t new_cfg,
    input lth_sym_t [POLS-1:0][LANES-1:0] sym,
    input logic nco_valid,
    input lth_nco_t nco,
    input logic pick
);

  localparam int T_WEIGHT = 8;
  localparam int T_TERM = 11;
  localparam int HALF_W = N1_W - 1;
  localparam int GROUP_LANES = (LANES < 8) ? LANES : 8;
  localparam int GROUPS = LANES / GROUP_LANES;
  localparam int N1_LIMIT = (2 * LANES - 1 < N1_MAX) ? 2 * LANES - 1 : N1_MAX;
  localparam int N1_RESET = (N1_LIMIT < 17) ? N1_LIMIT : 17;

  typedef struct packed {
    logic [2:0] rshift;
    logic [WEIGHTS-1:0][WEIGHT_W-1:0] weights;
    logic [N1_W-1:0] n1;
    logic joint;
  } fields_t;

  function automatic fields_t fields_of(lth_cfg_t cfg);
    return '{rshift: cfg.rshift, weights: cfg.weights, n1: cfg.n1, joint: cfg.joint};
  endfunction

  // h1 = (N1 - 1) / 2 of the specification
  function automatic logic [HALF_W-1:0] half_of(logic [N1_W-1:0] n1);
    return HALF_W'((n1 - 1) >> 1);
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

  // Beats and marks from cycle 1 on
  logic marked;
  logic [T_TERM:2] beat_at;
  logic [T_TERM:2] mark_at;

  assign marked = valid && mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_at <= '0;
      mark_at <= '0;
    end else begin
      beat_at <= {beat_at[T_TERM-1:2], valid};
      mark_at <= {mark_at[T_TERM-1:2], marked};
    end
  end

  // The active configuration changes only in cycle 1 of a marked beat, to a
  // legal value, and a commit waits for the previous marked beat to leave
  lth_cfg_t cfg;
  lth_cfg_t held_cfg;

  assign cfg = marked ? new_cfg : held_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_cfg <= CFG_RESET;
      held_cfg.n1 <= N1_W'(N1_RESET);
    end else begin
      held_cfg <= cfg;
    end
  end

  always_comb begin
    assume (!mark || valid);
    if (mark) begin
      assume (new_cfg.n1[0] && new_cfg.n1 <= N1_W'(N1_LIMIT));
    end
    if (mark_at != '0) begin
      assume (!marked);
    end
  end

  // Device under test
  logic theta1_valid;
  logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] theta1;

  lth_stage1 #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(cfg),
      .ingress_stage1_valid_s1(valid),
      .ingress_stage1_mark_s1(mark),
      .ingress_stage1_sym_s1(sym),
      .tracker_stage1_valid_s2(nco_valid),
      .tracker_stage1_nco_s2(nco),
      .stage1_unwrap_valid_s23(theta1_valid),
      .stage1_unwrap_theta1_s23(theta1)
  );

  // One beat, picked by the solver, with the configuration it entered under
  logic following;
  logic [3:0] cycle;
  fields_t followed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      following <= 1'b0;
      cycle <= '0;
    end else if (!following) begin
      if (valid && pick) begin
        following <= 1'b1;
        cycle <= 4'd2;
      end
    end else if (cycle != 4'd15) begin
      cycle <= cycle + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!following && valid && pick) begin
      followed <= fields_of(cfg);
    end
  end

  // Copies one cycle back
  logic [GROUPS-1:0][2:0] past_rshift;
  logic [GROUPS-1:0][WEIGHTS-1:0][WEIGHT_W-1:0] past_weights;
  logic [HALF_W-1:0] past_half;
  logic past_joint;

  for (genvar g = 0; g < GROUPS; g++) begin : g_past
    always_ff @(posedge clk) begin
      past_rshift[g]  <= dut.weight_cfg_q[g].rshift;
      past_weights[g] <= dut.weight_cfg_q[g].weights;
    end
  end

  always_ff @(posedge clk) begin
    past_half  <= dut.window_cfg_q.half;
    past_joint <= dut.window_cfg_q.joint;
  end

  logic started_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_twice <= 1'b0;
    end else begin
      started_twice <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n && following && cycle == 4'(T_TERM)) begin
      assert (dut.window_cfg_q.half == half_of(followed.n1));
      assert (dut.window_cfg_q.joint == followed.joint);
    end
    if (started_twice && rst_n && !(beat_at[T_TERM] && mark_at[T_TERM])) begin
      assert (dut.window_cfg_q.half == past_half && dut.window_cfg_q.joint == past_joint);
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_weight_check
    always_comb begin
      if (started && rst_n && following && cycle == 4'(T_WEIGHT)) begin
        assert (dut.weight_cfg_q[g].rshift == followed.rshift);
        assert (dut.weight_cfg_q[g].weights == followed.weights);
      end
      if (started_twice && rst_n && !mark_at[T_WEIGHT]) begin
        assert (dut.weight_cfg_q[g].rshift == past_rshift[g]);
        assert (dut.weight_cfg_q[g].weights == past_weights[g]);
      end

      // Lemma: with no marked beat before its load, the copy holds the last configuration
      if (started && rst_n && mark_at[T_WEIGHT-1:2] == '0) begin
        assert (dut.weight_cfg_q[g].rshift == held_cfg.rshift);
        assert (dut.weight_cfg_q[g].weights == held_cfg.weights);
      end
    end
  end

  always_comb begin
    if (started && rst_n && mark_at[T_TERM-1:2] == '0) begin
      assert (dut.window_cfg_q.half == half_of(held_cfg.n1));
      assert (dut.window_cfg_q.joint == held_cfg.joint);
    end
  end

  // Reachability: a beat just ahead of a marked beat keeps the old weights
  always_comb begin
    if (started && rst_n) begin
      cover (following && cycle == 4'(T_WEIGHT) && mark_at[T_WEIGHT-1] &&
             followed.weights != held_cfg.weights);
    end
  end

endmodule
