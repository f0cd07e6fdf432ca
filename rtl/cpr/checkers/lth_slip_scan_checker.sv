// Assertions for the pilot vote of one polarization
module lth_slip_scan_checker
  import lth_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [VOTE_W-1:0] cfg_vote,
    input logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] cfg_pilot_seq,
    input logic in_valid_s45,
    input logic in_mark_s45,
    input logic in_frame_start_s45,
    input logic [LANES-1:0] in_pilot_s48,
    input logic [LANES-1:0][QUAD_W-1:0] in_quad_s48,
    input logic [LANES-1:0][QUAD_W-1:0] out_slip_s50,
    input logic [3:0] out_slips_s50,
    input logic [3:0] out_pilots_s50,
    input logic [3:0] out_errors_s50,
    input logic out_dense_s50,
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

  logic serial_valid_s50;
  logic [LANES-1:0][QUAD_W-1:0] serial_slip_s50;
  logic [3:0] serial_slips_s50;
  logic [3:0] serial_pilots_s50;
  logic [3:0] serial_errors_s50;
  logic serial_dense_s50;

  lth_slip_vote_serial #(
      .LANES(LANES)
  ) u_serial (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_vote(cfg_vote),
      .cfg_pilot_seq(cfg_pilot_seq),
      .in_valid_s45(in_valid_s45),
      .in_mark_s45(in_mark_s45),
      .in_frame_start_s45(in_frame_start_s45),
      .in_pilot_s48(in_pilot_s48),
      .in_quad_s48(in_quad_s48),
      .out_valid_s50(serial_valid_s50),
      .out_slip_s50(serial_slip_s50),
      .out_slips_s50(serial_slips_s50),
      .out_pilots_s50(serial_pilots_s50),
      .out_errors_s50(serial_errors_s50),
      .out_dense_s50(serial_dense_s50)
  );

  a_serial_vote :
  assert property (@(posedge clk) disable iff (in_reset)
      serial_valid_s50 |-> out_slip_s50 == serial_slip_s50 && out_slips_s50 == serial_slips_s50 &&
      out_pilots_s50 == serial_pilots_s50 && out_errors_s50 == serial_errors_s50 &&
      out_dense_s50 == serial_dense_s50);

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

bind lth_slip_scan lth_slip_scan_checker #(
    .LANES(LANES)
) u_lth_slip_scan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_vote(cfg_vote),
    .cfg_pilot_seq(cfg_pilot_seq),
    .in_valid_s45(in_valid_s45),
    .in_mark_s45(in_mark_s45),
    .in_frame_start_s45(in_frame_start_s45),
    .in_pilot_s48(in_pilot_s48),
    .in_quad_s48(in_quad_s48),
    .out_slip_s50(out_slip_s50),
    .out_slips_s50(out_slips_s50),
    .out_pilots_s50(out_pilots_s50),
    .out_errors_s50(out_errors_s50),
    .out_dense_s50(out_dense_s50),
    .valid_s49(valid_s49),
    .count_s49(count_s49),
    .vote_s49(vote_s49),
    .state(state),
    .frame_seen(frame_seen),
    .index_carry(index_carry),
    .valid_s47(valid_s47),
    .frame_start_s47(frame_start_s47)
);
