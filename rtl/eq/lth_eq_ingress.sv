// Input register and history of the equalizer. Every accepted beat is
// registered with its mark and placed behind the beat before it to form the
// overlap-save block. The history flag is clear after reset, so the first
// beat's block reads zero in its first half. The gradient positions of the
// block wait in a memory delay line and reach the tap engine with the beat's
// errors.
module lth_eq_ingress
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
    output logic ingress_fft_valid_s1,
    output logic ingress_fft_mark_s1,
    output lth_eq_smp_t [POLS-1:0][N-1:0] ingress_fft_block_s1,
    output logic ingress_adapt_valid,
    output lth_eq_smp_t [POLS-1:0][SPAN-1:0] ingress_adapt_smp
);

  localparam int HALF = N / 2;
  localparam int FIRST = grad_first(LANES);
  localparam int LINE_DEPTH = t_error(LANES) - L_INGRESS;

  typedef lth_eq_smp_t [POLS-1:0][HALF-1:0] half_t;
  typedef lth_eq_smp_t [POLS-1:0][SPAN-1:0] grad_t;

  // Input register and history
  logic  valid_s1;
  logic  mark_s1;
  logic  history_s1;
  half_t current_s1;
  half_t previous_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      history_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      if (in_valid) begin
        history_s1 <= 1'b1;
      end
    end
  end

  // The first beat after reset pushes zeros into the history
  always_ff @(posedge clk) begin
    if (in_valid) begin
      mark_s1 <= in_mark;
      current_s1 <= in_smp;
      for (int pol = 0; pol < POLS; pol++) begin
        for (int i = 0; i < HALF; i++) begin
          previous_s1[pol][i] <= history_s1 ? current_s1[pol][i] : '0;
        end
      end
    end
  end

  // Overlap-save block
  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      ingress_fft_block_s1[pol] = {current_s1[pol], previous_s1[pol]};
    end
  end

  assign ingress_fft_valid_s1 = valid_s1;
  assign ingress_fft_mark_s1  = valid_s1 & mark_s1;

  // Gradient samples
  grad_t grad_s1;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      grad_s1[pol] = ingress_fft_block_s1[pol][FIRST+:SPAN];
    end
  end

  lth_delay_mem #(
      .WIDTH($bits(grad_t)),
      .DEPTH(LINE_DEPTH)
  ) u_grad_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s1),
      .in_data  (grad_s1),
      .out_valid(ingress_adapt_valid),
      .out_data (ingress_adapt_smp)
  );

endmodule
