// Self-checking testbench of lth_eq_fft against the column equations and a floating-point DFT
module tb_fft
  import lth_eq_pkg::*;
#(
    parameter int POINTS = 16,
    parameter bit INVERSE = 1'b0,
    parameter int MASK = -1,
    parameter int CYCLES = 3000
);

  localparam int STAGES = $clog2(POINTS);
  localparam int LATENCY = 2 * STAGES - 2;
  localparam int SLOTS = 64;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int MIN_CHECKED = 100;
  localparam real PI = 3.14159265358979323846;
  localparam real HALF_LSB = 0.70710678118654752;  // both components off by one half

  // Scale masks of the equalizer: forward columns from FWD_GROW_STAGES on halve,
  // inverse columns below inv_scaled of the build with this inverse size halve
  function automatic logic [31:0] package_mask();
    if (MASK >= 0) begin
      return 32'(MASK);
    end
    if (INVERSE) begin
      return (32'd1 << inv_scaled(POINTS / 2)) - 32'd1;
    end
    return ((32'd1 << STAGES) - 32'd1) & ~((32'd1 << FWD_GROW_STAGES) - 32'd1);
  endfunction

  localparam logic [31:0] SCALED = package_mask();

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_mark;
  lth_eq_cplx_t [POINTS-1:0] in_data;
  logic out_valid;
  logic out_mark;
  lth_eq_cplx_t [POINTS-1:0] out_data;

  lth_eq_fft #(
      .POINTS (POINTS),
      .INVERSE(INVERSE),
      .SCALED (SCALED)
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef longint vector_t[POINTS];
  typedef real real_vector_t[POINTS];

  // Twiddles of this transform size, from the definition
  longint tw_re[POINTS];
  longint tw_im[POINTS];
  real exact_re[POINTS];
  real exact_im[POINTS];

  function automatic longint round_away(real value);
    return (value >= 0.0) ? longint'($rtoi(value + 0.5)) : -longint'($rtoi(-value + 0.5));
  endfunction

  function automatic void make_twiddles();
    for (int m = 0; m < POINTS; m++) begin
      exact_re[m] = $cos(2.0 * PI * m / POINTS);
      exact_im[m] = -$sin(2.0 * PI * m / POINTS);
      tw_re[m] = round_away(65536.0 * exact_re[m]);
      tw_im[m] = round_away(65536.0 * exact_im[m]);
    end
  endfunction

  function automatic int bit_reverse(int value);
    int result;

    result = 0;
    for (int b = 0; b < STAGES; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

  function automatic longint rnd(longint value, int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  bit reference_saturated;

  function automatic longint sat20(longint value);
    if (value > 524287) begin
      reference_saturated = 1'b1;
      return 524287;
    end
    if (value < -524288) begin
      reference_saturated = 1'b1;
      return -524288;
    end
    return value;
  endfunction

  // Column by column as the equations read. Beside the result it bounds the
  // distance to the exact transform in the 2-norm over all points, from the
  // rounding of every output and the error of every twiddle.
  function automatic real reference(input vector_t in_re, input vector_t in_im,
                                    output vector_t v_re, output vector_t v_im);
    real bound;

    v_re = in_re;
    v_im = in_im;
    bound = 0.0;
    reference_saturated = 1'b0;
    for (int s = 0; s < STAGES; s++) begin
      int half;
      int c;
      real twiddle_energy;
      real rounded;
      vector_t next_re;
      vector_t next_im;

      c = int'(SCALED[s]);
      half = INVERSE ? (1 << s) : (POINTS >> (s + 1));
      twiddle_energy = 0.0;
      rounded = 0.0;
      for (int g = 0; g < POINTS; g += 2 * half) begin
        for (int j = 0; j < half; j++) begin
          longint a_re, a_im, b_re, b_im, t_re, t_im, p_re, p_im;
          real error_re, error_im, twiddle_error;
          logic [STAGES-1:0] m;

          a_re = v_re[g+j];
          a_im = v_im[g+j];
          b_re = v_re[g+j+half];
          b_im = v_im[g+j+half];
          if (INVERSE) begin
            m = STAGES'(j * POINTS / (2 * half));
            t_re = tw_re[m];
            t_im = -tw_im[m];
            error_re = real'(t_re) - 65536.0 * exact_re[m];
            error_im = real'(t_im) + 65536.0 * exact_im[m];
            p_re = b_re * t_re - b_im * t_im;
            p_im = b_re * t_im + b_im * t_re;
            next_re[g+j] = sat20(rnd(a_re * 65536 + p_re, 16 + c));
            next_im[g+j] = sat20(rnd(a_im * 65536 + p_im, 16 + c));
            next_re[g+j+half] = sat20(rnd(a_re * 65536 - p_re, 16 + c));
            next_im[g+j+half] = sat20(rnd(a_im * 65536 - p_im, 16 + c));
            twiddle_error = $sqrt(error_re * error_re + error_im * error_im) / 65536.0;
            twiddle_energy += 2.0 * real'(b_re * b_re + b_im * b_im) * twiddle_error ** 2;
            rounded += 2.0;
          end else begin
            m = STAGES'(j << s);
            t_re = tw_re[m];
            t_im = tw_im[m];
            error_re = real'(t_re) - 65536.0 * exact_re[m];
            error_im = real'(t_im) - 65536.0 * exact_im[m];
            p_re = (a_re - b_re) * t_re - (a_im - b_im) * t_im;
            p_im = (a_re - b_re) * t_im + (a_im - b_im) * t_re;
            next_re[g+j] = sat20(rnd(a_re + b_re, c));
            next_im[g+j] = sat20(rnd(a_im + b_im, c));
            next_re[g+j+half] = sat20(rnd(p_re, 16 + c));
            next_im[g+j+half] = sat20(rnd(p_im, 16 + c));
            twiddle_error = $sqrt(error_re * error_re + error_im * error_im) / 65536.0;
            twiddle_energy += real'((a_re - b_re) ** 2 + (a_im - b_im) ** 2) * twiddle_error ** 2;
            rounded += (c != 0) ? 2.0 : 1.0;
          end
        end
      end
      bound = ($sqrt(2.0) * bound + $sqrt(twiddle_energy)) / real'(1 << c) +
          $sqrt(rounded) * HALF_LSB;
      v_re = next_re;
      v_im = next_im;
    end
    return bound;
  endfunction

  // Plain DFT scaled by the halvings. The forward output holds bin
  // bit_reverse(i) at position i, and the inverse input holds bin
  // bit_reverse(i) at position i.
  function automatic void dft(input vector_t in_re, input vector_t in_im,
                              output real_vector_t out_re, output real_vector_t out_im);
    real gain;

    gain = 1.0 / real'(longint'(1) << $countones(SCALED));
    for (int out_position = 0; out_position < POINTS; out_position++) begin
      real sum_re, sum_im;

      sum_re = 0.0;
      sum_im = 0.0;
      for (int in_position = 0; in_position < POINTS; in_position++) begin
        logic [STAGES-1:0] m;
        real c_re, c_im;

        if (INVERSE) begin
          m = STAGES'(bit_reverse(in_position) * out_position);
          c_re = exact_re[m];
          c_im = -exact_im[m];
        end else begin
          m = STAGES'(in_position * bit_reverse(out_position));
          c_re = exact_re[m];
          c_im = exact_im[m];
        end
        sum_re += real'(in_re[in_position]) * c_re - real'(in_im[in_position]) * c_im;
        sum_im += real'(in_re[in_position]) * c_im + real'(in_im[in_position]) * c_re;
      end
      out_re[out_position] = sum_re * gain;
      out_im[out_position] = sum_im * gain;
    end
  endfunction

  // Expected beats by the cycle they are due, at most one a cycle
  bit slot_busy[SLOTS];
  int slot_cycle[SLOTS];
  bit slot_mark[SLOTS];
  bit slot_exact[SLOTS];
  real slot_bound[SLOTS];
  vector_t slot_re[SLOTS];
  vector_t slot_im[SLOTS];
  real_vector_t slot_dft_re[SLOTS];
  real_vector_t slot_dft_im[SLOTS];

  int cycle;
  int checked;
  int compared;
  int saturated_beats;
  int errors;
  int resets;
  real worst_ratio;
  real worst_error;
  string name;

  task automatic check_outputs();
    logic [SLOT_W-1:0] slot;
    bit due;

    slot = SLOT_W'(cycle % SLOTS);
    due  = slot_busy[slot] && slot_cycle[slot] == cycle;
    if (out_valid !== due) begin
      $display("FAIL: %s cycle %0d out_valid %b, expected %b", name, cycle, out_valid, due);
      errors++;
    end
    if (!due || out_valid !== 1'b1) begin
      return;
    end
    if (out_mark !== slot_mark[slot]) begin
      $display("FAIL: %s cycle %0d out_mark %b, expected %b", name, cycle, out_mark,
               slot_mark[slot]);
      errors++;
    end
    for (int i = 0; i < POINTS; i++) begin
      longint got_re, got_im;

      got_re = longint'(out_data[i].re);
      got_im = longint'(out_data[i].im);
      if (got_re != slot_re[slot][i] || got_im != slot_im[slot][i]) begin
        $display("FAIL: %s cycle %0d point %0d (%0d, %0d), expected (%0d, %0d)", name, cycle, i,
                 got_re, got_im, slot_re[slot][i], slot_im[slot][i]);
        errors++;
      end
      if (slot_exact[slot]) begin
        real distance;

        distance = $sqrt((real'(got_re) - slot_dft_re[slot][i]) ** 2 +
                         (real'(got_im) - slot_dft_im[slot][i]) ** 2);
        if (distance > slot_bound[slot]) begin
          $display("FAIL: %s cycle %0d point %0d is %f from the DFT, bound %f", name, cycle, i,
                   distance, slot_bound[slot]);
          errors++;
        end
        if (distance > worst_error) begin
          worst_error = distance;
        end
        if (distance / slot_bound[slot] > worst_ratio) begin
          worst_ratio = distance / slot_bound[slot];
        end
      end
    end
    if (slot_exact[slot]) begin
      compared++;
    end
    checked++;
    slot_busy[slot] = 1'b0;
  endtask

  function automatic longint random_value(int style, int bits);
    case (style)
      0: return longint'($signed(10'($urandom))) * 16;
      1: return longint'($urandom_range(0, 16)) - 8;
      2: return longint'($signed(20'($urandom)));
      3: return ($urandom_range(0, 1) != 0) ? 524287 : -524288;
      default: return longint'($signed(32'($urandom))) >>> (32 - bits);
    endcase
  endfunction

  task automatic drive_beat();
    vector_t stim_re, stim_im, expect_re, expect_im;
    real_vector_t dft_re, dft_im;
    int style;
    int bits;
    logic [SLOT_W-1:0] slot;
    real bound;

    style = $urandom_range(0, 6);
    bits  = $urandom_range(1, 20);
    for (int i = 0; i < POINTS; i++) begin
      stim_re[i] = random_value(style, bits);
      stim_im[i] = random_value(style, bits);
    end
    if (style == 6) begin
      int spike;

      spike = $urandom_range(0, POINTS - 1);
      for (int i = 0; i < POINTS; i++) begin
        if (i != spike) begin
          stim_re[i] = 0;
          stim_im[i] = 0;
        end
      end
    end
    for (int i = 0; i < POINTS; i++) begin
      in_data[i].re = FFT_W'(stim_re[i]);
      in_data[i].im = FFT_W'(stim_im[i]);
    end
    in_valid = 1'b1;
    in_mark = 1'($urandom);

    bound = reference(stim_re, stim_im, expect_re, expect_im);
    slot = SLOT_W'((cycle + LATENCY) % SLOTS);
    slot_busy[slot] = 1'b1;
    slot_cycle[slot] = cycle + LATENCY;
    slot_mark[slot] = in_mark;
    slot_re[slot] = expect_re;
    slot_im[slot] = expect_im;
    slot_exact[slot] = !reference_saturated;
    slot_bound[slot] = bound + 1.0e-6;
    if (reference_saturated) begin
      saturated_beats++;
    end else begin
      dft(stim_re, stim_im, dft_re, dft_im);
      slot_dft_re[slot] = dft_re;
      slot_dft_im[slot] = dft_im;
    end
  endtask

  task automatic drive_junk();
    in_valid = 1'b0;
    in_mark  = 1'($urandom);
    for (int i = 0; i < POINTS; i++) begin
      in_data[i] = 40'({$urandom, $urandom});
    end
  endtask

  // Reset lands between clock edges and lasts a few cycles with junk at the inputs
  task automatic pulse_reset();
    repeat ($urandom_range(1, 4)) #1;
    rst_n = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot] = 1'b0;
    end
    resets++;
    repeat ($urandom_range(
        1, 4
    )) begin
      @(negedge clk);
      cycle++;
      if (out_valid !== 1'b0) begin
        $display("FAIL: %s cycle %0d out_valid during reset", name, cycle);
        errors++;
      end
      drive_junk();
      in_valid = 1'($urandom);
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int gap_left;
    int burst_left;

    name = $sformatf("%s%0d_M%0h", INVERSE ? "inv" : "fwd", POINTS, SCALED);
    make_twiddles();
    checked = 0;
    compared = 0;
    saturated_beats = 0;
    errors = 0;
    resets = 0;
    cycle = 0;
    worst_ratio = 0.0;
    worst_error = 0.0;
    gap_left = 0;
    burst_left = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot] = 1'b0;
    end
    rst_n = 1'b0;
    drive_junk();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      if (cycle == CYCLES / 2 || $urandom_range(0, 999) == 0) begin
        pulse_reset();
      end

      // Bursts of beats separated by gaps of any length
      if (burst_left > 0) begin
        burst_left--;
        drive_beat();
      end else if (gap_left > 0) begin
        gap_left--;
        drive_junk();
      end else begin
        burst_left = ($urandom_range(0, 3) == 0) ? $urandom_range(10, 40) : $urandom_range(0, 6);
        gap_left   = ($urandom_range(0, 9) == 0) ? $urandom_range(5, 30) : $urandom_range(0, 3);
        drive_junk();
        if ($urandom_range(0, 1) != 0) begin
          drive_beat();
        end
      end
    end

    // Drain
    repeat (LATENCY + 2) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_junk();
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_busy[slot]) begin
        $display("FAIL: %s beat due in cycle %0d never left", name, slot_cycle[slot]);
        errors++;
      end
    end
    if (checked < MIN_CHECKED || compared < MIN_CHECKED / 4 || saturated_beats == 0 ||
        resets == 0) begin
      $display("FAIL: %s only %0d beats checked, %0d against the DFT, %0d saturated, %0d resets",
               name, checked, compared, saturated_beats, resets);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %s %0d errors, %0d beats checked", name, errors, checked);
    end
    $display(
        "PASS: %s %0d beats checked, %0d against the DFT (worst %.2f, %.3f of the bound), %0d saturated, %0d resets",
        name, checked, compared, worst_error, worst_ratio, saturated_beats, resets);
    $finish;
  end

endmodule
