// Formal harness: lth_beat_hold releases the last accepted beat with the next one
module beat_hold_formal #(
    parameter int WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [WIDTH-1:0] data
);

  logic dut_valid;
  logic [WIDTH-1:0] dut_data;

  lth_beat_hold #(
      .WIDTH(WIDTH)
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

  // Previous accepted beat
  logic seen;
  logic [WIDTH-1:0] previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (valid) begin
      seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      previous <= data;
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (dut_valid == (valid && seen));
      if (dut_valid) begin
        assert (dut_data == previous);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (dut_valid && dut_data == '1);
    end
  end

endmodule
