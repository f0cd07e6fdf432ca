// Self-checking testbench of lth_eq_filter against a plain filter, fold and bank model
module tb_filter
  import lth_eq_pkg::*;
#(
    parameter int LANES  = 4,
    parameter int CYCLES = 6000
);

  localparam int N = 4 * LANES;
  localparam int BIN_W = $clog2(N);
  localparam int STAGES = $clog2(N);
  localparam int LATENCY = 3;
  localparam int SLOTS = 16;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int TAPS_MAX = (LANES >= 16) ? 33 : 2 * LANES + 1;
  localparam int CENTRE = (TAPS_MAX - 1) / 2;
  localparam int FILTER_SHIFT = (LANES <= 16) ? 1 : 0;
  localparam real PI = 3.14159265358979323846;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_mark;
  lth_eq_cplx_t [POLS-1:0][N-1:0] in_bins;
  logic adapt_filter_write;
  logic [BIN_W-1:0] adapt_filter_write_bin;
  lth_eq_ftap_t [FILTERS-1:0] adapt_filter_write_taps;
  logic adapt_filter_swap;
  logic [BEAT_W-1:0] adapt_filter_swap_beat;
  logic out_valid;
  logic out_mark;
  lth_eq_cplx_t [POLS-1:0][N/2-1:0] out_bins;

  lth_eq_filter #(
      .LANES(LANES)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_valid               (in_valid),
      .in_mark                (in_mark),
      .in_bins                (in_bins),
      .adapt_filter_write     (adapt_filter_write),
      .adapt_filter_write_bin (adapt_filter_write_bin),
      .adapt_filter_write_taps(adapt_filter_write_taps),
      .adapt_filter_swap      (adapt_filter_swap),
      .adapt_filter_swap_beat (adapt_filter_swap_beat),
      .out_valid              (out_valid),
      .out_mark               (out_mark),
      .out_bins               (out_bins)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state: both banks by filter and natural bin, the bank in use, the armed swap
  longint bank_re[2][FILTERS][N];
  longint bank_im[2][FILTERS][N];
  int model_bank;
  bit model_armed;
  longint model_swap_beat;
  longint beats;

  function automatic longint round_away(real value);
    return (value >= 0.0) ? longint'($rtoi(value + 0.5)) : -longint'($rtoi(-value + 0.5));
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
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  bit model_saturated;

  function automatic longint sat20(longint value);
    if (value > 524287) begin
      model_saturated = 1'b1;
      return 524287;
    end
    if (value < -524288) begin
      model_saturated = 1'b1;
      return -524288;
    end
    return value;
  endfunction

  // Identity filter: H_xx[k] = H_yy[k] = TW(C * k), the cross filters zero
  task automatic reset_model();
    for (int bank = 0; bank < 2; bank++) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int k = 0; k < N; k++) begin
          int m;

          m = (CENTRE * k) % N;
          if (filter == 0 || filter == 3) begin
            bank_re[bank][filter][k] = round_away(65536.0 * $cos(2.0 * PI * m / N));
            bank_im[bank][filter][k] = round_away(-65536.0 * $sin(2.0 * PI * m / N));
          end else begin
            bank_re[bank][filter][k] = 0;
            bank_im[bank][filter][k] = 0;
          end
        end
      end
    end
    model_bank = 0;
    model_armed = 1'b0;
    model_swap_beat = 0;
    beats = 0;
  endtask

  // Expected beats by the cycle they are due
  bit slot_busy[SLOTS];
  int slot_cycle[SLOTS];
  bit slot_mark[SLOTS];
  longint slot_re[SLOTS][POLS][N/2];
  longint slot_im[SLOTS][POLS][N/2];

  int cycle;
  int checked;
  int errors;
  int resets;
  int writes;
  int swaps_armed;
  int swaps_taken;
  int saturated_beats;
  int swap_beat_cycles;
  int same_cycle_arms;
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
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < N / 2; i++) begin
        longint got_re, got_im;

        got_re = longint'(out_bins[p][i].re);
        got_im = longint'(out_bins[p][i].im);
        if (got_re != slot_re[slot][p][i] || got_im != slot_im[slot][p][i]) begin
          $display("FAIL: %s cycle %0d pol %0d position %0d (%0d, %0d), expected (%0d, %0d)", name,
                   cycle, p, i, got_re, got_im, slot_re[slot][p][i], slot_im[slot][p][i]);
          errors++;
        end
      end
    end
    checked++;
    slot_busy[slot] = 1'b0;
  endtask

  function automatic longint random_bin(int style);
    case (style)
      0: return longint'($urandom_range(0, 32)) - 16;
      1: return longint'($signed(20'($urandom)));
      2: return ($urandom_range(0, 1) != 0) ? 524287 : -524288;
      default: return longint'($signed(32'($urandom))) >>> $urandom_range(12, 31);
    endcase
  endfunction

  function automatic longint random_tap(int style);
    case (style)
      0: return longint'($signed(18'($urandom)));
      1: return ($urandom_range(0, 1) != 0) ? 131071 : -131072;
      default: return longint'($signed(32'($urandom))) >>> $urandom_range(14, 31);
    endcase
  endfunction

  // Beat through the model: bank selection, then filter and fold per position
  task automatic drive_beat();
    longint x_re[POLS][N];
    longint x_im[POLS][N];
    int style;
    int bank;
    logic [SLOT_W-1:0] slot;

    style = $urandom_range(0, 4);
    for (int q = 0; q < POLS; q++) begin
      for (int i = 0; i < N; i++) begin
        x_re[q][i] = random_bin(style);
        x_im[q][i] = random_bin(style);
        in_bins[q][i].re = FFT_W'(x_re[q][i]);
        in_bins[q][i].im = FFT_W'(x_im[q][i]);
      end
    end
    in_valid = 1'b1;
    in_mark = 1'($urandom);

    bank = model_bank;
    if (model_armed && beats == model_swap_beat) begin
      bank = 1 - model_bank;
      model_bank = bank;
      model_armed = 1'b0;
      swaps_taken++;
    end
    beats++;

    slot = SLOT_W'((cycle + LATENCY) % SLOTS);
    slot_busy[slot] = 1'b1;
    slot_cycle[slot] = cycle + LATENCY;
    slot_mark[slot] = in_mark;
    model_saturated = 1'b0;
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < N / 2; i++) begin
        longint sum_re, sum_im;

        sum_re = 0;
        sum_im = 0;
        for (int q = 0; q < POLS; q++) begin
          for (int position = 2 * i; position <= 2 * i + 1; position++) begin
            logic [BIN_W-1:0] k;
            longint h_re, h_im;

            k = BIN_W'(bit_reverse(position));
            h_re = bank_re[bank][2*p+q][k];
            h_im = bank_im[bank][2*p+q][k];
            sum_re += h_re * x_re[q][position] - h_im * x_im[q][position];
            sum_im += h_re * x_im[q][position] + h_im * x_re[q][position];
          end
        end
        slot_re[slot][p][i] = sat20(rnd(sum_re, 16 + FILTER_SHIFT));
        slot_im[slot][p][i] = sat20(rnd(sum_im, 16 + FILTER_SHIFT));
      end
    end
    if (model_saturated) begin
      saturated_beats++;
    end
  endtask

  // Writes go to the bank not in use, which the model fixes at the start of the cycle
  task automatic drive_write(logic [BIN_W-1:0] bin, int style);
    adapt_filter_write = 1'b1;
    adapt_filter_write_bin = bin;
    for (int filter = 0; filter < FILTERS; filter++) begin
      longint re, im;

      re = random_tap(style);
      im = random_tap(style);
      adapt_filter_write_taps[filter].re = HF_W'(re);
      adapt_filter_write_taps[filter].im = HF_W'(im);
      bank_re[1-model_bank][filter][bin] = re;
      bank_im[1-model_bank][filter][bin] = im;
    end
    writes++;
  endtask

  task automatic drive_arm(longint beat);
    adapt_filter_swap = 1'b1;
    adapt_filter_swap_beat = BEAT_W'(beat);
    model_armed = 1'b1;
    model_swap_beat = beat;
    swaps_armed++;
  endtask

  task automatic drive_junk();
    in_valid = 1'b0;
    in_mark  = 1'($urandom);
    for (int q = 0; q < POLS; q++) begin
      for (int i = 0; i < N; i++) begin
        in_bins[q][i] = 40'({$urandom, $urandom});
      end
    end
    adapt_filter_write = 1'b0;
    adapt_filter_write_bin = BIN_W'($urandom);
    adapt_filter_write_taps = {FILTERS{36'({$urandom, $urandom})}};
    adapt_filter_swap = 1'b0;
    adapt_filter_swap_beat = $urandom;
  endtask

  task automatic pulse_reset();
    repeat ($urandom_range(1, 4)) #1;
    rst_n = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot] = 1'b0;
    end
    reset_model();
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

  // The engine's cycle: a run of writes to the idle bank, a wait, then a swap
  // armed for a beat at or after the next one
  typedef enum int {
    WRITING,
    WAITING,
    ARMED
  } phase_t;

  initial begin
    phase_t phase;
    int writes_left;
    int wait_left;
    int write_style;
    int valid_percent;

    name = $sformatf("filter_L%0d", LANES);
    checked = 0;
    errors = 0;
    resets = 0;
    writes = 0;
    swaps_armed = 0;
    swaps_taken = 0;
    saturated_beats = 0;
    swap_beat_cycles = 0;
    same_cycle_arms = 0;
    cycle = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot] = 1'b0;
    end
    reset_model();
    phase = WAITING;
    wait_left = 30;
    writes_left = 0;
    write_style = 0;
    valid_percent = 70;
    rst_n = 1'b0;
    drive_junk();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < CYCLES) begin
      bit beat_now;
      longint accepted;

      @(negedge clk);
      cycle++;
      check_outputs();

      if (cycle == CYCLES / 2 || $urandom_range(0, 1999) == 0) begin
        pulse_reset();
        phase = WAITING;
        wait_left = $urandom_range(0, 20);
      end

      if ($urandom_range(0, 99) == 0) begin
        valid_percent = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(5, 95);
      end

      drive_junk();
      beat_now = $urandom_range(1, 100) <= valid_percent;
      if (model_armed && beat_now && beats == model_swap_beat) begin
        swap_beat_cycles++;
      end
      if (beat_now) begin
        drive_beat();
      end
      accepted = beats;

      case (phase)
        WRITING: begin
          if (writes_left == 0) begin
            phase = WAITING;
            wait_left = $urandom_range(0, 8);
          end else if ($urandom_range(0, 3) != 0) begin
            drive_write(BIN_W'($urandom), write_style);
            writes_left--;

            // Sometimes the last write and the arm share a cycle
            if (writes_left == 0 && $urandom_range(0, 2) == 0) begin
              drive_arm(accepted + longint'($urandom_range(0, 3)));
              phase = ARMED;
              same_cycle_arms++;
            end
          end
        end
        WAITING: begin
          if (wait_left > 0) begin
            wait_left--;
          end else begin
            int ahead;

            // Mostly near beats, sometimes the very next one or one far off
            case ($urandom_range(
                0, 5
            ))
              0: ahead = 0;
              1: ahead = $urandom_range(30, 120);
              default: ahead = $urandom_range(0, 6);
            endcase
            drive_arm(accepted + longint'(ahead));
            phase = ARMED;
          end
        end
        default: begin
          if (!model_armed) begin
            phase = WRITING;
            writes_left = $urandom_range(1, 2 * N);
            write_style = $urandom_range(0, 3);
          end
        end
      endcase
    end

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
    if (checked < 1000 || swaps_taken < 20 || writes < 200 || saturated_beats == 0 ||
        swap_beat_cycles < 10 || same_cycle_arms < 5 || resets == 0) begin
      $display("FAIL: %s only %0d beats, %0d swaps, %0d writes, %0d saturated, %0d resets", name,
               checked, swaps_taken, writes, saturated_beats, resets);
      $display("FAIL: %s %0d beats that took a swap, %0d arms beside a write", name,
               swap_beat_cycles, same_cycle_arms);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %s %0d errors, %0d beats checked", name, errors, checked);
    end
    $display(
        "PASS: %s %0d beats checked, %0d writes, %0d of %0d swaps taken (%0d armed beside a write), %0d saturated, %0d resets",
        name, checked, writes, swaps_taken, swaps_armed, same_cycle_arms, saturated_beats, resets);
    $finish;
  end

endmodule
