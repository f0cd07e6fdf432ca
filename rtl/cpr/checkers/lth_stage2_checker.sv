// Assertions on the stage-2 valid streams and outputs
module lth_stage2_checker #(
    parameter int LANES = 128,
    parameter int ALIGN_CHECKS = 11
) (
    input logic clk,
    input logic rst_n,
    input logic ingress_stage2_valid_s4,
    input logic stage1_stage2_valid_s23,
    input logic unwrap_stage2_valid_s25,
    input logic stage2_slip_valid_s45,
    input lth_pkg::lth_fix_t [lth_pkg::POLS-1:0][LANES-1:0] stage2_slip_x2_s45,
    input logic [lth_pkg::POLS-1:0][LANES-1:0][lth_pkg::ANGLE_W-1:0] stage2_slip_phase_s45,
    input logic [lth_pkg::POLS-1:0][LANES-1:0][1:0] stage2_slip_quad_s45,
    input logic [ALIGN_CHECKS-1:0] align_valid,
    input logic [ALIGN_CHECKS-1:0] align_reference
);

  localparam int THETA1_DELAY = lth_pkg::T_S1_OUT - lth_pkg::T_S2_IN;
  localparam int QUAD_DELAY = lth_pkg::T_UNWRAP_OUT - lth_pkg::T_S2_IN;
  localparam int OUT_DELAY = lth_pkg::T_S2_OUT - lth_pkg::T_S1_OUT;

  // Valid histories, cleared by reset like the units that drive these ports
  logic in_reset;
  logic primed;
  logic released_s23;
  logic [QUAD_DELAY-1:0] ingress_history;
  logic [OUT_DELAY-1:0] released_history;

  assign in_reset = !rst_n;

  // The first beat after reset releases nothing at the second window
  assign released_s23 = stage1_stage2_valid_s23 & primed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed <= 1'b0;
      ingress_history <= '0;
      released_history <= '0;
    end else begin
      primed <= primed | stage1_stage2_valid_s23;
      ingress_history <= {ingress_history[QUAD_DELAY-2:0], ingress_stage2_valid_s4};
      released_history <= {released_history[OUT_DELAY-2:0], released_s23};
    end
  end

  // Input streams
  a_theta1_follows_ingress :
  assert property (@(posedge clk) disable iff (in_reset)
      stage1_stage2_valid_s23 == ingress_history[THETA1_DELAY-1])
  else $error("theta1 valid out of step with the stage-2 input");

  a_quad_follows_ingress :
  assert property (@(posedge clk) disable iff (in_reset)
      unwrap_stage2_valid_s25 == ingress_history[QUAD_DELAY-1])
  else $error("quadrant valid out of step with the stage-2 input");

  // Output schedule
  a_output_schedule :
  assert property (@(posedge clk) disable iff (in_reset)
      stage2_slip_valid_s45 == released_history[OUT_DELAY-1])
  else $error("stage-2 output valid off its schedule");

  // Internal valid copies
  a_aligned :
  assert property (@(posedge clk) disable iff (in_reset) align_valid == align_reference)
  else $error("stage-2 internal valid copies disagree: %b %b", align_valid, align_reference);

  a_output_known :
  assert property (@(posedge clk) disable iff (in_reset) stage2_slip_valid_s45 |-> !$isunknown(
      {stage2_slip_x2_s45, stage2_slip_phase_s45, stage2_slip_quad_s45}
  ))
  else $error("unknown stage-2 output on a valid beat");

endmodule

bind lth_stage2 lth_stage2_checker #(
    .LANES(LANES),
    .ALIGN_CHECKS(ALIGN_CHECKS)
) u_stage2_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ingress_stage2_valid_s4(ingress_stage2_valid_s4),
    .stage1_stage2_valid_s23(stage1_stage2_valid_s23),
    .unwrap_stage2_valid_s25(unwrap_stage2_valid_s25),
    .stage2_slip_valid_s45(stage2_slip_valid_s45),
    .stage2_slip_x2_s45(stage2_slip_x2_s45),
    .stage2_slip_phase_s45(stage2_slip_phase_s45),
    .stage2_slip_quad_s45(stage2_slip_quad_s45),
    .align_valid(align_valid),
    .align_reference(align_reference)
);
