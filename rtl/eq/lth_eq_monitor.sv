// Monitors of the tracker output. Adder trees sum each beat's power, cross
// term and squared ring distance over the lanes, and the block accumulators add
// the beat sums until a beat ends a block of 2**MON_BLOCK beats. The block's
// totals are then scaled and held to 32 bits over two cycles and presented with a pulse.
module lth_eq_monitor
  import lth_eq_pkg::*;
  import lth_eq_tracker_pkg::*;
#(
    parameter int LANES = 128
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the monitor reads two fields
    input  lth_eq_cfg_t                                        in_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                               beat_valid_s2,
    input  logic                                               beat_mark_s2,
    input  logic                                               beat_valid_s3,
    input  logic                                               beat_valid_s5,
    input  logic          [ POLS-1:0][LANES-1:0][   POW_W-1:0] lane_monitor_pow_s3,
    input  lth_eq_xcorr_t [LANES-1:0]                          lane_monitor_xcorr_s3,
    input  logic          [ POLS-1:0][LANES-1:0][ERR_SQ_W-1:0] lane_monitor_err_s5,
    output logic                                               monitor_regs_valid,
    output logic          [ POLS-1:0][CNT_W-1:0]               monitor_regs_pow,
    output logic          [ POLS-1:0][CNT_W-1:0]               monitor_regs_err,
    output logic          [CNT_W-1:0]                          monitor_regs_xcorr,
    output logic                                               monitor_regs_xcorr_high
);

  localparam int LEVELS = sum_levels(LANES);
  localparam int LOG_LANES = $clog2(LANES);
  localparam int BLOCK_MAX_LOG = 2 ** MON_BLOCK_W - 1;
  localparam int COUNT_W = BLOCK_MAX_LOG;
  localparam int LEVEL_W = COUNT_W + 1;
  localparam int POWER_IN_W = XCORR_W + 1;
  localparam int POWER_OUT_W = POWER_IN_W + 2 * LEVELS;
  localparam int ERR_IN_W = ERR_SQ_W + 1;
  localparam int ERR_OUT_W = ERR_IN_W + 2 * LEVELS;
  localparam int POW_BEAT_W = POW_W + LOG_LANES;
  localparam int ERR_BEAT_W = ERR_SQ_W + LOG_LANES;
  localparam int XCORR_BEAT_W = XCORR_W + LOG_LANES;
  localparam int POW_ACC_W = POW_BEAT_W + BLOCK_MAX_LOG;
  localparam int ERR_ACC_W = ERR_BEAT_W + BLOCK_MAX_LOG;
  localparam int XCORR_ACC_W = XCORR_BEAT_W + BLOCK_MAX_LOG;
  localparam int ERR_SCALE = 16;
  localparam logic [CNT_W-1:0] XCORR_THR_RESET = '1;

  typedef struct packed {
    logic [MON_BLOCK_W-1:0] block;
    logic [CNT_W-1:0]       threshold;
  } monitor_cfg_t;

  // Beat configuration, loaded by the marked beat on its way into stage 3
  monitor_cfg_t cfg_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_s3.block <= MON_BLOCK_W'(MON_BLOCK_RESET);
      cfg_s3.threshold <= XCORR_THR_RESET;
    end else if (beat_valid_s2 && beat_mark_s2) begin
      cfg_s3.block <= in_cfg.mon_block;
      cfg_s3.threshold <= in_cfg.xcorr_thr;
    end
  end

  // Beat sums over the lanes: power of x and y and the cross term from stage 3,
  // squared distance of x and y from stage 5
  logic [LANES-1:0][3:0][POWER_IN_W-1:0] power_terms;
  logic [LANES-1:0][1:0][  ERR_IN_W-1:0] err_terms;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      power_terms[lane][3] = POWER_IN_W'(lane_monitor_pow_s3[0][lane]);
      power_terms[lane][2] = POWER_IN_W'(lane_monitor_pow_s3[1][lane]);
      power_terms[lane][1] = $unsigned(POWER_IN_W'(lane_monitor_xcorr_s3[lane].re));
      power_terms[lane][0] = $unsigned(POWER_IN_W'(lane_monitor_xcorr_s3[lane].im));
      err_terms[lane][1]   = ERR_IN_W'(lane_monitor_err_s5[0][lane]);
      err_terms[lane][0]   = ERR_IN_W'(lane_monitor_err_s5[1][lane]);
    end
  end

  logic power_valid;
  logic [3:0][POWER_OUT_W-1:0] power_sum;
  monitor_cfg_t power_cfg;
  logic err_valid;
  logic [1:0][ERR_OUT_W-1:0] err_sum;
  /* verilator lint_off UNUSEDSIGNAL */  // the error tree carries no side word
  logic err_side;
  /* verilator lint_on UNUSEDSIGNAL */

  lth_eq_sum_tree #(
      .COUNT (LANES),
      .PARTS (4),
      .IN_W  (POWER_IN_W),
      .SIDE_W($bits(monitor_cfg_t))
  ) u_power_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid_s3),
      .in_term  (power_terms),
      .in_side  (cfg_s3),
      .out_valid(power_valid),
      .out_sum  (power_sum),
      .out_side (power_cfg)
  );

  lth_eq_sum_tree #(
      .COUNT (LANES),
      .PARTS (2),
      .IN_W  (ERR_IN_W),
      .SIDE_W(1)
  ) u_err_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid_s5),
      .in_term  (err_terms),
      .in_side  (1'b0),
      .out_valid(err_valid),
      .out_sum  (err_sum),
      .out_side (err_side)
  );

  // The power sums wait two cycles for the error sums of the same beat
  logic power_delay_valid;
  logic [1:0][3:0][POWER_OUT_W-1:0] power_delay_sum;
  monitor_cfg_t power_delay_cfg[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_delay_valid <= 1'b0;
    end else begin
      power_delay_valid <= power_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid) begin
      power_delay_sum[0] <= power_sum;
      power_delay_cfg[0] <= power_cfg;
    end
    if (power_delay_valid) begin
      power_delay_sum[1] <= power_delay_sum[0];
      power_delay_cfg[1] <= power_delay_cfg[0];
    end
  end

  // Block accumulators. Every beat sum is non-negative or fits its beat width,
  // so we keep only those bits.
  /* verilator lint_off UNUSEDSIGNAL */  // sign copies above the beat widths
  logic [POLS-1:0][POW_BEAT_W-1:0] beat_pow;
  logic [POLS-1:0][ERR_BEAT_W-1:0] beat_err;
  logic signed [XCORR_BEAT_W-1:0] beat_xcorr[2];
  /* verilator lint_on UNUSEDSIGNAL */
  monitor_cfg_t beat_cfg;
  logic [COUNT_W-1:0] block_count;
  logic [LEVEL_W-1:0] block_level;
  logic block_end;
  logic [POLS-1:0][POW_ACC_W-1:0] acc_pow;
  logic [POLS-1:0][ERR_ACC_W-1:0] acc_err;
  logic signed [XCORR_ACC_W-1:0] acc_xcorr[2];
  logic [POLS-1:0][POW_ACC_W-1:0] acc_pow_next;
  logic [POLS-1:0][ERR_ACC_W-1:0] acc_err_next;
  logic signed [XCORR_ACC_W-1:0] acc_xcorr_next[2];

  assign beat_pow[0] = power_delay_sum[1][3][POW_BEAT_W-1:0];
  assign beat_pow[1] = power_delay_sum[1][2][POW_BEAT_W-1:0];
  assign beat_xcorr[0] = $signed(power_delay_sum[1][1][XCORR_BEAT_W-1:0]);
  assign beat_xcorr[1] = $signed(power_delay_sum[1][0][XCORR_BEAT_W-1:0]);
  assign beat_err[0] = err_sum[1][ERR_BEAT_W-1:0];
  assign beat_err[1] = err_sum[0][ERR_BEAT_W-1:0];
  assign beat_cfg = power_delay_cfg[1];

  assign block_level = LEVEL_W'(1) << beat_cfg.block;
  assign block_end = LEVEL_W'(block_count) + 1'b1 >= block_level;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      acc_pow_next[pol] = acc_pow[pol] + POW_ACC_W'(beat_pow[pol]);
      acc_err_next[pol] = acc_err[pol] + ERR_ACC_W'(beat_err[pol]);
    end
    for (int part = 0; part < 2; part++) begin
      acc_xcorr_next[part] = acc_xcorr[part] + XCORR_ACC_W'(beat_xcorr[part]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= '0;
      acc_pow <= '0;
      acc_err <= '0;
      acc_xcorr[0] <= '0;
      acc_xcorr[1] <= '0;
    end else if (err_valid && block_end) begin
      block_count <= '0;
      acc_pow <= '0;
      acc_err <= '0;
      acc_xcorr[0] <= '0;
      acc_xcorr[1] <= '0;
    end else if (err_valid) begin
      block_count <= block_count + 1'b1;
      acc_pow <= acc_pow_next;
      acc_err <= acc_err_next;
      acc_xcorr <= acc_xcorr_next;
    end
  end

  // Block totals
  logic total_valid;
  logic [POLS-1:0][POW_ACC_W-1:0] total_pow;
  logic [POLS-1:0][ERR_ACC_W-1:0] total_err;
  logic signed [XCORR_ACC_W-1:0] total_xcorr[2];
  monitor_cfg_t total_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_valid <= 1'b0;
    end else begin
      total_valid <= err_valid & block_end;
    end
  end

  always_ff @(posedge clk) begin
    if (err_valid && block_end) begin
      total_pow   <= acc_pow_next;
      total_err   <= acc_err_next;
      total_xcorr <= acc_xcorr_next;
      total_cfg   <= beat_cfg;
    end
  end

  // Scaling and limit of power and error, magnitude sum of the cross term
  logic scaled_valid;
  logic [POLS-1:0][CNT_W-1:0] scaled_pow;
  logic [POLS-1:0][CNT_W-1:0] scaled_err;
  logic [XCORR_ACC_W:0] scaled_xcorr_sum;
  monitor_cfg_t scaled_cfg;
  logic [XCORR_ACC_W:0] xcorr_magnitude[2];
  logic [POLS-1:0][POW_ACC_W-1:0] pow_shifted;
  logic [POLS-1:0][ERR_ACC_W-1:0] err_shifted;
  logic [POLS-1:0][CNT_W-1:0] pow_limited;
  logic [POLS-1:0][CNT_W-1:0] err_limited;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      pow_shifted[pol] = total_pow[pol] >> total_cfg.block;
      err_shifted[pol] = total_err[pol] >> (ERR_SCALE + int'(total_cfg.block));
      pow_limited[pol] = pow_shifted[pol][CNT_W-1:0];
      err_limited[pol] = err_shifted[pol][CNT_W-1:0];
      if (|pow_shifted[pol][POW_ACC_W-1:CNT_W]) begin
        pow_limited[pol] = '1;
      end
      if (|err_shifted[pol][ERR_ACC_W-1:CNT_W]) begin
        err_limited[pol] = '1;
      end
    end
    for (int part = 0; part < 2; part++) begin
      if (total_xcorr[part] < 0) begin
        xcorr_magnitude[part] = $unsigned(-(XCORR_ACC_W + 1)'(total_xcorr[part]));
      end else begin
        xcorr_magnitude[part] = $unsigned((XCORR_ACC_W + 1)'(total_xcorr[part]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= total_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (total_valid) begin
      for (int pol = 0; pol < POLS; pol++) begin
        scaled_pow[pol] <= pow_limited[pol];
        scaled_err[pol] <= err_limited[pol];
      end
      scaled_xcorr_sum <= xcorr_magnitude[0] + xcorr_magnitude[1];
      scaled_cfg <= total_cfg;
    end
  end

  // Results, held until the next block ends
  logic [XCORR_ACC_W:0] xcorr_shifted;
  logic xcorr_over;
  logic [CNT_W-1:0] xcorr_limited;
  logic xcorr_above;

  assign xcorr_shifted = scaled_xcorr_sum >> scaled_cfg.block;
  assign xcorr_over = |xcorr_shifted[XCORR_ACC_W:CNT_W];
  assign xcorr_limited = xcorr_over ? '1 : xcorr_shifted[CNT_W-1:0];

  // We compare the low bits beside the overflow test rather than the limited
  // value, so the limit's mux stays out of the compare path. A limited value
  // is above every threshold but the largest.
  assign xcorr_above = xcorr_over ? ~&scaled_cfg.threshold :
      xcorr_shifted[CNT_W-1:0] > scaled_cfg.threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_regs_valid <= 1'b0;
      monitor_regs_xcorr_high <= 1'b0;
      monitor_regs_pow <= '0;
      monitor_regs_err <= '0;
      monitor_regs_xcorr <= '0;
    end else begin
      monitor_regs_valid <= scaled_valid;
      monitor_regs_xcorr_high <= scaled_valid && xcorr_above;
      if (scaled_valid) begin
        monitor_regs_pow   <= scaled_pow;
        monitor_regs_err   <= scaled_err;
        monitor_regs_xcorr <= xcorr_limited;
      end
    end
  end

endmodule
