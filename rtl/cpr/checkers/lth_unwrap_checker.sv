// Assertions for lth_unwrap against a serial unwrapper run lane by lane
module lth_unwrap_checker
  import lth_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic clk,
    input logic rst_n,
    input logic stage1_unwrap_valid_s23,
    input logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] stage1_unwrap_theta1_s23,
    input logic unwrap_stage2_valid_s25,
    input logic [POLS-1:0][LANES-1:0][QUAD_W-1:0] unwrap_stage2_quad_s25,
    input logic unwrap_tracker_valid_s25,
    input logic [POLS-1:0][3:0][THETA1_W+QUAD_W-1:0] unwrap_tracker_phase_s25,
    input logic [POLS-1:0][THETA1_W-1:0] carry_theta,
    input logic [POLS-1:0][QUAD_W-1:0] carry_quad,
    input logic valid_s24
);

  localparam int PHASE18_W = THETA1_W + QUAD_W;

  logic in_reset;

  assign in_reset = !rst_n;

  // Serial reference, one lane after another
  logic [POLS-1:0][THETA1_W-1:0] model_theta;
  logic [POLS-1:0][QUAD_W-1:0] model_quad;
  logic [POLS-1:0][THETA1_W-1:0] model_next_theta;
  logic [POLS-1:0][QUAD_W-1:0] model_next_quad;
  logic [POLS-1:0][LANES-1:0][QUAD_W-1:0] model_beat_quad;
  logic [POLS-1:0][3:0][PHASE18_W-1:0] model_beat_phase;

  always_comb begin
    model_next_theta = model_theta;
    model_next_quad  = model_quad;
    model_beat_quad  = '0;
    model_beat_phase = '0;
    for (int pol = 0; pol < POLS; pol++) begin
      int previous;
      int quad;
      previous = int'($signed(model_theta[pol]));
      quad = int'(model_quad[pol]);
      for (int lane = 0; lane < LANES; lane++) begin
        int theta;
        theta = int'($signed(stage1_unwrap_theta1_s23[pol][lane]));
        if (theta - previous < -32768) begin
          quad = (quad + 1) % 4;
        end else if (theta - previous >= 32768) begin
          quad = (quad + 3) % 4;
        end
        model_beat_quad[pol][lane] = $unsigned(QUAD_W'(quad));
        if (lane % (LANES / 4) == 0) begin
          model_beat_phase[pol][lane/(LANES/4)] = $unsigned(PHASE18_W'(theta + quad * 65536));
        end
        previous = theta;
      end
      model_next_theta[pol] = $unsigned(THETA1_W'(previous));
      model_next_quad[pol]  = $unsigned(QUAD_W'(quad));
    end
  end

  logic [1:0] model_valid;
  logic [1:0][POLS-1:0][LANES-1:0][QUAD_W-1:0] model_quad_pipe;
  logic [1:0][POLS-1:0][3:0][PHASE18_W-1:0] model_phase_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_theta <= '0;
      model_quad  <= '0;
      model_valid <= '0;
    end else begin
      model_valid <= {model_valid[0], stage1_unwrap_valid_s23};
      if (stage1_unwrap_valid_s23) begin
        model_theta <= model_next_theta;
        model_quad  <= model_next_quad;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_unwrap_valid_s23) begin
      model_quad_pipe[0]  <= model_beat_quad;
      model_phase_pipe[0] <= model_beat_phase;
    end
    if (model_valid[0]) begin
      model_quad_pipe[1]  <= model_quad_pipe[0];
      model_phase_pipe[1] <= model_phase_pipe[0];
    end
  end

  // Valid timing
  assert property (@(posedge clk) disable iff (in_reset) unwrap_stage2_valid_s25 == model_valid[1]);
  assert property (@(posedge clk) disable iff (in_reset)
      unwrap_tracker_valid_s25 == model_valid[1]);

  // Outputs match the serial unwrapper
  assert property (@(posedge clk) disable iff (in_reset)
      unwrap_stage2_valid_s25 |-> unwrap_stage2_quad_s25 == model_quad_pipe[1]);
  assert property (@(posedge clk) disable iff (in_reset)
      unwrap_tracker_valid_s25 |-> unwrap_tracker_phase_s25 == model_phase_pipe[1]);

  // Carries move only with valid beats
  assert property (@(posedge clk) disable iff (in_reset) !stage1_unwrap_valid_s23 |=> $stable(
      carry_theta
  ));
  assert property (@(posedge clk) disable iff (in_reset) !valid_s24 |=> $stable(carry_quad));
  assert property (@(posedge clk) disable iff (in_reset) carry_theta == model_theta);

  // No unknowns
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {unwrap_stage2_valid_s25, unwrap_tracker_valid_s25}
  ));
  assert property (@(posedge clk) disable iff (in_reset) unwrap_stage2_valid_s25 |-> !$isunknown(
      unwrap_stage2_quad_s25
  ));
  assert property (@(posedge clk) disable iff (in_reset) unwrap_tracker_valid_s25 |-> !$isunknown(
      unwrap_tracker_phase_s25
  ));

endmodule

bind lth_unwrap lth_unwrap_checker #(
    .LANES(LANES)
) u_lth_unwrap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stage1_unwrap_valid_s23(stage1_unwrap_valid_s23),
    .stage1_unwrap_theta1_s23(stage1_unwrap_theta1_s23),
    .unwrap_stage2_valid_s25(unwrap_stage2_valid_s25),
    .unwrap_stage2_quad_s25(unwrap_stage2_quad_s25),
    .unwrap_tracker_valid_s25(unwrap_tracker_valid_s25),
    .unwrap_tracker_phase_s25(unwrap_tracker_phase_s25),
    .carry_theta(carry_theta),
    .carry_quad(carry_quad),
    .valid_s24(valid_s24)
);
