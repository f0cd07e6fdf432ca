// Assertions of lth_eq: both polarizations in lockstep, the fixed latency, and
// every stage's configuration copy as the beat's own configuration
module lth_eq_checker
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    parameter logic [31:0] FWD_SCALED = '0,
    parameter logic [31:0] INV_SCALED = '0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic            out_valid,
    input logic [POLS-1:0] fft_filter_valid,
    input logic [POLS-1:0] fft_filter_mark,
    input logic [POLS-1:0] ifft_tracker_valid,
    input logic [POLS-1:0] ifft_tracker_mark,
    input lth_eq_cfg_t regs_all_cfg,
    input logic loop_valid_s1,
    input logic loop_adapt_j,
    input logic loop_phase_en,
    input logic [MU_W-1:0] loop_mu_j,
    input logic [MU_P_W-1:0] loop_mu_p,
    input logic ring_valid_s3,
    input logic [RING_ENTRIES-1:0][R2_W-1:0] ring_s3,
    input logic [RING_SHIFT_W-1:0] ring_shift_s3,
    input logic [MON_BLOCK_W-1:0] monitor_block_s3,
    input logic [CNT_W-1:0] monitor_threshold_s3,
    input logic engine_valid,
    input logic engine_adapt_h,
    input logic [MU_W-1:0] engine_mu_h,
    input logic [NTAPS_W-1:0] engine_ntaps,
    input logic [PERIOD_W-1:0] engine_period
);

  localparam int LATENCY = latency(LANES);

  // Halved columns of the specification: forward s >= 6, inverse s below the
  // table's inv_scaled
  localparam int FWD_COLUMNS = $clog2(4 * LANES);
  localparam int INV_COLUMNS = (LANES == 4) ? 3 : (LANES == 8) ? 4 : (LANES == 16) ? 5 : 6;
  localparam logic [31:0] SPEC_FWD_SCALED = ((32'd1 << FWD_COLUMNS) - 32'd1) & ~32'd63;
  localparam logic [31:0] SPEC_INV_SCALED = (32'd1 << INV_COLUMNS) - 32'd1;

  if (FWD_SCALED != SPEC_FWD_SCALED || INV_SCALED != SPEC_INV_SCALED) begin : g_scaled_check
    $error("lth_eq halves other transform columns than the specification");
  end

  // Accepted beats shifted along by cycle
  logic [LATENCY:1] accepted_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_pipe <= '0;
    end else begin
      accepted_pipe <= {accepted_pipe[LATENCY-1:1], in_valid};
    end
  end

  // Configuration of every beat in flight: the active copy in the cycle after
  // its acceptance, which a commit taken by the beat has already changed
  localparam int SLOTS = 64;
  localparam int SLOT_W = $clog2(SLOTS);

  lth_eq_cfg_t beat_cfg[SLOTS];
  logic [SLOT_W-1:0] accepted_slot;
  logic [SLOT_W-1:0] loop_slot;
  logic [SLOT_W-1:0] ring_slot;
  logic [SLOT_W-1:0] engine_slot;
  logic accepted_q;
  logic [SLOT_W-1:0] accepted_slot_q;

  if (latency(LANES) + L_ERROR >= SLOTS) begin : g_slots_check
    $error("lth_eq_checker keeps too few beat configurations");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_slot <= '0;
      loop_slot <= '0;
      ring_slot <= '0;
      engine_slot <= '0;
      accepted_q <= 1'b0;
    end else begin
      accepted_slot <= accepted_slot + SLOT_W'(in_valid);
      loop_slot <= loop_slot + SLOT_W'(loop_valid_s1);
      ring_slot <= ring_slot + SLOT_W'(ring_valid_s3);
      engine_slot <= engine_slot + SLOT_W'(engine_valid);
      accepted_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    accepted_slot_q <= accepted_slot;
    if (rst_n && accepted_q) begin
      beat_cfg[accepted_slot_q] <= regs_all_cfg;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // each stage keeps a few fields
  lth_eq_cfg_t loop_cfg;
  lth_eq_cfg_t ring_cfg;
  lth_eq_cfg_t engine_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign loop_cfg   = beat_cfg[loop_slot];
  assign ring_cfg   = beat_cfg[ring_slot];
  assign engine_cfg = beat_cfg[engine_slot];

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_loop_cfg_of_beat :
  assert property (@(posedge clk) disable iff (!rst_n) loop_valid_s1 |->
      loop_adapt_j == loop_cfg.adapt_j && loop_phase_en == loop_cfg.phase_en &&
      loop_mu_j == loop_cfg.mu_j && loop_mu_p == loop_cfg.mu_p);

  a_ring_cfg_of_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ring_valid_s3 |->
      ring_s3 == ring_cfg.ring && ring_shift_s3 == ring_cfg.ring_shift &&
      monitor_block_s3 == ring_cfg.mon_block && monitor_threshold_s3 == ring_cfg.xcorr_thr);

  a_engine_cfg_of_beat :
  assert property (@(posedge clk) disable iff (!rst_n) engine_valid |->
      engine_adapt_h == engine_cfg.adapt_h && engine_mu_h == engine_cfg.mu_h &&
      engine_ntaps == engine_cfg.ntaps && engine_period == engine_cfg.period);
  /* verilator lint_on SYNCASYNCNET */

  a_lockstep_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_filter_valid[1] == fft_filter_valid[0] && fft_filter_mark[1] == fft_filter_mark[0]);

  a_lockstep_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifft_tracker_valid[1] == ifft_tracker_valid[0] &&
      ifft_tracker_mark[1] == ifft_tracker_mark[0]);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == accepted_pipe[LATENCY]);

endmodule

bind lth_eq lth_eq_checker #(
    .LANES     (LANES),
    .FWD_SCALED(FWD_SCALED),
    .INV_SCALED(INV_SCALED)
) u_lth_eq_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in_valid),
    .out_valid         (out_valid),
    .fft_filter_valid  (fft_filter_valid),
    .fft_filter_mark   (fft_filter_mark),
    .ifft_tracker_valid(ifft_tracker_valid),
    .ifft_tracker_mark (ifft_tracker_mark),
    .regs_all_cfg      (regs_all_cfg),
    .loop_valid_s1     (u_pol_tracker.beat_valid[1]),
    .loop_adapt_j      (u_pol_tracker.u_loop.cfg_s1.adapt_j),
    .loop_phase_en     (u_pol_tracker.u_loop.cfg_s1.phase_en),
    .loop_mu_j         (u_pol_tracker.u_loop.cfg_s1.mu_j),
    .loop_mu_p         (u_pol_tracker.u_loop.cfg_s1.mu_p),
    .ring_valid_s3     (u_pol_tracker.beat_valid[3]),
    .ring_s3           (u_pol_tracker.ring_s3),
    .ring_shift_s3     (u_pol_tracker.ring_shift_s3),
    .monitor_block_s3  (u_pol_tracker.u_monitor.cfg_s3.block),
    .monitor_threshold_s3(u_pol_tracker.u_monitor.cfg_s3.threshold),
    .engine_valid      (tracker_adapt_valid),
    .engine_adapt_h    (u_adapt.cfg_s0.adapt_h),
    .engine_mu_h       (u_adapt.cfg_s0.mu_h),
    .engine_ntaps      (u_adapt.cfg_s0.ntaps),
    .engine_period     (u_adapt.cfg_s0.period)
);
