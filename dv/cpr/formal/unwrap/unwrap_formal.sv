// Formal harness: lth_unwrap against a serial unwrapper, from reset, any input
module unwrap_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] theta1
);

  localparam int PHASE18_W = THETA1_W + QUAD_W;
  localparam int DIFF_W = THETA1_W + 1;

  logic dut_quad_valid;
  logic dut_phase_valid;
  logic [POLS-1:0][LANES-1:0][QUAD_W-1:0] dut_quad;
  logic [POLS-1:0][3:0][PHASE18_W-1:0] dut_phase;

  lth_unwrap #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .stage1_unwrap_valid_s23(valid),
      .stage1_unwrap_theta1_s23(theta1),
      .unwrap_stage2_valid_s25(dut_quad_valid),
      .unwrap_stage2_quad_s25(dut_quad),
      .unwrap_tracker_valid_s25(dut_phase_valid),
      .unwrap_tracker_phase_s25(dut_phase)
  );

  // Start in reset
  logic started;

  // The solver picks every other initial state, reset included
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Serial reference, one lane after another
  logic [POLS-1:0][THETA1_W-1:0] ref_theta;
  logic [POLS-1:0][QUAD_W-1:0] ref_quad;
  logic [POLS-1:0][THETA1_W-1:0] next_theta;
  logic [POLS-1:0][QUAD_W-1:0] next_quad;
  logic [POLS-1:0][LANES-1:0][QUAD_W-1:0] beat_quad;
  logic [POLS-1:0][3:0][PHASE18_W-1:0] beat_phase;

  always_comb begin
    next_theta = ref_theta;
    next_quad  = ref_quad;
    beat_quad  = '0;
    beat_phase = '0;
    for (int pol = 0; pol < POLS; pol++) begin
      logic [THETA1_W-1:0] previous;
      logic [  QUAD_W-1:0] quad;
      previous = ref_theta[pol];
      quad = ref_quad[pol];
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [DIFF_W-1:0] diff;
        diff = DIFF_W'($signed(theta1[pol][lane])) - DIFF_W'($signed(previous));
        if (diff < -DIFF_W'(32768)) begin
          quad = quad + 2'd1;
        end else if (diff >= DIFF_W'(32768)) begin
          quad = quad - 2'd1;
        end
        beat_quad[pol][lane] = quad;
        if (lane % (LANES / 4) == 0) begin
          beat_phase[pol][lane/(LANES/4)] = PHASE18_W'($signed(theta1[pol][lane])) + {quad, 16'd0};
        end
        previous = theta1[pol][lane];
      end
      next_theta[pol] = previous;
      next_quad[pol]  = quad;
    end
  end

  logic [1:0] ref_valid;
  logic [1:0][POLS-1:0][LANES-1:0][QUAD_W-1:0] ref_quad_pipe;
  logic [1:0][POLS-1:0][3:0][PHASE18_W-1:0] ref_phase_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_theta <= '0;
      ref_quad  <= '0;
      ref_valid <= '0;
    end else begin
      ref_valid <= {ref_valid[0], valid};
      if (valid) begin
        ref_theta <= next_theta;
        ref_quad  <= next_quad;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      ref_quad_pipe[0]  <= beat_quad;
      ref_phase_pipe[0] <= beat_phase;
    end
    if (ref_valid[0]) begin
      ref_quad_pipe[1]  <= ref_quad_pipe[0];
      ref_phase_pipe[1] <= ref_phase_pipe[0];
    end
  end

  // Properties
  always_comb begin
    if (started) begin
      assert (dut_quad_valid == ref_valid[1]);
      assert (dut_phase_valid == ref_valid[1]);
      if (ref_valid[1]) begin
        assert (dut_quad == ref_quad_pipe[1]);
        assert (dut_phase == ref_phase_pipe[1]);
      end
    end
  end

endmodule
