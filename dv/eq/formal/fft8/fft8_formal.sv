// Formal harness: the inverse transform of LANES = 4 (M = 8 points), column by
// column, against a plain reference of the specification's inverse transform
module fft8_formal
  import lth_eq_pkg::*;
#(
    parameter int LANES = 4,
    parameter bit LAST_COLUMN = 1'b0,
    localparam int N = 4 * LANES,
    localparam int POINTS = N / 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_mark,
    input lth_eq_cplx_t [POINTS-1:0]  in_data
);

  localparam int COLUMNS = $clog2(POINTS);
  // inv_scaled from the specification's table
  localparam int SCALED_COLUMNS = (LANES == 4) ? 3 : (LANES == 8) ? 4 : (LANES == 16) ? 5 : 6;
  localparam int DELAY = 2 * COLUMNS - 2;

  typedef logic signed [63:0] value_t;

  typedef struct packed {
    value_t re;
    value_t im;
  } wide_t;

  // TW(m) = (round(2**16 cos(2 pi m / N)), round(-2**16 sin(2 pi m / N))),
  // halves away from zero
  typedef wide_t [N-1:0] table_t;

  function automatic value_t round_away(real value);
    return (value < 0.0) ? -value_t'($rtoi(-value + 0.5)) : value_t'($rtoi(value + 0.5));
  endfunction

  function automatic table_t twiddle_table();
    table_t result;

    for (int m = 0; m < N; m++) begin
      real angle;

      angle = 2.0 * 3.14159265358979323846 * real'(m) / real'(N);
      result[m].re = round_away(65536.0 * $cos(angle));
      result[m].im = round_away(-65536.0 * $sin(angle));
    end
    return result;
  endfunction

  localparam table_t TW = twiddle_table();

  // rnd(v, s) = floor((v + 2**(s-1)) / 2**s), then sat(., 20)
  function automatic logic signed [FFT_W-1:0] round_sat(value_t value, int shift);
    value_t rounded;

    rounded = (value + (value_t'(1) <<< (shift - 1))) >>> shift;
    if (rounded > value_t'((1 << (FFT_W - 1)) - 1)) begin
      return FFT_W'((1 << (FFT_W - 1)) - 1);
    end else if (rounded < -value_t'(1 << (FFT_W - 1))) begin
      return FFT_W'(-(1 << (FFT_W - 1)));
    end
    return FFT_W'(rounded);
  endfunction

  // One column of the decimation in time: half span h = 2**s, twiddle
  // conj(TW(j * N / (2h)))
  function automatic lth_eq_cplx_t [POINTS-1:0] column(int s, lth_eq_cplx_t [POINTS-1:0] v);
    lth_eq_cplx_t [POINTS-1:0] result;
    int h;
    int c;

    h = 1 << s;
    c = (s < SCALED_COLUMNS) ? 1 : 0;
    for (int g = 0; g < POINTS; g += 2 * h) begin
      for (int j = 0; j < h; j++) begin
        wide_t t;
        wide_t a;
        wide_t b;
        wide_t bt;

        t = TW[(j*N/(2*h))%N];
        t.im = -t.im;
        a.re = value_t'(v[g+j].re) <<< 16;
        a.im = value_t'(v[g+j].im) <<< 16;
        b.re = value_t'(v[g+j+h].re);
        b.im = value_t'(v[g+j+h].im);
        bt.re = b.re * t.re - b.im * t.im;
        bt.im = b.re * t.im + b.im * t.re;
        result[g+j].re = round_sat(a.re + bt.re, 16 + c);
        result[g+j].im = round_sat(a.im + bt.im, 16 + c);
        result[g+j+h].re = round_sat(a.re - bt.re, 16 + c);
        result[g+j+h].im = round_sat(a.im - bt.im, 16 + c);
      end
    end
    return result;
  endfunction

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

  logic                      out_valid;
  logic                      out_mark;
  lth_eq_cplx_t [POINTS-1:0] out_data;

  lth_eq_fft #(
      .POINTS (POINTS),
      .INVERSE(1'b1),
      .SCALED ((32'd1 << SCALED_COLUMNS) - 32'd1)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_mark  (in_mark),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_mark (out_mark),
      .out_data (out_data)
  );

  // Valid and mark of every beat, DELAY cycles on
  logic [DELAY:1] valid_history;
  logic [DELAY:1] mark_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history  <= '0;
    end else begin
      valid_history <= {valid_history[DELAY-1:1], in_valid};
      mark_history  <= {mark_history[DELAY-1:1], in_valid & in_mark};
    end
  end

  // Each column against the reference column of its own input. The columns
  // compose to the whole transform. The last column, the one with general
  // twiddles, is checked in a task of its own.
  lth_eq_cplx_t [COLUMNS-1:0][POINTS-1:0] expected;
  lth_eq_cplx_t [POINTS-1:0] expected_slow;

  for (genvar index = 0; index < COLUMNS; index++) begin : g_check
    always_ff @(posedge clk) begin
      if (dut.column_valid[index]) begin
        expected[index] <= column(index, dut.column_data[index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_slow <= expected[COLUMNS-1];
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (out_valid == valid_history[DELAY]);
      assert (out_mark == mark_history[DELAY]);
      for (int index = 0; index < COLUMNS - 1; index++) begin
        if (!LAST_COLUMN && dut.column_valid[index+1]) begin
          assert (dut.column_data[index+1] == expected[index]);
        end
      end
      if (LAST_COLUMN && out_valid) begin
        assert (out_data == expected_slow);
      end
    end
  end

  // Lemmas for the induction: the column valids follow the beats, and the
  // middle registers of the last column hold the exact product b * t, cut at
  // bit 15 with a sticky bit below
  localparam int LAST = COLUMNS - 1;
  localparam int LAST_HALF = 1 << LAST;

  wide_t [LAST_HALF-1:0] product_q;
  lth_eq_cplx_t [LAST_HALF-1:0] top_q;

  always_ff @(posedge clk) begin
    if (dut.column_valid[LAST]) begin
      for (int j = 0; j < LAST_HALF; j++) begin
        wide_t t;
        wide_t b;

        t = TW[(j*N/(2*LAST_HALF))%N];
        t.im = -t.im;
        b.re = value_t'(dut.column_data[LAST][j+LAST_HALF].re);
        b.im = value_t'(dut.column_data[LAST][j+LAST_HALF].im);
        product_q[j].re <= b.re * t.re - b.im * t.im;
        product_q[j].im <= b.re * t.im + b.im * t.re;
        top_q[j] <= dut.column_data[LAST][j];
      end
    end
  end

  for (genvar j = 0; j < LAST_HALF; j++) begin : g_middle
    always_comb begin
      if (LAST_COLUMN && started && rst_n && valid_history[3]) begin
        assert (dut.g_column[LAST].u_column.g_butterfly[j].u_butterfly.g_inverse.a_re_q == top_q[j].re);
        assert (dut.g_column[LAST].u_column.g_butterfly[j].u_butterfly.g_inverse.a_im_q == top_q[j].im);
        assert (dut.g_column[LAST].u_column.g_butterfly[j].u_butterfly.g_inverse.high_re_q ==
                product_q[j].re[38:15]);
        assert (dut.g_column[LAST].u_column.g_butterfly[j].u_butterfly.g_inverse.high_im_q ==
                product_q[j].im[38:15]);
        assert (dut.g_column[LAST].u_column.g_butterfly[j].u_butterfly.g_inverse.sticky_re_q ==
                (product_q[j].re[14:0] != '0));
        assert (dut.g_column[LAST].u_column.g_butterfly[j].u_butterfly.g_inverse.sticky_im_q ==
                (product_q[j].im[14:0] != '0));
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (dut.column_valid[1] == valid_history[1]);
      assert (dut.column_valid[2] == valid_history[2]);
      assert (dut.g_column[2].u_column.valid_q[0] == valid_history[3]);
      assert (dut.column_mark[1] == mark_history[1]);
      assert (dut.column_mark[2] == mark_history[2]);
      assert (dut.g_column[2].u_column.mark_q[0] == mark_history[3]);
    end
  end

endmodule
