// Parallel unwrapper of the stage-1 phase. In the first cycle every lane
// compares its theta1 with its left neighbour (lane 0 with the carried lane
// LANES-1 of the last beat) and turns the difference into a quarter-turn step.
// In the second cycle a log-depth prefix of the 2-bit steps, plus the carried
// quadrant, gives m on every lane, and the tracker taps get U = theta1 + m * 2**16.
module lth_unwrap
  import lth_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic clk,
    input logic rst_n,
    input logic stage1_unwrap_valid_s23,
    input logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] stage1_unwrap_theta1_s23,
    output logic unwrap_stage2_valid_s25,
    output logic [POLS-1:0][LANES-1:0][QUAD_W-1:0] unwrap_stage2_quad_s25,
    output logic unwrap_tracker_valid_s25,
    output logic [POLS-1:0][3:0][THETA1_W+QUAD_W-1:0] unwrap_tracker_phase_s25
);

  localparam int TAPS = 4;
  localparam int PHASE18_W = THETA1_W + QUAD_W;
  localparam int DIFF_W = THETA1_W + 1;
  localparam logic signed [DIFF_W-1:0] HALF_TURN = DIFF_W'(1 << (THETA1_W - 1));

  typedef logic [THETA1_W-1:0] theta_t;
  typedef logic [QUAD_W-1:0] quad_t;

  // Carries
  theta_t [POLS-1:0] carry_theta;
  quad_t [POLS-1:0] carry_quad;

  // Quadrant steps
  quad_t [POLS-1:0][LANES-1:0] step_s23;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_step_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_step_lane
      theta_t previous;
      logic signed [DIFF_W-1:0] current_wide;
      logic signed [DIFF_W-1:0] previous_wide;
      logic signed [DIFF_W-1:0] diff;

      if (lane == 0) begin : g_first
        assign previous = carry_theta[pol];
      end else begin : g_next
        assign previous = stage1_unwrap_theta1_s23[pol][lane-1];
      end

      assign current_wide = DIFF_W'($signed(stage1_unwrap_theta1_s23[pol][lane]));
      assign previous_wide = DIFF_W'($signed(previous));
      assign diff = current_wide - previous_wide;

      // A difference of exactly -2**15 takes no step, and one of exactly +2**15 steps back
      always_comb begin
        if (diff < -HALF_TURN) begin
          step_s23[pol][lane] = QUAD_W'(1);
        end else if (diff >= HALF_TURN) begin
          step_s23[pol][lane] = QUAD_W'(-1);
        end else begin
          step_s23[pol][lane] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_theta <= '0;
    end else if (stage1_unwrap_valid_s23) begin
      for (int pol = 0; pol < POLS; pol++) begin
        carry_theta[pol] <= stage1_unwrap_theta1_s23[pol][LANES-1];
      end
    end
  end

  // Stage register 24
  logic valid_s24;
  quad_t [POLS-1:0][LANES-1:0] step_s24;
  theta_t [POLS-1:0][TAPS-1:0] tap_theta_s24;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s24 <= 1'b0;
    end else begin
      valid_s24 <= stage1_unwrap_valid_s23;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_unwrap_valid_s23) begin
      step_s24 <= step_s23;
      for (int pol = 0; pol < POLS; pol++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          tap_theta_s24[pol][tap] <= stage1_unwrap_theta1_s23[pol][tap*LANES/TAPS];
        end
      end
    end
  end

  // Prefix and carry
  quad_t [POLS-1:0][LANES-1:0] prefix_s24;
  quad_t [POLS-1:0][LANES-1:0] quad_s24;
  logic [POLS-1:0][TAPS-1:0][PHASE18_W-1:0] phase_s24;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_prefix_pol
    lth_unwrap_prefix #(
        .LANES(LANES)
    ) u_prefix (
        .in_step(step_s24[pol]),
        .out_sum(prefix_s24[pol])
    );

    for (genvar lane = 0; lane < LANES; lane++) begin : g_quad_lane
      assign quad_s24[pol][lane] = carry_quad[pol] + prefix_s24[pol][lane];
    end

    // A negative theta1 borrows one quadrant from m in the 18-bit sum
    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      assign phase_s24[pol][tap] = {
        quad_s24[pol][tap*LANES/TAPS] + {QUAD_W{tap_theta_s24[pol][tap][THETA1_W-1]}},
        tap_theta_s24[pol][tap]
      };
    end
  end

  // The top prefix lane is the whole beat's total, so the carry loop is a
  // single 2-bit add and closes with back-to-back beats.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_quad <= '0;
    end else if (valid_s24) begin
      for (int pol = 0; pol < POLS; pol++) begin
        carry_quad[pol] <= quad_s24[pol][LANES-1];
      end
    end
  end

  // Output register 25
  logic valid_s25;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s25 <= 1'b0;
    end else begin
      valid_s25 <= valid_s24;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s24) begin
      unwrap_stage2_quad_s25   <= quad_s24;
      unwrap_tracker_phase_s25 <= phase_s24;
    end
  end

  assign unwrap_stage2_valid_s25  = valid_s25;
  assign unwrap_tracker_valid_s25 = valid_s25;

endmodule
