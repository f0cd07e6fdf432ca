// Saturating pilot counters and phase-error monitor of one polarization
module lth_regs_stats #(
    parameter int INC_W = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic                           in_clear,
    input  logic                           in_period_end,
    input  logic [              INC_W-1:0] in_slips,
    input  logic [              INC_W-1:0] in_pilots,
    input  logic [              INC_W-1:0] in_errors,
    input  logic [lth_pkg::VAR_TERM_W-1:0] in_var_term,
    output logic [                   31:0] out_slip_count,
    output logic [                   31:0] out_pilot_count,
    output logic [                   31:0] out_error_count,
    output logic [                   31:0] out_var,
    output logic                           out_saturated
);

  localparam int COUNT_W = 32;

  logic [COUNT_W-1:0] slip_count;
  logic [COUNT_W-1:0] pilot_count;
  logic [COUNT_W-1:0] error_count;
  logic [COUNT_W-1:0] var_sum;
  logic [COUNT_W-1:0] var_value;

  logic [COUNT_W:0] slip_total;
  logic [COUNT_W:0] pilot_total;
  logic [COUNT_W:0] error_total;
  logic [COUNT_W:0] var_total;

  logic [COUNT_W-1:0] slip_next;
  logic [COUNT_W-1:0] pilot_next;
  logic [COUNT_W-1:0] error_next;
  logic [COUNT_W-1:0] var_next;

  logic slip_full;
  logic pilot_full;
  logic error_full;
  logic update;
  logic enable;

  // Sums with one carry bit
  assign slip_total = {1'b0, slip_count} + (COUNT_W + 1)'(in_slips);
  assign pilot_total = {1'b0, pilot_count} + (COUNT_W + 1)'(in_pilots);
  assign error_total = {1'b0, error_count} + (COUNT_W + 1)'(in_errors);
  assign var_total = {1'b0, var_sum} + (COUNT_W + 1)'(in_var_term);

  // Clamp at full scale
  assign slip_next = slip_total[COUNT_W] ? '1 : slip_total[COUNT_W-1:0];
  assign pilot_next = pilot_total[COUNT_W] ? '1 : pilot_total[COUNT_W-1:0];
  assign error_next = error_total[COUNT_W] ? '1 : error_total[COUNT_W-1:0];
  assign var_next = var_total[COUNT_W] ? '1 : var_total[COUNT_W-1:0];

  // Flag only events that find the counter already full
  assign slip_full = slip_total[COUNT_W];
  assign pilot_full = pilot_total[COUNT_W];
  assign error_full = error_total[COUNT_W];

  assign update = in_valid & ~in_clear;
  assign enable = in_valid | in_clear;
  assign out_saturated = update & (slip_full | pilot_full | error_full);

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_count  <= '0;
      pilot_count <= '0;
      error_count <= '0;
    end else if (enable) begin
      slip_count  <= in_clear ? '0 : slip_next;
      pilot_count <= in_clear ? '0 : pilot_next;
      error_count <= in_clear ? '0 : error_next;
    end
  end

  // Phase-error accumulator and period result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_sum <= '0;
    end else if (enable) begin
      var_sum <= (in_clear | in_period_end) ? '0 : var_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_value <= '0;
    end else if (in_clear | (in_valid & in_period_end)) begin
      var_value <= in_clear ? '0 : var_next;
    end
  end

  assign out_slip_count  = slip_count;
  assign out_pilot_count = pilot_count;
  assign out_error_count = error_count;
  assign out_var         = var_value;

endmodule
