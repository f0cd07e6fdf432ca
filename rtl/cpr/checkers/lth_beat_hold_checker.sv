// Assertions of the beat hold, bound into every instance
module lth_beat_hold_checker #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data
);

  logic seen;
  logic [WIDTH-1:0] previous;

  // Last accepted beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (in_valid) begin
      seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      previous <= in_data;
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_release_with_next :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (in_valid && seen));

  a_release_previous :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == previous);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_beat_hold lth_beat_hold_checker #(
    .WIDTH(WIDTH)
) u_beat_hold_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data)
);
