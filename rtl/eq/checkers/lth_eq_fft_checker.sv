// Assertions of the transform, bound into every instance
module lth_eq_fft_checker
  import lth_eq_pkg::*;
#(
    parameter int POINTS  = 512,
    parameter int LATENCY = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      in_mark,
    input lth_eq_cplx_t [POINTS-1:0] in_data,
    input logic                      out_valid,
    input logic                      out_mark,
    input lth_eq_cplx_t [POINTS-1:0] out_data
);

  // Valid and mark of the beats that entered since reset
  logic [LATENCY-1:0] valid_history;
  logic [LATENCY-1:0] mark_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history  <= '0;
    end else begin
      valid_history <= LATENCY'({valid_history, in_valid});
      mark_history  <= LATENCY'({mark_history, in_valid & in_mark});
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[LATENCY-1]);

  a_mark_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_mark == mark_history[LATENCY-1]);

  a_mark_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_mark |-> out_valid);

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_mark, in_data}
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, out_valid, out_mark}
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_fft lth_eq_fft_checker #(
    .POINTS (POINTS),
    .LATENCY(2 * $clog2(POINTS) - 2)
) u_fft_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_mark  (in_mark),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_mark (out_mark),
    .out_data (out_data)
);
