// Assertions of the tracker monitors: every held result follows its block's totals
module lth_eq_monitor_checker
  import lth_eq_pkg::*;
#(
    parameter int POW_ACC_W   = 37,
    parameter int ERR_ACC_W   = 57,
    parameter int XCORR_ACC_W = 38,
    parameter int ERR_SCALE   = 16
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic        [       POLS-1:0][POW_ACC_W-1:0] total_pow,
    input logic        [       POLS-1:0][ERR_ACC_W-1:0] total_err,
    input logic signed [XCORR_ACC_W-1:0]                total_xcorr            [2],
    input logic        [MON_BLOCK_W-1:0]                total_block,
    input logic        [      CNT_W-1:0]                total_threshold,
    input logic                                         monitor_regs_valid,
    input logic        [       POLS-1:0][    CNT_W-1:0] monitor_regs_pow,
    input logic        [       POLS-1:0][    CNT_W-1:0] monitor_regs_err,
    input logic        [      CNT_W-1:0]                monitor_regs_xcorr,
    input logic                                         monitor_regs_xcorr_high
);

  // Wide enough for every total and the sum of both cross-term magnitudes
  localparam int RULE_W = 128;
  localparam logic [RULE_W-1:0] RESULT_MAX = RULE_W'({CNT_W{1'b1}});
  localparam int RESULTS_W = (2 * POLS + 1) * CNT_W;

  logic in_reset;

  assign in_reset = !rst_n;

  function automatic logic [CNT_W-1:0] saturate(logic [RULE_W-1:0] value);
    return (value > RESULT_MAX) ? '1 : value[CNT_W-1:0];
  endfunction

  function automatic logic [RULE_W-1:0] magnitude(logic signed [XCORR_ACC_W-1:0] value);
    logic signed [RULE_W-1:0] wide;
    wide = RULE_W'(value);
    return (wide < 0) ? $unsigned(-wide) : $unsigned(wide);
  endfunction

  // Results of the rule from the totals of the block that ended
  logic [POLS-1:0][CNT_W-1:0] rule_pow;
  logic [POLS-1:0][CNT_W-1:0] rule_err;
  logic [CNT_W-1:0] rule_xcorr;
  logic rule_high;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      rule_pow[pol] = saturate(RULE_W'(total_pow[pol]) >> total_block);
      rule_err[pol] = saturate(RULE_W'(total_err[pol]) >> (ERR_SCALE + int'(total_block)));
    end
    rule_xcorr = saturate((magnitude(total_xcorr[0]) + magnitude(total_xcorr[1])) >> total_block);
    rule_high  = rule_xcorr > total_threshold;
  end

  // The rule's results two cycles on, beside the held results
  logic [RESULTS_W-1:0] held_results;
  logic [1:0][RESULTS_W-1:0] rule_results;
  logic [1:0] rule_high_delay;

  assign held_results = {monitor_regs_pow, monitor_regs_err, monitor_regs_xcorr};

  always_ff @(posedge clk) begin
    rule_results[0] <= {rule_pow, rule_err, rule_xcorr};
    rule_results[1] <= rule_results[0];
    rule_high_delay <= {rule_high_delay[0], rule_high};
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset

  a_results_rule :
  assert property (@(posedge clk) disable iff (in_reset)
      monitor_regs_valid |-> held_results == rule_results[1]);

  a_high_rule :
  assert property (@(posedge clk) disable iff (in_reset)
      monitor_regs_valid |-> monitor_regs_xcorr_high == rule_high_delay[1]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_monitor lth_eq_monitor_checker #(
    .POW_ACC_W  (POW_ACC_W),
    .ERR_ACC_W  (ERR_ACC_W),
    .XCORR_ACC_W(XCORR_ACC_W),
    .ERR_SCALE  (ERR_SCALE)
) u_monitor_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .total_pow              (total_pow),
    .total_err              (total_err),
    .total_xcorr            (total_xcorr),
    .total_block            (total_cfg.block),
    .total_threshold        (total_cfg.threshold),
    .monitor_regs_valid     (monitor_regs_valid),
    .monitor_regs_pow       (monitor_regs_pow),
    .monitor_regs_err       (monitor_regs_err),
    .monitor_regs_xcorr     (monitor_regs_xcorr),
    .monitor_regs_xcorr_high(monitor_regs_xcorr_high)
);
