// Louth-CPR top: dual-polarization carrier phase recovery.
// Beats flow from ingress through the two estimator stages to the slip
// corrector; the tracker closes its loop from the unwrapper back to the NCO,
// and the registers hand every unit the active configuration and a mark bit
// that travels with the beat that committed it.
module lth_cpr
  import lth_pkg::*;
#(
    parameter int LANES = 128,
    parameter bit HAS_ML = 1'b1,
    parameter bit HAS_CROSS = 1'b1,
    parameter bit HAS_TRACKER = 1'b1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        in_valid,
    input  lth_sym_t [POLS-1:0][LANES-1:0]              in_sym,
    input  logic     [POLS-1:0][LANES-1:0]              in_pilot,
    input  logic                                        in_frame_start,
    output logic                                        out_valid,
    output lth_sym_t [POLS-1:0][LANES-1:0]              out_sym,
    output lth_dec_t [POLS-1:0][LANES-1:0]              out_dec,
    output logic     [POLS-1:0][LANES-1:0][PHASE_W-1:0] out_phase,
    output logic     [POLS-1:0][LANES-1:0]              out_pilot,
    output logic                                        out_frame_start,
    input  logic     [    11:0]                         paddr,
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic     [    31:0]                         pwdata,
    input  logic     [     3:0]                         pstrb,
    input  logic     [     2:0]                         pprot,
    output logic     [    31:0]                         prdata,
    output logic                                        pready,
    output logic                                        pslverr,
    output logic                                        irq
);

  if (LANES < 4 || LANES > 128 || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("lth_cpr takes LANES as a power of two from 4 to 128");
  end

  // Configuration and mark
  lth_cfg_t                                             regs_all_cfg;
  logic                                                 regs_ingress_mark_s0;

  // Ingress outputs
  logic                                                 ingress_stage1_valid_s1;
  logic                                                 ingress_stage1_mark_s1;
  lth_sym_t       [  POLS-1:0][LANES-1:0]               ingress_stage1_sym_s1;
  logic                                                 ingress_tracker_valid_s1;
  logic                                                 ingress_tracker_mark_s1;
  logic                                                 ingress_stage2_valid_s4;
  logic                                                 ingress_stage2_mark_s4;
  lth_sym_t       [  POLS-1:0][LANES-1:0]               ingress_stage2_sym_s4;
  lth_nco_t                                             ingress_stage2_nco_s4;
  logic                                                 ingress_slip_valid_s44;
  lth_nco_t                                             ingress_slip_nco_s44;
  logic                                                 ingress_slip_valid_s45;
  logic                                                 ingress_slip_mark_s45;
  logic           [  POLS-1:0][LANES-1:0]               ingress_slip_pilot_s45;
  logic                                                 ingress_slip_frame_start_s45;

  // Tracker outputs
  logic                                                 tracker_stage1_valid_s2;
  lth_nco_t                                             tracker_stage1_nco_s2;
  lth_nco_t                                             tracker_ingress_nco_s2;
  logic           [FREQ_W-1:0]                          tracker_regs_freq_s2;
  logic                                                 tracker_regs_lock_s2;
  logic                                                 tracker_regs_sat_s2;
  logic                                                 tracker_regs_unlock_s2;

  // Stage 1 and unwrapper outputs
  logic                                                 stage1_unwrap_valid_s23;
  logic signed    [  POLS-1:0][LANES-1:0][THETA1_W-1:0] stage1_unwrap_theta1_s23;
  logic                                                 unwrap_stage2_valid_s25;
  logic           [  POLS-1:0][LANES-1:0][         1:0] unwrap_stage2_quad_s25;
  logic                                                 unwrap_tracker_valid_s25;
  logic           [  POLS-1:0][      3:0][        17:0] unwrap_tracker_phase_s25;

  // Stage 2 outputs
  logic                                                 stage2_slip_valid_s45;
  lth_fix_t       [  POLS-1:0][LANES-1:0]               stage2_slip_x2_s45;
  logic           [  POLS-1:0][LANES-1:0][ ANGLE_W-1:0] stage2_slip_phase_s45;
  logic           [  POLS-1:0][LANES-1:0][         1:0] stage2_slip_quad_s45;

  // Slip corrector to registers
  logic                                                 slip_regs_valid_s52;
  logic                                                 slip_regs_mark_s52;
  lth_pol_stats_t [  POLS-1:0]                          slip_regs_stats_s52;

  lth_regs #(
      .LANES(LANES),
      .HAS_ML(HAS_ML),
      .HAS_CROSS(HAS_CROSS),
      .HAS_TRACKER(HAS_TRACKER)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .in_valid(in_valid),
      .in_frame_start(in_frame_start),
      .regs_ingress_mark_s0(regs_ingress_mark_s0),
      .regs_all_cfg(regs_all_cfg),
      .tracker_regs_freq_s2(tracker_regs_freq_s2),
      .tracker_regs_lock_s2(tracker_regs_lock_s2),
      .tracker_regs_sat_s2(tracker_regs_sat_s2),
      .tracker_regs_unlock_s2(tracker_regs_unlock_s2),
      .slip_regs_valid_s52(slip_regs_valid_s52),
      .slip_regs_mark_s52(slip_regs_mark_s52),
      .slip_regs_stats_s52(slip_regs_stats_s52),
      .irq(irq)
  );

  lth_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_sym(in_sym),
      .in_pilot(in_pilot),
      .in_frame_start(in_frame_start),
      .regs_ingress_mark_s0(regs_ingress_mark_s0),
      .tracker_ingress_nco_s2(tracker_ingress_nco_s2),
      .ingress_stage1_valid_s1(ingress_stage1_valid_s1),
      .ingress_stage1_mark_s1(ingress_stage1_mark_s1),
      .ingress_stage1_sym_s1(ingress_stage1_sym_s1),
      .ingress_tracker_valid_s1(ingress_tracker_valid_s1),
      .ingress_tracker_mark_s1(ingress_tracker_mark_s1),
      .ingress_stage2_valid_s4(ingress_stage2_valid_s4),
      .ingress_stage2_mark_s4(ingress_stage2_mark_s4),
      .ingress_stage2_sym_s4(ingress_stage2_sym_s4),
      .ingress_stage2_nco_s4(ingress_stage2_nco_s4),
      .ingress_slip_valid_s44(ingress_slip_valid_s44),
      .ingress_slip_nco_s44(ingress_slip_nco_s44),
      .ingress_slip_valid_s45(ingress_slip_valid_s45),
      .ingress_slip_mark_s45(ingress_slip_mark_s45),
      .ingress_slip_pilot_s45(ingress_slip_pilot_s45),
      .ingress_slip_frame_start_s45(ingress_slip_frame_start_s45)
  );

  lth_freq_tracker #(
      .LANES(LANES),
      .HAS_TRACKER(HAS_TRACKER)
  ) u_freq_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_tracker_valid_s1(ingress_tracker_valid_s1),
      .ingress_tracker_mark_s1(ingress_tracker_mark_s1),
      .unwrap_tracker_valid_s25(unwrap_tracker_valid_s25),
      .unwrap_tracker_phase_s25(unwrap_tracker_phase_s25),
      .tracker_stage1_valid_s2(tracker_stage1_valid_s2),
      .tracker_stage1_nco_s2(tracker_stage1_nco_s2),
      .tracker_ingress_nco_s2(tracker_ingress_nco_s2),
      .tracker_regs_freq_s2(tracker_regs_freq_s2),
      .tracker_regs_lock_s2(tracker_regs_lock_s2),
      .tracker_regs_sat_s2(tracker_regs_sat_s2),
      .tracker_regs_unlock_s2(tracker_regs_unlock_s2)
  );

  lth_stage1 #(
      .LANES(LANES)
  ) u_stage1 (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_stage1_valid_s1(ingress_stage1_valid_s1),
      .ingress_stage1_mark_s1(ingress_stage1_mark_s1),
      .ingress_stage1_sym_s1(ingress_stage1_sym_s1),
      .tracker_stage1_valid_s2(tracker_stage1_valid_s2),
      .tracker_stage1_nco_s2(tracker_stage1_nco_s2),
      .stage1_unwrap_valid_s23(stage1_unwrap_valid_s23),
      .stage1_unwrap_theta1_s23(stage1_unwrap_theta1_s23)
  );

  lth_unwrap #(
      .LANES(LANES)
  ) u_unwrap (
      .clk(clk),
      .rst_n(rst_n),
      .stage1_unwrap_valid_s23(stage1_unwrap_valid_s23),
      .stage1_unwrap_theta1_s23(stage1_unwrap_theta1_s23),
      .unwrap_stage2_valid_s25(unwrap_stage2_valid_s25),
      .unwrap_stage2_quad_s25(unwrap_stage2_quad_s25),
      .unwrap_tracker_valid_s25(unwrap_tracker_valid_s25),
      .unwrap_tracker_phase_s25(unwrap_tracker_phase_s25)
  );

  // Stage 2 takes the same theta1 stream as the unwrapper
  lth_stage2 #(
      .LANES(LANES),
      .HAS_ML(HAS_ML),
      .HAS_CROSS(HAS_CROSS)
  ) u_stage2 (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_stage2_valid_s4(ingress_stage2_valid_s4),
      .ingress_stage2_mark_s4(ingress_stage2_mark_s4),
      .ingress_stage2_sym_s4(ingress_stage2_sym_s4),
      .ingress_stage2_nco_s4(ingress_stage2_nco_s4),
      .stage1_stage2_valid_s23(stage1_unwrap_valid_s23),
      .stage1_stage2_theta1_s23(stage1_unwrap_theta1_s23),
      .unwrap_stage2_valid_s25(unwrap_stage2_valid_s25),
      .unwrap_stage2_quad_s25(unwrap_stage2_quad_s25),
      .stage2_slip_valid_s45(stage2_slip_valid_s45),
      .stage2_slip_x2_s45(stage2_slip_x2_s45),
      .stage2_slip_phase_s45(stage2_slip_phase_s45),
      .stage2_slip_quad_s45(stage2_slip_quad_s45)
  );

  lth_slip #(
      .LANES(LANES),
      .HAS_CROSS(HAS_CROSS)
  ) u_slip (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_slip_valid_s44(ingress_slip_valid_s44),
      .ingress_slip_nco_s44(ingress_slip_nco_s44),
      .stage2_slip_valid_s45(stage2_slip_valid_s45),
      .stage2_slip_x2_s45(stage2_slip_x2_s45),
      .stage2_slip_phase_s45(stage2_slip_phase_s45),
      .stage2_slip_quad_s45(stage2_slip_quad_s45),
      .ingress_slip_valid_s45(ingress_slip_valid_s45),
      .ingress_slip_mark_s45(ingress_slip_mark_s45),
      .ingress_slip_pilot_s45(ingress_slip_pilot_s45),
      .ingress_slip_frame_start_s45(ingress_slip_frame_start_s45),
      .out_valid(out_valid),
      .out_sym(out_sym),
      .out_dec(out_dec),
      .out_phase(out_phase),
      .out_pilot(out_pilot),
      .out_frame_start(out_frame_start),
      .slip_regs_valid_s52(slip_regs_valid_s52),
      .slip_regs_mark_s52(slip_regs_mark_s52),
      .slip_regs_stats_s52(slip_regs_stats_s52)
  );

endmodule
