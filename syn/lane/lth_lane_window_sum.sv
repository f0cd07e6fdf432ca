// Stage-2 window sum of one component across LANES lanes between registers
module lth_lane_window_sum #(
    parameter int LANES = 128
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic signed [LANES-1:0][20:0] in_term,
    input  logic        [      4:0]       in_half,
    output logic                          out_valid,
    output logic signed [LANES-1:0][26:0] out_sum
);

  logic                          valid_q;
  logic signed [LANES-1:0][20:0] term_q;
  logic        [      4:0]       half_q;

  always_ff @(posedge clk) begin
    valid_q <= in_valid;
    term_q  <= in_term;
    half_q  <= in_half;
  end

  lth_window_sum #(
      .LANES (LANES),
      .TERM_W(21),
      .SUM_W (27),
      .HALF_W(5)
  ) u_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q),
      .in_term  (term_q),
      .in_half  (half_q),
      .out_valid(out_valid),
      .out_sum  (out_sum)
  );

endmodule
