// Saturating counters, sticky bits and interrupt of the equalizer registers
module lth_eq_regs_stats #(
    parameter int LANES = 128,
    parameter int STICKY_W = 4,
    localparam int SAT_COUNT_W = $clog2(LANES + 1)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                in_clear,
    input  logic                                                in_update,
    input  logic                                                in_valid,
    input  logic [ lth_eq_pkg::POLS-1:0][      SAT_COUNT_W-1:0] in_sat_count,
    input  logic [         STICKY_W-1:0]                        in_events,
    input  logic [         STICKY_W-1:0]                        in_sticky_clear,
    input  logic [         STICKY_W-1:0]                        in_irq_mask,
    output logic [lth_eq_pkg::CNT_W-1:0]                        out_cnt_updates,
    output logic [ lth_eq_pkg::POLS-1:0][lth_eq_pkg::CNT_W-1:0] out_cnt_sat,
    output logic [         STICKY_W-1:0]                        out_sticky,
    output logic                                                out_irq
);

  import lth_eq_pkg::*;

  logic [CNT_W-1:0] updates;
  logic [CNT_W:0] updates_total;
  logic [CNT_W-1:0] updates_next;

  logic [POLS-1:0][CNT_W-1:0] saturated;
  logic [POLS-1:0][CNT_W:0] saturated_total;
  logic [POLS-1:0][CNT_W-1:0] saturated_next;

  logic [STICKY_W-1:0] sticky;

  // Tap updates
  assign updates_total = {1'b0, updates} + (CNT_W + 1)'(in_update);
  assign updates_next  = updates_total[CNT_W] ? '1 : updates_total[CNT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updates <= '0;
    end else if (in_clear | in_update) begin
      updates <= in_clear ? '0 : updates_next;
    end
  end

  // Saturated output samples
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    assign saturated_total[pol] = {1'b0, saturated[pol]} + (CNT_W + 1)'(in_sat_count[pol]);
    assign saturated_next[pol] = saturated_total[pol][CNT_W] ? '1 : saturated_total[pol][CNT_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        saturated[pol] <= '0;
      end else if (in_clear | in_valid) begin
        saturated[pol] <= in_clear ? '0 : saturated_next[pol];
      end
    end
  end

  // Sticky bits, a new event wins over its clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky <= '0;
    end else if ((|in_sticky_clear) | (|in_events)) begin
      sticky <= (sticky & ~in_sticky_clear) | in_events;
    end
  end

  assign out_cnt_updates = updates;
  assign out_cnt_sat     = saturated;
  assign out_sticky      = sticky;
  assign out_irq         = |(sticky & in_irq_mask);

endmodule
