// Accumulator clamp of lth_eq_adapt_acc, which no legal period of the engine can reach
module tb_adapt_acc;
  import lth_eq_pkg::*;
  import lth_eq_adapt_pkg::*;

  parameter int LANES = 4;

  localparam int TAPS = taps_max(LANES);
  localparam int SPAN = grad_span(LANES);
  localparam longint BEAT_TERM = 64'sd1 <<< 29;  // four lanes of (-2**17) * (-2**9) * 2
  localparam longint ACC_HIGH = (64'sd1 <<< 47) - 1;
  localparam longint ACC_LOW = -(64'sd1 <<< 47);
  localparam int CLAMP_BEATS = (1 << 18) + 5;

  logic clk;
  logic rst_n = 1'b0;
  logic in_valid_s2 = 1'b0;
  lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] in_ez_s2 = '0;
  lth_eq_smp_t [POLS-1:0][SPAN-1:0] in_smp_s2 = '0;
  logic in_take_s4 = 1'b0;
  logic [MU_W-1:0] in_mu_h_s4 = '0;
  lth_eq_step_t [FILTERS-1:0][TAPS-1:0] out_step_s5;

  lth_eq_adapt_acc #(
      .LANES(LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_s2(in_valid_s2),
      .in_ez_s2   (in_ez_s2),
      .in_smp_s2  (in_smp_s2),
      .in_take_s4 (in_take_s4),
      .in_mu_h_s4 (in_mu_h_s4),
      .out_step_s5(out_step_s5)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int checks;

  function automatic longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(longint value);
    if (value > ACC_HIGH) return ACC_HIGH;
    if (value < ACC_LOW) return ACC_LOW;
    return value;
  endfunction

  // Every error is -2**17 - j 2**17, and every sample -/+ (2**9 + j 2**9), so
  // each tap of every filter gains +/- 2**29 in its real part and 0 in its imaginary part
  task automatic beats(int count, bit negative);
    @(negedge clk);
    for (int pol = 0; pol < POLS; pol++) begin
      for (int n = 0; n < GRAD_LANES; n++) begin
        in_ez_s2[pol][n].re = -18'sd131072;
        in_ez_s2[pol][n].im = -18'sd131072;
      end
      for (int i = 0; i < SPAN; i++) begin
        in_smp_s2[pol][i].re = negative ? 10'sd511 : -10'sd512;
        in_smp_s2[pol][i].im = negative ? 10'sd511 : -10'sd512;
      end
    end
    in_valid_s2 = 1'b1;
    repeat (count) @(negedge clk);
    in_valid_s2 = 1'b0;
  endtask

  // Take the sums two cycles after the last beat, then look at the step
  task automatic take_and_check(longint expected_sum, int shift, string what);
    longint expected;

    @(negedge clk);
    in_take_s4 = 1'b1;
    in_mu_h_s4 = MU_W'(shift);
    @(negedge clk);
    in_take_s4 = 1'b0;
    expected   = rnd(expected_sum, shift);
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int t = 0; t < TAPS; t++) begin
        checks++;
        if (longint'(out_step_s5[filter][t].re) != expected || out_step_s5[filter][t].im != 0) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR: %s: filter %0d tap %0d: expected (%0d, 0), got (%0d, %0d)", what,
                     filter, t, expected, longint'(out_step_s5[filter][t].re),
                     longint'(out_step_s5[filter][t].im));
          end
        end
      end
    end
  endtask

  initial begin
    string  name;
    longint sum;
    longint positive_term;
    longint negative_term;

    if (!$value$plusargs("name=%s", name)) name = "adapt_acc";
    positive_term = BEAT_TERM;
    negative_term = -4 * 2 * 131072 * 511;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Exact below the clamp
    beats(1000, 1'b0);
    take_and_check(1000 * positive_term, 23, "1000 beats");

    // Upper clamp, then back down from it
    sum = 0;
    for (int beat = 0; beat < CLAMP_BEATS; beat++) sum = sat(sum + positive_term);
    beats(CLAMP_BEATS, 1'b0);
    take_and_check(sum, 23, "upper clamp");
    beats(CLAMP_BEATS, 1'b0);
    beats(10, 1'b1);
    for (int beat = 0; beat < 10; beat++) sum = sat(sum + negative_term);
    take_and_check(sum, 23, "down from the upper clamp");

    // Lower clamp and the largest shifts
    sum = 0;
    for (int beat = 0; beat < CLAMP_BEATS; beat++) sum = sat(sum + negative_term);
    beats(CLAMP_BEATS, 1'b1);
    take_and_check(sum, 47, "lower clamp, shift 47");
    beats(CLAMP_BEATS, 1'b0);
    take_and_check(ACC_HIGH, 47, "upper clamp, shift 47");
    beats(CLAMP_BEATS, 1'b1);
    take_and_check(ACC_LOW, 48, "lower clamp, shift 48");
    beats(CLAMP_BEATS, 1'b0);
    take_and_check(ACC_HIGH, 63, "upper clamp, shift 63");

    $display("%s: %0d checks", name, checks);
    if (errors == 0) $display("PASS: %s", name);
    else $display("FAIL: %s (%0d errors)", name, errors);
    $finish;
  end

endmodule
