// Assertions for the pilot vote of one polarization
module lth_slip_scan_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid_s49,
    input logic [3:0] count_s49,
    input logic [VOTE_W-1:0] vote_s49,
    input logic [5:0] state,
    input logic frame_seen,
    input logic [5:0] index_carry,
    input logic valid_s47,
    input logic frame_start_s47
);

  logic in_reset;

  assign in_reset = !rst_n;

  // s and the run only move on a beat with compared pilots
  assert property (@(posedge clk) disable iff (in_reset)
      !(valid_s49 && count_s49 != '0) |=> $stable(
      state
  ));

  assert property (@(posedge clk) disable iff (in_reset)
      valid_s49 |-> count_s49 <= 4'(unsigned'(PILOTS_PER_BEAT)));

  // Run length below the beat's VOTE, run value never the current s
  assert property (@(posedge clk) disable iff (in_reset)
      valid_s49 && count_s49 != '0 |=> VOTE_W'(state[3:2]) < $past(
      vote_s49
  ));

  assert property (@(posedge clk) disable iff (in_reset)
      state[3:2] != '0 |-> state[1:0] != state[5:4]);

  // Nothing moves before the first frame start
  assert property (@(posedge clk) disable iff (in_reset)
      !frame_seen |-> state == '0 && index_carry == '0);

  assert property (@(posedge clk) disable iff (in_reset)
      valid_s47 && frame_start_s47 |=> frame_seen);

  assert property (@(posedge clk) disable iff (in_reset) frame_seen |=> frame_seen);

endmodule

bind lth_slip_scan lth_slip_scan_checker u_lth_slip_scan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid_s49(valid_s49),
    .count_s49(count_s49),
    .vote_s49(vote_s49),
    .state(state),
    .frame_seen(frame_seen),
    .index_carry(index_carry),
    .valid_s47(valid_s47),
    .frame_start_s47(frame_start_s47)
);
