// One column of a radix-2 transform: POINTS/2 butterflies at the column's half
// span, each with its own constant twiddle. A column whose twiddles are all 1
// or a quarter turn takes one cycle, any other takes two.
module lth_eq_fft_column
  import lth_eq_pkg::*;
#(
    parameter int POINTS = 512,
    parameter bit INVERSE = 1'b0,
    parameter int COLUMN = 0,
    parameter bit HALVE = 1'b0,
    localparam int STAGES = $clog2(POINTS),
    localparam bit FAST = INVERSE ? (COLUMN <= 1) : (COLUMN >= STAGES - 2),
    localparam int LATENCY = FAST ? 1 : 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic                      in_mark,
    input  lth_eq_cplx_t [POINTS-1:0] in_data,
    output logic                      out_valid,
    output logic                      out_mark,
    output lth_eq_cplx_t [POINTS-1:0] out_data
);

  // Decimation in frequency narrows the span column by column, decimation in time widens it
  localparam int HALF_SPAN = INVERSE ? (1 << COLUMN) : (POINTS >> (COLUMN + 1));

  // Twiddle of butterfly j in a group, as an index into the 512-point table
  function automatic int twiddle_index(int j);
    if (INVERSE) begin
      return j * (TW_POINTS / (2 * HALF_SPAN));
    end
    return (j << COLUMN) * (TW_POINTS / POINTS);
  endfunction

  // Valid and mark
  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0] mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      mark_q  <= '0;
    end else begin
      valid_q <= LATENCY'({valid_q, in_valid});
      mark_q  <= LATENCY'({mark_q, in_valid & in_mark});
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_mark  = mark_q[LATENCY-1];

  // Butterflies
  for (genvar butterfly = 0; butterfly < POINTS / 2; butterfly++) begin : g_butterfly
    localparam int J = butterfly % HALF_SPAN;
    localparam int TOP = (butterfly / HALF_SPAN) * 2 * HALF_SPAN + J;
    localparam int BOTTOM = TOP + HALF_SPAN;

    lth_eq_fft_butterfly #(
        .INVERSE(INVERSE),
        .FAST   (FAST),
        .HALVE  (HALVE),
        .TWIDDLE(lth_eq_twiddle_pkg::TWIDDLE[twiddle_index(J)])
    ) u_butterfly (
        .clk      (clk),
        .in_valid (in_valid),
        .mid_valid(valid_q[0]),
        .in_a     (in_data[TOP]),
        .in_b     (in_data[BOTTOM]),
        .out_a    (out_data[TOP]),
        .out_b    (out_data[BOTTOM])
    );
  end

endmodule
