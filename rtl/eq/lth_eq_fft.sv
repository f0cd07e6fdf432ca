// Fully parallel radix-2 transform of POINTS complex values, one beat a cycle.
// The forward transform decimates in frequency, taking natural order and
// giving bit-reversed bins, and the inverse decimates in time, taking
// bit-reversed bins and giving natural order. Bit s of SCALED halves column s.
// The general columns take two cycles and the two quarter-turn columns one.
module lth_eq_fft
  import lth_eq_pkg::*;
#(
    parameter int POINTS = 512,
    parameter bit INVERSE = 1'b0,
    parameter logic [31:0] SCALED = '0,
    localparam int STAGES = $clog2(POINTS)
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

  if (POINTS < 4 || POINTS > TW_POINTS || (POINTS & (POINTS - 1)) != 0) begin : g_points_check
    $error("lth_eq_fft takes POINTS as a power of two from 4 to %0d", TW_POINTS);
  end

  if ((SCALED >> STAGES) != 0) begin : g_scaled_check
    $error("lth_eq_fft: SCALED marks a column past the last one");
  end

  // Column boundaries
  logic         [STAGES:0]             column_valid;
  logic         [STAGES:0]             column_mark;
  lth_eq_cplx_t [STAGES:0][POINTS-1:0] column_data;

  assign column_valid[0] = in_valid;
  assign column_mark[0]  = in_mark;
  assign column_data[0]  = in_data;

  for (genvar column = 0; column < STAGES; column++) begin : g_column
    lth_eq_fft_column #(
        .POINTS (POINTS),
        .INVERSE(INVERSE),
        .COLUMN (column),
        .HALVE  (SCALED[column])
    ) u_column (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (column_valid[column]),
        .in_mark  (column_mark[column]),
        .in_data  (column_data[column]),
        .out_valid(column_valid[column+1]),
        .out_mark (column_mark[column+1]),
        .out_data (column_data[column+1])
    );
  end

  assign out_valid = column_valid[STAGES];
  assign out_mark  = column_mark[STAGES];
  assign out_data  = column_data[STAGES];

endmodule
