// Last lane of a 128-lane slip corrector, where the NCO ramp multiplier is widest.
// Every other lane is tied to zero and left unread, so synthesis prunes it; the
// pilot vote at 128 lanes is timed on its own.
module lth_lane_slip (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  lth_pkg::lth_cfg_t                                                 in_cfg,
    input  logic                                                              in_valid,
    input  logic                                                              in_mark,
    input  logic                                                              in_frame_start,
    input  lth_pkg::lth_fix_t       [lth_pkg::POLS-1:0]                       in_x2,
    input  logic                    [lth_pkg::POLS-1:0][lth_pkg::ANGLE_W-1:0] in_phase,
    input  logic                    [lth_pkg::POLS-1:0][                 1:0] in_quad,
    input  logic                    [lth_pkg::POLS-1:0]                       in_pilot,
    input  lth_pkg::lth_nco_t                                                 in_nco,
    output logic                                                              out_valid,
    output lth_pkg::lth_sym_t       [lth_pkg::POLS-1:0]                       out_sym,
    output lth_pkg::lth_dec_t       [lth_pkg::POLS-1:0]                       out_dec,
    output logic                    [lth_pkg::POLS-1:0][lth_pkg::PHASE_W-1:0] out_phase,
    output lth_pkg::lth_pol_stats_t [lth_pkg::POLS-1:0]                       out_stats
);

  localparam int LANES = 128;
  localparam int LAST = LANES - 1;
  localparam int ANGLE_W = lth_pkg::ANGLE_W;
  localparam int PHASE_W = lth_pkg::PHASE_W;
  localparam int POLS = lth_pkg::POLS;

  lth_pkg::lth_fix_t [POLS-1:0][LANES-1:0] x2;
  logic [POLS-1:0][LANES-1:0][ANGLE_W-1:0] phase;
  logic [POLS-1:0][LANES-1:0][1:0] quad;
  logic [POLS-1:0][LANES-1:0] pilot;
  lth_pkg::lth_sym_t [POLS-1:0][LANES-1:0] slip_sym;
  lth_pkg::lth_dec_t [POLS-1:0][LANES-1:0] slip_dec;
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] slip_phase;
  logic slip_mark;
  logic slip_stats_valid;
  logic [POLS-1:0][LANES-1:0] slip_pilot;
  logic slip_frame_start;

  always_comb begin
    x2 = '0;
    phase = '0;
    quad = '0;
    pilot = '0;
    for (int pol = 0; pol < POLS; pol++) begin
      x2[pol][LAST] = in_x2[pol];
      phase[pol][LAST] = in_phase[pol];
      quad[pol][LAST] = in_quad[pol];
      pilot[pol][LAST] = in_pilot[pol];
    end
  end

  lth_slip #(
      .LANES(LANES),
      .HAS_CROSS(1'b1)
  ) u_slip (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(in_cfg),
      .stage2_slip_valid_s45(in_valid),
      .stage2_slip_x2_s45(x2),
      .stage2_slip_phase_s45(phase),
      .stage2_slip_quad_s45(quad),
      .ingress_slip_valid_s45(in_valid),
      .ingress_slip_mark_s45(in_mark),
      .ingress_slip_pilot_s45(pilot),
      .ingress_slip_frame_start_s45(in_frame_start),
      .ingress_slip_nco_s45(in_nco),
      .out_valid(out_valid),
      .out_sym(slip_sym),
      .out_dec(slip_dec),
      .out_phase(slip_phase),
      .out_pilot(slip_pilot),
      .out_frame_start(slip_frame_start),
      .slip_regs_valid_s52(slip_stats_valid),
      .slip_regs_mark_s52(slip_mark),
      .slip_regs_stats_s52(out_stats)
  );

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      out_sym[pol]   = slip_sym[pol][LAST];
      out_dec[pol]   = slip_dec[pol][LAST];
      out_phase[pol] = slip_phase[pol][LAST];
    end
  end

endmodule
