// Self-checking testbench of lth_window_sum against a plain sum over the driven stream
module tb_window_sum #(
    parameter int LANES  = 8,
    parameter int TERM_W = 18,
    parameter int SUM_W  = 26,
    parameter int HALF_W = 7,
    parameter int CYCLES = 20000
);

  localparam int LATENCY = 4;
  localparam int MIN_CHECKED = 200;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic signed [LANES-1:0][TERM_W-1:0] in_term;
  logic [HALF_W-1:0] in_half;
  logic out_valid;
  logic signed [LANES-1:0][SUM_W-1:0] out_sum;

  lth_window_sum #(
      .LANES (LANES),
      .TERM_W(TERM_W),
      .SUM_W (SUM_W),
      .HALF_W(HALF_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_term  (in_term),
      .in_half  (in_half),
      .out_valid(out_valid),
      .out_sum  (out_sum)
  );

  // Stream since the last reset
  longint stream[$];
  int halves[$];
  int release_cycle[$];
  int release_beat[$];

  int cycle;
  int checked;
  int errors;
  int resets;
  int gap_left;
  int burst_left;
  string name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic longint wrap_sum(longint value);
    longint modulus;
    longint reduced;

    modulus = longint'(1) << SUM_W;
    reduced = value % modulus;
    if (reduced < 0) begin
      reduced += modulus;
    end
    if (reduced >= modulus / 2) begin
      reduced -= modulus;
    end
    return reduced;
  endfunction

  function automatic longint window(int beat, int lane);
    longint total;
    int centre;

    total  = 0;
    centre = beat * LANES + lane;
    for (int k = centre - halves[beat]; k <= centre + halves[beat]; k++) begin
      if (k >= 0) begin
        total += stream[k];
      end
    end
    return wrap_sum(total);
  endfunction

  function automatic longint random_term(int style);
    longint most;

    most = (longint'(1) << (TERM_W - 1)) - 1;
    case (style)
      0: return most;
      1: return -most - 1;
      2: return longint'($urandom_range(0, 6)) - 3;
      default: return longint'($urandom_range(0, 2 * 32'(most) + 1)) - most - 1;
    endcase
  endfunction

  function automatic int random_half();
    case ($urandom_range(0, 5))
      0: return 0;
      1: return LANES - 1;
      2: return $urandom_range(0, 2);
      default: return $urandom_range(0, LANES - 1);
    endcase
  endfunction

  task automatic check_outputs();
    bit due;

    due = release_cycle.size() != 0 && release_cycle[0] == cycle;
    if (out_valid !== due) begin
      $display("FAIL: %s cycle %0d out_valid %b, expected %b", name, cycle, out_valid, due);
      errors++;
    end
    if (due) begin
      for (int i = 0; i < LANES; i++) begin
        if (longint'($signed(out_sum[i])) != window(release_beat[0], i)) begin
          $display("FAIL: %s cycle %0d beat %0d lane %0d sum %0d, expected %0d (h %0d)", name,
                   cycle, release_beat[0], i, $signed(out_sum[i]), window(release_beat[0], i),
                   halves[release_beat[0]]);
          errors++;
        end
      end
      checked++;
      void'(release_cycle.pop_front());
      void'(release_beat.pop_front());
    end
  endtask

  task automatic drive_beat();
    int style;
    int beat;

    beat  = halves.size();
    style = $urandom_range(0, 7);
    for (int i = 0; i < LANES; i++) begin
      longint term;

      term = random_term((style < 4) ? style : $urandom_range(0, 7));
      in_term[i] = TERM_W'(term);
      stream.push_back(term);
    end
    halves.push_back(random_half());
    in_half  = HALF_W'(halves[beat]);
    in_valid = 1'b1;
    if (beat > 0) begin
      release_cycle.push_back(cycle + LATENCY);
      release_beat.push_back(beat - 1);
    end
  endtask

  task automatic drive_junk();
    in_valid = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      in_term[i] = TERM_W'($urandom);
    end
    in_half = HALF_W'($urandom);
  endtask

  task automatic forget_stream();
    stream.delete();
    halves.delete();
    release_cycle.delete();
    release_beat.delete();
  endtask

  // Reset lands between clock edges and lasts a few cycles with junk at the inputs
  task automatic pulse_reset();
    #($urandom_range(1, 4));
    rst_n = 1'b0;
    forget_stream();
    resets++;
    repeat ($urandom_range(1, 4)) begin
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
    name = $sformatf("L%0d_T%0d_S%0d", LANES, TERM_W, SUM_W);
    checked = 0;
    errors = 0;
    resets = 0;
    cycle = 0;
    gap_left = 0;
    burst_left = 0;
    rst_n = 1'b0;
    drive_junk();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      if ($urandom_range(0, 999) == 0) begin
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
        burst_left = ($urandom_range(0, 3) == 0) ? $urandom_range(20, 60) : $urandom_range(0, 6);
        gap_left   = ($urandom_range(0, 9) == 0) ? $urandom_range(10, 40) : $urandom_range(0, 3);
        drive_junk();
        in_valid = 1'($urandom);
        if (in_valid) begin
          drive_beat();
        end
      end
    end

    // Drain with one more beat so the last held window leaves
    @(negedge clk);
    cycle++;
    check_outputs();
    drive_beat();
    repeat (LATENCY + 2) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_junk();
    end

    if (release_cycle.size() != 0) begin
      $display("FAIL: %s %0d windows never released", name, release_cycle.size());
      errors++;
    end
    if (checked < MIN_CHECKED || resets == 0) begin
      $display("FAIL: %s only %0d windows checked over %0d resets", name, checked, resets);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %s %0d errors, %0d windows checked", name, errors, checked);
    end
    $display("PASS: %s %0d windows checked, %0d resets", name, checked, resets);
    $finish;
  end

endmodule
