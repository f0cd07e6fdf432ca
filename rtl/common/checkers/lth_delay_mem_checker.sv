// Assertions of the delay line, bound into every instance
module lth_delay_mem_checker #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data
);

  localparam int SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Valid beats by cycle slot, read back DEPTH cycles later
  logic [DEPTH-1:0] valid_history;
  logic [SLOT_W-1:0] slot;
  logic [WIDTH-1:0] beats[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      slot <= '0;
    end else begin
      valid_history <= DEPTH'({valid_history, in_valid});
      slot <= (slot == SLOT_W'(DEPTH - 1)) ? '0 : slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      beats[slot] <= in_data;
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[DEPTH-1]);

  a_same_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == beats[slot]);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_delay_mem lth_delay_mem_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_delay_mem_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);
