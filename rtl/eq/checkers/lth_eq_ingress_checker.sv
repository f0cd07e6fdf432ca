// Assertions of lth_eq_ingress: the block of every beat and its gradient samples on their cycles
module lth_eq_ingress_checker
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128,
    localparam int N = points(LANES),
    localparam int SPAN = grad_span(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_mark,
    input lth_eq_smp_t [POLS-1:0][2*LANES-1:0] in_smp,
    input logic ingress_fft_valid_s1,
    input logic ingress_fft_mark_s1,
    input lth_eq_smp_t [POLS-1:0][N-1:0] ingress_fft_block_s1,
    input logic ingress_adapt_valid,
    input lth_eq_smp_t [POLS-1:0][SPAN-1:0] ingress_adapt_smp
);

  localparam int HALF = N / 2;
  localparam int FIRST = grad_first(LANES);
  localparam int GRAD_POINT = t_error(LANES);
  localparam int RING_W = $clog2(GRAD_POINT + 2);
  localparam int INDEX_W = 32;

  typedef lth_eq_smp_t [POLS-1:0][HALF-1:0] beat_t;
  typedef lth_eq_smp_t [POLS-1:0][N-1:0] block_t;
  typedef lth_eq_smp_t [POLS-1:0][SPAN-1:0] grad_t;

  // Beat numbers since reset
  logic [ INDEX_W-1:0] accepted;
  logic [ INDEX_W-1:0] delivered;
  logic [GRAD_POINT:1] accepted_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      delivered <= '0;
      accepted_pipe <= '0;
    end else begin
      if (in_valid) accepted <= accepted + 1'b1;
      if (ingress_adapt_valid) delivered <= delivered + 1'b1;
      accepted_pipe <= {accepted_pipe[GRAD_POINT-1:1], in_valid};
    end
  end

  // Block of the arriving beat, with zeros ahead of the first
  block_t arriving_block;
  grad_t arriving_grad;
  beat_t beats[4];
  logic marks[4];
  grad_t grads[2**RING_W];

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      arriving_block[pol] = {in_smp[pol], (accepted == 0) ? '0 : beats[2'(accepted-1'b1)][pol]};
      arriving_grad[pol]  = arriving_block[pol][FIRST+:SPAN];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      beats[2'(accepted)] <= in_smp;
      marks[2'(accepted)] <= in_mark;
      grads[RING_W'(accepted)] <= arriving_grad;
    end
  end

  // Block of the beat registered last cycle
  logic [INDEX_W-1:0] newest;
  block_t expected_block;

  assign newest = accepted - 1'b1;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      expected_block[pol] = {
        beats[2'(newest)][pol], (newest == 0) ? '0 : beats[2'(newest-1'b1)][pol]
      };
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_block_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_fft_valid_s1 == accepted_pipe[1]);

  a_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_fft_valid_s1 |-> ingress_fft_block_s1 == expected_block);

  a_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_fft_mark_s1 == (ingress_fft_valid_s1 && marks[2'(newest)]));

  a_grad_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_adapt_valid == accepted_pipe[GRAD_POINT]);

  a_grad :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_adapt_valid |-> ingress_adapt_smp == grads[RING_W'(delivered)]);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ingress_fft_valid_s1, ingress_adapt_valid}
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_ingress lth_eq_ingress_checker #(
    .LANES(LANES)
) u_ingress_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .in_valid            (in_valid),
    .in_mark             (in_mark),
    .in_smp              (in_smp),
    .ingress_fft_valid_s1(ingress_fft_valid_s1),
    .ingress_fft_mark_s1 (ingress_fft_mark_s1),
    .ingress_fft_block_s1(ingress_fft_block_s1),
    .ingress_adapt_valid (ingress_adapt_valid),
    .ingress_adapt_smp   (ingress_adapt_smp)
);
