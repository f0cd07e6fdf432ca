// Assertions of the stage-1 estimator
module lth_stage1_checker #(
    parameter int LANES  = 128,
    parameter int GROUPS = 16
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the fields stage 1 reads are checked
    input lth_pkg::lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingress_stage1_valid_s1,
    input logic ingress_stage1_mark_s1,
    input logic tracker_stage1_valid_s2,
    input logic stage1_unwrap_valid_s23,
    input logic signed [lth_pkg::POLS-1:0][LANES-1:0][lth_pkg::THETA1_W-1:0] stage1_unwrap_theta1_s23,
    input logic [lth_pkg::POLS-1:0] window_re_valid,
    input logic [lth_pkg::POLS-1:0] window_im_valid,
    input logic joint_valid_s15,
    input logic [GROUPS-1:0][lth_pkg::WEIGHTS*lth_pkg::WEIGHT_W+2:0] weight_copy,
    input logic [lth_pkg::N1_W-2:0] window_half,
    input logic window_joint
);

  import lth_pkg::*;

  localparam int T_WEIGHT = 8;
  localparam int T_TERM = 11;
  localparam int T_WINDOW = 15;
  localparam int HALF_W = N1_W - 1;

  logic seen;
  logic valid_s2;
  logic [T_S1_OUT:T_IN+1] release_history;
  logic [T_TERM:T_IN+1] front_valid;
  logic [T_TERM:T_IN+1] front_mark;
  logic marked_inside;

  // Beats and marks counted from the stage input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen            <= 1'b0;
      valid_s2        <= 1'b0;
      release_history <= '0;
      front_valid     <= '0;
      front_mark      <= '0;
    end else begin
      if (ingress_stage1_valid_s1) begin
        seen <= 1'b1;
      end
      valid_s2 <= ingress_stage1_valid_s1;
      release_history <= {release_history[T_S1_OUT-1:T_IN+1], ingress_stage1_valid_s1 & seen};
      front_valid <= {front_valid[T_TERM-1:T_IN+1], ingress_stage1_valid_s1};
      front_mark <= {front_mark[T_TERM-1:T_IN+1], ingress_stage1_valid_s1 & ingress_stage1_mark_s1};
    end
  end

  // The configuration fields are read while the marked beat crosses cycles 2 to 11
  assign marked_inside = |(front_valid & front_mark);

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_nco_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_stage1_valid_s2 == valid_s2);

  a_theta1_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_unwrap_valid_s23 == release_history[T_S1_OUT]);

  a_window_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_re_valid == {POLS{release_history[T_WINDOW]}} &&
      window_im_valid == {POLS{release_history[T_WINDOW]}});

  a_joint_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) joint_valid_s15 == release_history[T_WINDOW]);

  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) marked_inside |-> $stable(
      regs_all_cfg.n1
  ) && $stable(
      regs_all_cfg.joint
  ) && $stable(
      regs_all_cfg.rshift
  ) && $stable(
      regs_all_cfg.weights
  ));

  // Copies against the configuration each beat entered under. The package
  // reset N1 of 17 is beyond 2 * LANES - 1 at LANES 4 and 8, and the stage
  // takes it as the longest window, so the expected h1 is capped the same way.
  function automatic logic [HALF_W-1:0] expected_half(logic [N1_W-1:0] n1);
    logic [N1_W-1:0] half;

    half = (n1 - N1_W'(1)) >> 1;
    return (half > N1_W'(LANES - 1)) ? HALF_W'(LANES - 1) : HALF_W'(half);
  endfunction

  localparam int TABLE_W = WEIGHTS * WEIGHT_W;

  for (genvar g = 0; g < GROUPS; g++) begin : g_weight_copy
    logic [2:0] weight_rshift;
    logic [TABLE_W-1:0] weight_table;

    assign weight_rshift = weight_copy[g][TABLE_W+:3];
    assign weight_table  = weight_copy[g][TABLE_W-1:0];

    a_weight_copy :
    assert property (@(posedge clk) disable iff (!rst_n) front_valid[T_WEIGHT] |->
        weight_rshift == $past(
        regs_all_cfg.rshift, T_WEIGHT - 1
    ) && weight_table == $past(
        regs_all_cfg.weights, T_WEIGHT - 1
    ));

    a_weight_copy_at_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(front_valid[T_WEIGHT] && front_mark[T_WEIGHT]) |-> $stable(
        weight_rshift
    ) && $stable(
        weight_table
    ));
  end

  a_window_copy :
  assert property (@(posedge clk) disable iff (!rst_n) front_valid[T_TERM] |->
      window_half == expected_half(
      $past(regs_all_cfg.n1, T_TERM - 1)
  ) && window_joint == $past(
      regs_all_cfg.joint, T_TERM - 1
  ));

  a_window_copy_at_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(front_valid[T_TERM] && front_mark[T_TERM]) |-> $stable(
      window_half
  ) && $stable(
      window_joint
  ));

  a_theta1_known :
  assert property (@(posedge clk) disable iff (!rst_n) stage1_unwrap_valid_s23 |-> !$isunknown(
      stage1_unwrap_theta1_s23
  ));

  a_valid_known :
  assert property (@(posedge clk) !$isunknown(stage1_unwrap_valid_s23));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_stage1 lth_stage1_checker #(
    .LANES (LANES),
    .GROUPS(GROUPS)
) u_stage1_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_all_cfg            (regs_all_cfg),
    .ingress_stage1_valid_s1 (ingress_stage1_valid_s1),
    .ingress_stage1_mark_s1  (ingress_stage1_mark_s1),
    .tracker_stage1_valid_s2 (tracker_stage1_valid_s2),
    .stage1_unwrap_valid_s23 (stage1_unwrap_valid_s23),
    .stage1_unwrap_theta1_s23(stage1_unwrap_theta1_s23),
    .window_re_valid         (window_re_valid),
    .window_im_valid         (window_im_valid),
    .joint_valid_s15         (joint_valid_q[T_WINDOW]),
    .weight_copy             (weight_cfg_q),
    .window_half             (window_cfg_q.half),
    .window_joint            (window_cfg_q.joint)
);
