// Polarization tracker. Every beat of filter outputs is rotated by the unitary
// J of the loop and rounded into output symbols three cycles later. The lanes
// then form the ring errors, the monitors sum the beat into blocks, and the
// loop turns the errors into the step that updates J D_J beats on. The errors
// of the gradient lanes and J go to the tap engine four cycles after the output.
module lth_eq_pol_tracker
  import lth_eq_pkg::*;
  import lth_eq_tracker_pkg::*;
#(
    parameter int LANES = 128,
    localparam int SAT_COUNT_W = $clog2(LANES + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  lth_eq_cfg_t                               in_cfg,
    input  logic                                      in_valid,
    input  logic                                      in_mark,
    input  lth_eq_cplx_t [ POLS-1:0][      LANES-1:0] in_z,
    output logic                                      out_valid,
    output lth_eq_smp_t  [ POLS-1:0][      LANES-1:0] out_sym,
    output logic                                      tracker_adapt_valid,
    output logic                                      tracker_adapt_mark,
    output lth_eq_err_t  [ POLS-1:0][ GRAD_LANES-1:0] tracker_adapt_err,
    output lth_eq_j_t                                 tracker_adapt_j,
    output lth_eq_j_t                                 tracker_regs_j,
    output logic         [ POLS-1:0][SAT_COUNT_W-1:0] tracker_regs_sat_count,
    output logic                                      tracker_regs_out_sat,
    output logic                                      tracker_regs_j_sat,
    output logic                                      tracker_regs_mon_valid,
    output logic         [ POLS-1:0][      CNT_W-1:0] tracker_regs_mon_pow,
    output logic         [ POLS-1:0][      CNT_W-1:0] tracker_regs_mon_err,
    output logic         [CNT_W-1:0]                  tracker_regs_mon_xcorr,
    output logic                                      tracker_regs_xcorr_high
);

  localparam int Z_BITS = POLS * LANES * $bits(lth_eq_cplx_t);

  if (LANES < 4 || LANES > 128 || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("lth_eq_pol_tracker takes LANES as a power of two from 4 to 128");
  end

  // Beat valid and mark by stage
  logic [S_ENGINE:0] beat_valid;
  logic [S_ENGINE:0] beat_mark;

  assign beat_valid[0] = in_valid;
  assign beat_mark[0]  = in_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid[S_ENGINE:1] <= '0;
      beat_mark[S_ENGINE:1]  <= '0;
    end else begin
      beat_valid[S_ENGINE:1] <= beat_valid[S_ENGINE-1:0];
      beat_mark[S_ENGINE:1]  <= beat_mark[S_ENGINE-1:0] & beat_valid[S_ENGINE-1:0];
    end
  end

  // Ring table, loaded by the marked beat on its way into stage 3
  logic [RING_ENTRIES-1:0][R2_W-1:0] ring_s3;
  logic [RING_SHIFT_W-1:0] ring_shift_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_s3 <= '0;
      ring_shift_s3 <= '0;
    end else if (beat_valid[2] && beat_mark[2]) begin
      ring_s3 <= in_cfg.ring;
      ring_shift_s3 <= in_cfg.ring_shift;
    end
  end

  // Filter outputs wait for the errors of their beat
  /* verilator lint_off UNUSEDSIGNAL */  // the stage valid comes from beat_valid
  logic delay_lane_valid_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Z_BITS-1:0] delay_lane_data_s5;
  lth_eq_cplx_t [POLS-1:0][LANES-1:0] delay_lane_z_s5;

  lth_delay_mem #(
      .WIDTH(Z_BITS),
      .DEPTH(S_ERR)
  ) u_z_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_z),
      .out_valid(delay_lane_valid_s5),
      .out_data (delay_lane_data_s5)
  );

  assign delay_lane_z_s5 = delay_lane_data_s5;

  // Lanes
  lth_eq_j_t loop_lane_j_s0;
  logic [LANES-1:0][POLS-1:0] lane_sat_s2;
  lth_eq_err_t [LANES-1:0][POLS-1:0] lane_adapt_err_s5;
  logic [POLS-1:0][LANES-1:0][POW_W-1:0] lane_monitor_pow_s3;
  lth_eq_xcorr_t [LANES-1:0] lane_monitor_xcorr_s3;
  logic [POLS-1:0][LANES-1:0][ERR_SQ_W-1:0] lane_monitor_err_s5;
  lth_eq_grad_t [LANES-1:0] lane_loop_grad_s7;
  logic [PHASE_LANES-1:0][PHASE_TERM_W-1:0] lane_loop_phase_s5;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lth_eq_smp_t [POLS-1:0] lane_out_sym_s3;
    logic [POLS-1:0][POW_W-1:0] lane_pow_s3;
    logic [POLS-1:0][ERR_SQ_W-1:0] lane_err_sq_s5;
    /* verilator lint_off UNUSEDSIGNAL */  // only the first lanes feed the phase step
    logic signed [PHASE_TERM_W-1:0] lane_phase_s5;
    /* verilator lint_on UNUSEDSIGNAL */

    lth_eq_tracker_lane #(
        .PHASE(lane < PHASE_LANES)
    ) u_lane (
        .clk                  (clk),
        .beat_valid           (beat_valid[S_GRAD-1:0]),
        .in_z                 ({in_z[1][lane], in_z[0][lane]}),
        .loop_lane_j_s0       (loop_lane_j_s0),
        .ring_s3              (ring_s3),
        .ring_shift_s3        (ring_shift_s3),
        .delay_lane_z_s5      ({delay_lane_z_s5[1][lane], delay_lane_z_s5[0][lane]}),
        .lane_out_sym_s3      (lane_out_sym_s3),
        .lane_sat_s2          (lane_sat_s2[lane]),
        .lane_adapt_err_s5    (lane_adapt_err_s5[lane]),
        .lane_monitor_pow_s3  (lane_pow_s3),
        .lane_monitor_xcorr_s3(lane_monitor_xcorr_s3[lane]),
        .lane_monitor_err_s5  (lane_err_sq_s5),
        .lane_loop_grad_s7    (lane_loop_grad_s7[lane]),
        .lane_loop_phase_s5   (lane_phase_s5)
    );

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign out_sym[pol][lane] = lane_out_sym_s3[pol];
      assign lane_monitor_pow_s3[pol][lane] = lane_pow_s3[pol];
      assign lane_monitor_err_s5[pol][lane] = lane_err_sq_s5[pol];
    end

    if (lane < PHASE_LANES) begin : g_phase
      assign lane_loop_phase_s5[lane] = $unsigned(lane_phase_s5);
    end
  end

  assign out_valid = beat_valid[S_OUT];

  // Saturation counts of the beat, stage 3
  logic [POLS-1:0][SAT_COUNT_W-1:0] sat_count;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      sat_count[pol] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        sat_count[pol] = sat_count[pol] + SAT_COUNT_W'(lane_sat_s2[lane][pol]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_regs_sat_count <= '0;
      tracker_regs_out_sat   <= 1'b0;
    end else if (beat_valid[S_OUT-1]) begin
      tracker_regs_sat_count <= sat_count;
      tracker_regs_out_sat   <= |lane_sat_s2;
    end else begin
      tracker_regs_sat_count <= '0;
      tracker_regs_out_sat   <= 1'b0;
    end
  end

  // Errors of the gradient lanes to the engine, stages 6 and 7
  lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] adapt_err_s6;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < GRAD_LANES; lane++) begin
        if (beat_valid[S_ERR]) begin
          adapt_err_s6[pol][lane] <= lane_adapt_err_s5[lane][pol];
        end
        if (beat_valid[S_ERR+1]) begin
          tracker_adapt_err[pol][lane] <= adapt_err_s6[pol][lane];
        end
      end
    end
  end

  assign tracker_adapt_valid = beat_valid[S_ENGINE];
  assign tracker_adapt_mark  = beat_mark[S_ENGINE];

  // Loop
  lth_eq_tracker_loop #(
      .LANES(LANES)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_cfg            (in_cfg),
      .beat_valid        (beat_valid[S_GRAD:0]),
      .in_mark           (in_mark),
      .lane_loop_phase_s5(lane_loop_phase_s5),
      .lane_loop_grad_s7 (lane_loop_grad_s7),
      .loop_lane_j_s0    (loop_lane_j_s0),
      .loop_regs_j       (tracker_regs_j),
      .loop_regs_j_sat_s3(tracker_regs_j_sat),
      .loop_adapt_j_s7   (tracker_adapt_j)
  );

  // Monitors
  lth_eq_monitor #(
      .LANES(LANES)
  ) u_monitor (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_cfg                 (in_cfg),
      .beat_valid_s2          (beat_valid[2]),
      .beat_mark_s2           (beat_mark[2]),
      .beat_valid_s3          (beat_valid[3]),
      .beat_valid_s5          (beat_valid[S_ERR]),
      .lane_monitor_pow_s3    (lane_monitor_pow_s3),
      .lane_monitor_xcorr_s3  (lane_monitor_xcorr_s3),
      .lane_monitor_err_s5    (lane_monitor_err_s5),
      .monitor_regs_valid     (tracker_regs_mon_valid),
      .monitor_regs_pow       (tracker_regs_mon_pow),
      .monitor_regs_err       (tracker_regs_mon_err),
      .monitor_regs_xcorr     (tracker_regs_mon_xcorr),
      .monitor_regs_xcorr_high(tracker_regs_xcorr_high)
  );

endmodule
