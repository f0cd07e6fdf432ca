// Assertions of the transform, bound into every instance. Each column is
// checked against the specification's arithmetic on its own input.
module lth_eq_fft_checker
  import lth_eq_pkg::*;
#(
    parameter int POINTS  = 512,
    parameter int LATENCY = 16,
    parameter bit INVERSE = 1'b0,
    parameter logic [31:0] SCALED = '0,
    localparam int STAGES = $clog2(POINTS)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      in_mark,
    input lth_eq_cplx_t [POINTS-1:0] in_data,
    input logic                      out_valid,
    input logic                      out_mark,
    input lth_eq_cplx_t [POINTS-1:0] out_data,
    input logic         [STAGES:0]             column_valid,
    input lth_eq_cplx_t [STAGES:0][POINTS-1:0] column_data
);

  // The inverse of a build has N/2 points
  localparam int N = INVERSE ? 2 * POINTS : POINTS;

  typedef struct packed {
    longint re;
    longint im;
  } wide_t;

  // TW(m), rounded to nearest with halves away from zero
  function automatic longint round_away(real value);
    return (value < 0.0) ? -longint'($rtoi(-value + 0.5)) : longint'($rtoi(value + 0.5));
  endfunction

  // The table is filled once, so that no beat pays for cos and sin
  wide_t twiddles[N];

  initial begin
    for (int m = 0; m < N; m++) begin
      real angle;

      angle = 2.0 * 3.14159265358979323846 * real'(m) / real'(N);
      twiddles[m].re = round_away(65536.0 * $cos(angle));
      twiddles[m].im = round_away(-65536.0 * $sin(angle));
    end
  end

  function automatic wide_t twiddle(int m);
    return twiddles[m%N];
  endfunction

  // The unit tests also build other halvings, so the column's own SCALED bit
  // is used here. The equalizer's choice of columns is checked at its top.
  function automatic int scale(logic [4:0] column);
    return SCALED[column] ? 1 : 0;
  endfunction

  function automatic logic signed [FFT_W-1:0] round_sat(longint value, int shift);
    longint rounded;

    rounded = (shift == 0) ? value : (value + (longint'(1) <<< (shift - 1))) >>> shift;
    if (rounded > longint'((1 << (FFT_W - 1)) - 1)) begin
      return FFT_W'((1 << (FFT_W - 1)) - 1);
    end else if (rounded < -longint'(1 << (FFT_W - 1))) begin
      return FFT_W'(-(1 << (FFT_W - 1)));
    end
    return FFT_W'(rounded);
  endfunction

  function automatic wide_t product(wide_t b, wide_t t);
    wide_t result;

    result.re = b.re * t.re - b.im * t.im;
    result.im = b.re * t.im + b.im * t.re;
    return result;
  endfunction

  // One column of the specification's transform
  function automatic lth_eq_cplx_t [POINTS-1:0] column_ref(int column,
                                                           lth_eq_cplx_t [POINTS-1:0] v);
    lth_eq_cplx_t [POINTS-1:0] result;
    int h;
    int c;

    h = INVERSE ? (1 << column) : (POINTS >> (column + 1));
    c = scale(5'(column));
    for (int g = 0; g < POINTS; g += 2 * h) begin
      for (int j = 0; j < h; j++) begin
        wide_t a;
        wide_t b;
        wide_t t;
        wide_t bt;

        a.re = longint'(v[g+j].re);
        a.im = longint'(v[g+j].im);
        b.re = longint'(v[g+j+h].re);
        b.im = longint'(v[g+j+h].im);
        if (INVERSE) begin
          t = twiddle(j * N / (2 * h));
          t.im = -t.im;
          bt = product(b, t);
          result[g+j].re = round_sat((a.re <<< 16) + bt.re, 16 + c);
          result[g+j].im = round_sat((a.im <<< 16) + bt.im, 16 + c);
          result[g+j+h].re = round_sat((a.re <<< 16) - bt.re, 16 + c);
          result[g+j+h].im = round_sat((a.im <<< 16) - bt.im, 16 + c);
        end else begin
          wide_t d;

          d.re = a.re - b.re;
          d.im = a.im - b.im;
          bt = product(d, twiddle(j * (1 << column)));
          result[g+j].re = round_sat(a.re + b.re, c);
          result[g+j].im = round_sat(a.im + b.im, c);
          result[g+j+h].re = round_sat(bt.re, 16 + c);
          result[g+j+h].im = round_sat(bt.im, 16 + c);
        end
      end
    end
    return result;
  endfunction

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

  // Reference of each column's input, one and two cycles on. The two
  // quarter-turn columns take one cycle, the others two.
  for (genvar column = 0; column < STAGES; column++) begin : g_column
    localparam bit FAST = INVERSE ? (column <= 1) : (column >= STAGES - 2);

    lth_eq_cplx_t [POINTS-1:0] expected_d1;
    lth_eq_cplx_t [POINTS-1:0] expected_d2;
    logic [1:0] entered;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entered <= '0;
      end else begin
        entered <= {entered[0], column_valid[column]};
      end
    end

    always_ff @(posedge clk) begin
      if (column_valid[column]) begin
        expected_d1 <= column_ref(column, column_data[column]);
      end
      expected_d2 <= expected_d1;
    end

    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
    a_column_arithmetic :
    assert property (@(posedge clk) disable iff (!rst_n) column_valid[column+1] |->
        entered[FAST ? 0 : 1] && column_data[column+1] == (FAST ? expected_d1 : expected_d2));
    /* verilator lint_on SYNCASYNCNET */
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
    .LATENCY(2 * $clog2(POINTS) - 2),
    .INVERSE(INVERSE),
    .SCALED (SCALED)
) u_fft_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_mark  (in_mark),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_mark (out_mark),
    .out_data (out_data),
    .column_valid(column_valid),
    .column_data(column_data)
);
