// Assertions of the tracker loop: step queue occupancy, push timing, J known
module lth_eq_tracker_loop_checker
  import lth_eq_pkg::*;
  import lth_eq_tracker_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic      clk,
    input logic      rst_n,
    input logic      beat_valid_s0,
    input logic      queue_push,
    input logic      queue_pop,
    input lth_eq_j_t step_push,
    input lth_eq_j_t queue_head,
    input lth_eq_j_t j_reg,
    input lth_eq_j_t loop_regs_j,
    input lth_eq_j_t loop_lane_j_s0
);

  localparam longint DEPTH = 64'(D_J);
  localparam longint PRELOAD = 64'(D_J - 1);
  localparam int HISTORY = s_push(LANES);

  localparam logic signed [J_W-1:0] J_HIGH = J_W'((1 << (J_W - 1)) - 1);
  localparam logic signed [J_W-1:0] J_LOW = -J_W'(1 << (J_W - 1));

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

  logic in_reset;
  longint unsigned pushed;
  longint unsigned popped;
  logic [HISTORY-1:0] valid_history;

  assign in_reset = !rst_n;

  // Beats by cycle, cleared by reset as the DUT ignores in_valid there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= HISTORY'({valid_history, beat_valid_s0});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= 0;
      popped <= 0;
    end else begin
      if (queue_push) begin
        pushed <= pushed + 1;
      end
      if (queue_pop) begin
        popped <= popped + 1;
      end
    end
  end

  // Steps by beat number. The pop of beat m adds the step of beat
  // m + 1 - D_J, a zero step for the first D_J - 1 beats.
  localparam int SLOT_W = $clog2(D_J);

  lth_eq_j_t steps[D_J];
  lth_eq_j_t expected_step;
  logic [SLOT_W-1:0] push_slot;
  logic [SLOT_W-1:0] pop_slot;

  assign push_slot = SLOT_W'(pushed);
  assign pop_slot  = SLOT_W'(popped - PRELOAD);

  // rst_n is in the sensitivity list so that no flop reads it as synchronous
  // data (SYNCASYNCNET). Steps are held through reset and a push in reset is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (rst_n && queue_push) begin
      steps[push_slot] <= step_push;
    end
  end

  assign expected_step = (popped < PRELOAD) ? '0 : steps[pop_slot];

  // A pop reads only steps written in earlier cycles
  a_queue_not_empty :
  assert property (@(posedge clk) disable iff (in_reset)
      queue_pop |-> PRELOAD + longint'(pushed) - longint'(popped) >= 1);

  a_queue_not_full :
  assert property (@(posedge clk) disable iff (in_reset)
      queue_push |-> PRELOAD + longint'(pushed) - longint'(popped) < DEPTH);

  a_pop_per_beat :
  assert property (@(posedge clk) disable iff (in_reset) queue_pop == beat_valid_s0);

  a_push_timing :
  assert property (@(posedge clk) disable iff (in_reset) queue_push == valid_history[HISTORY-1]);

  a_step_reaches_beat :
  assert property (@(posedge clk) disable iff (in_reset) queue_pop |-> queue_head == expected_step);

  a_j_takes_step :
  assert property (@(posedge clk) disable iff (in_reset)
      queue_pop |=> j_reg == add_step($past(j_reg), $past(expected_step)));

  a_j_held :
  assert property (@(posedge clk) disable iff (in_reset) !queue_pop |=> $stable(j_reg));

  a_j_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {j_reg, loop_regs_j, loop_lane_j_s0}
  ));

endmodule

bind lth_eq_tracker_loop lth_eq_tracker_loop_checker #(
    .LANES(LANES)
) u_tracker_loop_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_valid_s0 (beat_valid[0]),
    .queue_push    (queue_push),
    .queue_pop     (queue_pop),
    .step_push     (step_push),
    .queue_head    (queue_head),
    .j_reg         (j_reg),
    .loop_regs_j   (loop_regs_j),
    .loop_lane_j_s0(loop_lane_j_s0)
);
