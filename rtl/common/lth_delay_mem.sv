// Fixed delay line of DEPTH cycles with a one-write one-read memory behind it.
// Valid bits live in reset flops; data lives in the memory and is not reset.
// This behavioral model stands in for the register file that synthesis maps
// the array onto.
module lth_delay_mem #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  logic [DEPTH:0] valid_pipe;

  assign valid_pipe[0] = in_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe[DEPTH:1] <= '0;
    end else begin
      valid_pipe[DEPTH:1] <= valid_pipe[DEPTH-1:0];
    end
  end

  assign out_valid = valid_pipe[DEPTH];

  if (DEPTH == 1) begin : g_register
    always_ff @(posedge clk) begin
      if (in_valid) begin
        out_data <= in_data;
      end
    end
  end else begin : g_memory
    localparam int ENTRIES = DEPTH - 1;
    localparam int PTR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

    logic [WIDTH-1:0] mem[ENTRIES];
    logic [PTR_W-1:0] pointer;

    // The pointer walks every cycle, so each entry is read back ENTRIES
    // cycles after it is written, then registered.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer <= '0;
      end else if (pointer == PTR_W'(unsigned'(ENTRIES - 1))) begin
        pointer <= '0;
      end else begin
        pointer <= pointer + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      mem[pointer] <= in_data;
    end

    always_ff @(posedge clk) begin
      out_data <= mem[pointer];
    end
  end

endmodule
