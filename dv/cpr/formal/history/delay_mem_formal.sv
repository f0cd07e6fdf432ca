// Formal harness: lth_delay_mem delays valid and data by exactly DEPTH cycles
module delay_mem_formal #(
    parameter int WIDTH = 3,
    parameter int DEPTH = 5
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [WIDTH-1:0] data
);

  logic dut_valid;
  logic [WIDTH-1:0] dut_data;

  lth_delay_mem #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid),
      .in_data(data),
      .out_valid(dut_valid),
      .out_data(dut_data)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Reference line of DEPTH registers
  logic [DEPTH-1:0] line_valid;
  logic [DEPTH-1:0][WIDTH-1:0] line_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= DEPTH'({line_valid, valid});
    end
  end

  always_ff @(posedge clk) begin
    line_data <= (DEPTH * WIDTH)'({line_data, data});
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (dut_valid == line_valid[DEPTH-1]);
      if (dut_valid) begin
        assert (dut_data == line_data[DEPTH-1]);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (dut_valid && dut_data == '1);
    end
  end

endmodule
