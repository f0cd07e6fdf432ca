// One-beat hold at a window point: releases the previous beat when the next arrives
module lth_beat_hold #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  logic             primed;
  logic [WIDTH-1:0] held;

  // The first beat after reset has no predecessor to release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed <= 1'b0;
    end else if (in_valid) begin
      primed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held <= in_data;
    end
  end

  assign out_valid = in_valid & primed;
  assign out_data  = held;

endmodule
