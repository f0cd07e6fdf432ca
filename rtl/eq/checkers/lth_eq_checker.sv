// Assertions of lth_eq: both polarizations in lockstep and the fixed latency
module lth_eq_checker
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic            out_valid,
    input logic [POLS-1:0] fft_filter_valid,
    input logic [POLS-1:0] fft_filter_mark,
    input logic [POLS-1:0] ifft_tracker_valid,
    input logic [POLS-1:0] ifft_tracker_mark
);

  localparam int LATENCY = latency(LANES);

  // Accepted beats shifted along by cycle
  logic [LATENCY:1] accepted_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_pipe <= '0;
    end else begin
      accepted_pipe <= {accepted_pipe[LATENCY-1:1], in_valid};
    end
  end

  a_lockstep_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_filter_valid[1] == fft_filter_valid[0] && fft_filter_mark[1] == fft_filter_mark[0]);

  a_lockstep_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifft_tracker_valid[1] == ifft_tracker_valid[0] &&
      ifft_tracker_mark[1] == ifft_tracker_mark[0]);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == accepted_pipe[LATENCY]);

endmodule

bind lth_eq lth_eq_checker #(
    .LANES(LANES)
) u_lth_eq_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in_valid),
    .out_valid         (out_valid),
    .fft_filter_valid  (fft_filter_valid),
    .fft_filter_mark   (fft_filter_mark),
    .ifft_tracker_valid(ifft_tracker_valid),
    .ifft_tracker_mark (ifft_tracker_mark)
);
