// Proof for the waiver of mutant m22: in the stage-2 build without the ML
// stage, every copy of the stage-1 rotation valid equals every other copy in
// every reachable state, so the beat hold reads the same value from any copy.
module m22_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input lth_cfg_t regs_all_cfg,
    input logic ingress_stage2_valid_s4,
    input logic ingress_stage2_mark_s4,
    input lth_sym_t [POLS-1:0][LANES-1:0] ingress_stage2_sym_s4,
    input lth_nco_t ingress_stage2_nco_s4,
    input logic stage1_stage2_valid_s23,
    input logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] stage1_stage2_theta1_s23,
    input logic unwrap_stage2_valid_s25,
    input logic [POLS-1:0][LANES-1:0][1:0] unwrap_stage2_quad_s25
);

  logic valid_s45;
  lth_fix_t [POLS-1:0][LANES-1:0] x2_s45;
  logic [POLS-1:0][LANES-1:0][ANGLE_W-1:0] phase_s45;
  logic [POLS-1:0][LANES-1:0][1:0] quad_s45;

  lth_stage2 #(
      .LANES(LANES),
      .HAS_ML(1'b0),
      .HAS_CROSS(1'b1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_stage2_valid_s4(ingress_stage2_valid_s4),
      .ingress_stage2_mark_s4(ingress_stage2_mark_s4),
      .ingress_stage2_sym_s4(ingress_stage2_sym_s4),
      .ingress_stage2_nco_s4(ingress_stage2_nco_s4),
      .stage1_stage2_valid_s23(stage1_stage2_valid_s23),
      .stage1_stage2_theta1_s23(stage1_stage2_theta1_s23),
      .unwrap_stage2_valid_s25(unwrap_stage2_valid_s25),
      .unwrap_stage2_quad_s25(unwrap_stage2_quad_s25),
      .stage2_slip_valid_s45(valid_s45),
      .stage2_slip_x2_s45(x2_s45),
      .stage2_slip_phase_s45(phase_s45),
      .stage2_slip_quad_s45(quad_s45)
  );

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

  // The original line reads copy [0][0], the mutant reads copy [1][0]
  always_comb begin
    if (started && rst_n) begin
      assert (dut.x1_valid_s29[1][0] == dut.x1_valid_s29[0][0]);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (dut.x1_valid_s29[1][0]);
    end
  end

endmodule
