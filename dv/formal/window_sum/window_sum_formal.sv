// Formal harness: lth_window_sum against a direct centred sum over the stream
module window_sum_formal #(
    parameter int LANES  = 4,
    parameter int TERM_W = 3,
    parameter int SUM_W  = 5,
    parameter int HALF_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic signed [LANES-1:0][TERM_W-1:0] term,
    input logic [HALF_W-1:0] half
);

  localparam int LATENCY = 4;

  typedef logic [SUM_W-1:0] word_t;

  logic dut_valid;
  logic signed [LANES-1:0][SUM_W-1:0] dut_sum;

  lth_window_sum #(
      .LANES (LANES),
      .TERM_W(TERM_W),
      .SUM_W (SUM_W),
      .HALF_W(HALF_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid),
      .in_term(term),
      .in_half(half),
      .out_valid(dut_valid),
      .out_sum(dut_sum)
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

  // h never exceeds LANES-1
  always_comb begin
    if (valid) begin
      assume (half <= HALF_W'(LANES - 1));
    end
  end

  // The last two beats, zero before reset
  logic seen;
  logic signed [LANES-1:0][TERM_W-1:0] term_before;
  logic signed [LANES-1:0][TERM_W-1:0] term_twice_before;
  logic [HALF_W-1:0] half_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
      term_before <= '0;
      term_twice_before <= '0;
      half_before <= '0;
    end else if (valid) begin
      seen <= 1'b1;
      term_before <= term;
      term_twice_before <= term_before;
      half_before <= half;
    end
  end

  // Window of the previous beat, once the current one has arrived
  word_t [LANES-1:0] window;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window[lane] = '0;
      for (int offset = -(LANES - 1); offset <= LANES - 1; offset++) begin
        int position;
        logic signed [TERM_W-1:0] value;
        position = lane + offset;
        if (position < 0) begin
          value = term_twice_before[position+LANES];
        end else if (position < LANES) begin
          value = term_before[position];
        end else begin
          value = term[position-LANES];
        end
        if (offset <= int'(half_before) && -offset <= int'(half_before)) begin
          window[lane] = window[lane] + SUM_W'(value);
        end
      end
    end
  end

  logic [LATENCY-1:0] expect_valid;
  word_t [LATENCY-1:0][LANES-1:0] expect_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[LATENCY-2:0], valid && seen};
    end
  end

  always_ff @(posedge clk) begin
    expect_sum <= {expect_sum[LATENCY-2:0], window};
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (dut_valid == expect_valid[LATENCY-1]);
      if (dut_valid) begin
        assert (dut_sum == expect_sum[LATENCY-1]);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n && dut_valid) begin
      cover (expect_sum[LATENCY-1][0] == word_t'(7));
    end
  end

endmodule
