// Assertions of the sliding-window sum, bound into every instance
module lth_window_sum_checker #(
    parameter int LANES   = 128,
    parameter int TERM_W  = 18,
    parameter int SUM_W   = 26,
    parameter int HALF_W  = 7,
    parameter int GROUPS  = 1,
    parameter int LATENCY = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic signed [ LANES-1:0][ TERM_W-1:0] in_term,
    input logic        [HALF_W-1:0]              in_half,
    input logic                                  out_valid,
    input logic signed [ LANES-1:0][  SUM_W-1:0] out_sum,
    /* verilator lint_off UNUSEDSIGNAL */  // a single lane group has no copies to compare
    input logic        [GROUPS-1:0][  SUM_W-1:0] base_copies,
    input logic        [GROUPS-1:0][LATENCY-2:0] valid_copies
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [HALF_W-1:0] LAST_HALF = HALF_W'(LANES - 1);

  logic seen;
  logic [LATENCY-1:0] release_history;

  // Releases expected from the beats seen since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen            <= 1'b0;
      release_history <= '0;
    end else begin
      if (in_valid) begin
        seen <= 1'b1;
      end
      release_history <= {release_history[LATENCY-2:0], in_valid & seen};
    end
  end

  // Direct centred sum of the previous beat once the current one arrives,
  // with terms before reset taken as zero
  typedef logic [SUM_W-1:0] word_t;

  logic signed [LANES-1:0][TERM_W-1:0] term_before;
  logic signed [LANES-1:0][TERM_W-1:0] term_twice_before;
  logic [HALF_W-1:0] half_before;
  word_t [LANES-1:0] window;
  word_t [LATENCY-1:0][LANES-1:0] expect_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_before <= '0;
      term_twice_before <= '0;
      half_before <= '0;
    end else if (in_valid) begin
      term_before <= in_term;
      term_twice_before <= term_before;
      half_before <= in_half;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window[lane] = '0;
      for (int offset = -int'(half_before); offset <= int'(half_before); offset++) begin
        int position;
        position = lane + offset;
        if (position < 0 && position + LANES >= 0) begin
          window[lane] = window[lane] + SUM_W'($signed(term_twice_before[position+LANES]));
        end else if (position < LANES) begin
          window[lane] = window[lane] + SUM_W'($signed(term_before[position]));
        end else if (position < 2 * LANES) begin
          window[lane] = window[lane] + SUM_W'($signed(in_term[position-LANES]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_sum <= {expect_sum[LATENCY-2:0], window};
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_direct_sum :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_sum == expect_sum[LATENCY-1]);

  a_release_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == release_history[LATENCY-1]);

  // Only a half width that can exceed the beat needs the range check
  if ((1 << HALF_W) > LANES) begin : g_half_range
    a_half_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_half <= LAST_HALF);
  end

  a_term_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_term, in_half}
  ));

  a_sum_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_sum));

  a_valid_known :
  assert property (@(posedge clk) !$isunknown(out_valid));

  // Register copies of each lane group agree
  for (genvar g = 1; g < GROUPS; g++) begin : g_copies
    a_base_copy :
    assert property (@(posedge clk) disable iff (!rst_n) base_copies[g] == base_copies[0]);

    a_valid_copy :
    assert property (@(posedge clk) disable iff (!rst_n) valid_copies[g] == valid_copies[0]);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_window_sum lth_window_sum_checker #(
    .LANES  (LANES),
    .TERM_W (TERM_W),
    .SUM_W  (SUM_W),
    .HALF_W (HALF_W),
    .GROUPS (GROUPS),
    .LATENCY(LATENCY)
) u_window_sum_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_term     (in_term),
    .in_half     (in_half),
    .out_valid   (out_valid),
    .out_sum     (out_sum),
    .base_copies (base_q),
    .valid_copies(valid_q)
);
