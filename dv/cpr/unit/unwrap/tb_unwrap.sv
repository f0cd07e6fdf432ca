// Unit testbench of lth_unwrap against a serial unwrapper
module tb_unwrap;
  import lth_pkg::*;

  parameter int LANES = 8;

  localparam int TAPS = 4;
  localparam int PHASE18_W = THETA1_W + QUAD_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic stage1_unwrap_valid_s23 = 1'b0;
  logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] stage1_unwrap_theta1_s23 = '0;
  logic unwrap_stage2_valid_s25;
  logic [POLS-1:0][LANES-1:0][QUAD_W-1:0] unwrap_stage2_quad_s25;
  logic unwrap_tracker_valid_s25;
  logic [POLS-1:0][3:0][PHASE18_W-1:0] unwrap_tracker_phase_s25;

  lth_unwrap #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .stage1_unwrap_valid_s23(stage1_unwrap_valid_s23),
      .stage1_unwrap_theta1_s23(stage1_unwrap_theta1_s23),
      .unwrap_stage2_valid_s25(unwrap_stage2_valid_s25),
      .unwrap_stage2_quad_s25(unwrap_stage2_quad_s25),
      .unwrap_tracker_valid_s25(unwrap_tracker_valid_s25),
      .unwrap_tracker_phase_s25(unwrap_tracker_phase_s25)
  );

  always #5 clk = ~clk;

  // Expected beats, due two cycles after acceptance
  typedef struct {
    longint due;
    int quad[POLS][LANES];
    int phase[POLS][TAPS];
  } expect_t;

  expect_t pending[$];

  // Serial model state
  int model_theta[POLS];
  int model_quad[POLS];

  // Coverage and results
  int beats;
  int gaps;
  int resets;
  int exact_negative;
  int exact_positive;
  int steps_up;
  int steps_down;
  int lane0_steps;
  int errors;
  longint cycle;

  // Run knobs
  int cycles;
  int density;
  int reset_rate;
  typedef enum int {
    KIND_UNIFORM,
    KIND_WALK,
    KIND_EXACT_HALF,
    KIND_NEAR_HALF,
    KIND_EXTREME,
    KINDS
  } kind_e;

  int kind_weight[KINDS];

  function automatic void model_reset();
    for (int pol = 0; pol < POLS; pol++) begin
      model_theta[pol] = 0;
      model_quad[pol]  = 0;
    end
    pending.delete();
  endfunction

  // Symbol by symbol, straight from the definition of d, q, m and U
  function automatic void model_beat(input logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] theta1);
    expect_t entry;
    entry.due = cycle + 2;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int theta;
        int diff;
        int step;
        theta = int'($signed(theta1[pol][lane]));
        diff  = theta - model_theta[pol];
        if (diff < -32768) step = 1;
        else if (diff >= 32768) step = -1;
        else step = 0;
        if (diff == -32768) exact_negative++;
        if (diff == 32768) exact_positive++;
        if (step == 1) steps_up++;
        if (step == -1) steps_down++;
        if (lane == 0 && step != 0) lane0_steps++;
        model_quad[pol] = (model_quad[pol] + step + 4) % 4;
        model_theta[pol] = theta;
        entry.quad[pol][lane] = model_quad[pol];
        if (lane % (LANES / TAPS) == 0) begin
          entry.phase[pol][lane/(LANES/TAPS)] = (theta + model_quad[pol] * 65536 + 262144) % 262144;
        end
      end
    end
    pending.push_back(entry);
  endfunction

  function automatic int wrap16(input int value);
    return ((value + 32768 + 65536 * 4) % 65536) - 32768;
  endfunction

  function automatic int pick_kind();
    int total = 0;
    int roll;
    foreach (kind_weight[i]) total += kind_weight[i];
    roll = int'($urandom_range(total - 1));
    foreach (kind_weight[i]) begin
      if (roll < kind_weight[i]) return i;
      roll -= kind_weight[i];
    end
    return 0;
  endfunction

  // One symbol following previous, biased towards the interesting differences
  function automatic int next_theta(input int previous);
    int candidate;
    case (pick_kind())
      KIND_UNIFORM: candidate = int'($urandom_range(65535)) - 32768;
      KIND_WALK: candidate = wrap16(previous + int'($urandom_range(24000)) - 12000);
      KIND_EXACT_HALF: begin
        candidate = ($urandom_range(1) == 1) ? previous + 32768 : previous - 32768;
        if (candidate > 32767) candidate = previous - 32768;
        if (candidate < -32768) candidate = previous + 32768;
      end
      KIND_NEAR_HALF: begin
        candidate = previous +
            (($urandom_range(1) == 1) ? 32767 : 32769) * (($urandom_range(1) == 1) ? 1 : -1);
        if (candidate > 32767 || candidate < -32768) candidate = wrap16(candidate);
      end
      default: candidate = ($urandom_range(1) == 1) ? 32767 : -32768;
    endcase
    return candidate;
  endfunction

  task automatic drive_beat();
    int previous[POLS];
    for (int pol = 0; pol < POLS; pol++) begin
      previous[pol] = model_theta[pol];
      for (int lane = 0; lane < LANES; lane++) begin
        int theta;
        theta = next_theta(previous[pol]);
        stage1_unwrap_theta1_s23[pol][lane] <= THETA1_W'(theta);
        previous[pol] = theta;
      end
    end
    stage1_unwrap_valid_s23 <= 1'b1;
  endtask

  task automatic drive_gap();
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        stage1_unwrap_theta1_s23[pol][lane] <= THETA1_W'($urandom);
      end
    end
    stage1_unwrap_valid_s23 <= 1'b0;
  endtask

  task automatic check_outputs();
    logic expect_valid;
    expect_valid = pending.size() > 0 && pending[0].due == cycle;
    if (pending.size() > 0 && pending[0].due < cycle) begin
      $display("ERROR cycle %0d: expected beat was never presented", cycle);
      errors++;
      void'(pending.pop_front());
      return;
    end
    if (unwrap_stage2_valid_s25 !== expect_valid || unwrap_tracker_valid_s25 !== expect_valid) begin
      $display("ERROR cycle %0d: valid %b/%b, expected %b", cycle, unwrap_stage2_valid_s25,
               unwrap_tracker_valid_s25, expect_valid);
      errors++;
    end
    if (expect_valid) begin
      expect_t entry;
      entry = pending.pop_front();
      for (int pol = 0; pol < POLS; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (int'(unwrap_stage2_quad_s25[pol][lane]) != entry.quad[pol][lane]) begin
            if (errors < 20) begin
              $display("ERROR cycle %0d: quad pol %0d lane %0d is %0d, expected %0d", cycle, pol,
                       lane, unwrap_stage2_quad_s25[pol][lane], entry.quad[pol][lane]);
            end
            errors++;
          end
        end
        for (int tap = 0; tap < TAPS; tap++) begin
          if (int'(unwrap_tracker_phase_s25[pol][tap]) != entry.phase[pol][tap]) begin
            if (errors < 20) begin
              $display("ERROR cycle %0d: phase pol %0d tap %0d is %0d, expected %0d", cycle, pol,
                       tap, unwrap_tracker_phase_s25[pol][tap], entry.phase[pol][tap]);
            end
            errors++;
          end
        end
      end
    end
  endtask

  // Per-cycle driver and checker, on the values sampled at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      if (stage1_unwrap_valid_s23) begin
        model_beat(stage1_unwrap_theta1_s23);
        beats++;
      end
    end
    cycle++;
    if (cycle % 200 == 0) begin
      case ($urandom_range(
          3
      ))
        0: density = 100;
        1: density = 90;
        2: density = 50;
        default: density = 10;
      endcase
    end
    if (cycle < cycles && $urandom_range(99) < density) begin
      drive_beat();
    end else begin
      drive_gap();
      gaps++;
    end
  end

  // Asynchronous assertion mid-cycle, release on a clock edge
  task automatic pulse_reset();
    #3;
    rst_n = 1'b0;
    model_reset();
    resets++;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int seed;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "unwrap";
    void'($urandom(seed));
    cycles = (LANES >= 64) ? 6000 : 30000;
    reset_rate = 2000;
    density = 100;
    for (int i = 0; i < KINDS; i++) kind_weight[i] = int'($urandom_range(1, 10));
    model_reset();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    while (cycle < cycles) begin
      @(posedge clk);
      if (cycle == cycles / 2 || $urandom_range(reset_rate - 1) == 0) pulse_reset();
    end
    repeat (10) @(posedge clk);

    if (pending.size() != 0) begin
      $display("ERROR: %0d beats never presented", pending.size());
      errors++;
    end
    $display("%s: LANES %0d, %0d beats, %0d gap cycles, %0d resets", name, LANES, beats, gaps,
             resets);
    $display("%s: %0d steps up, %0d down, %0d at lane 0, %0d exact -2**15, %0d exact +2**15", name,
             steps_up, steps_down, lane0_steps, exact_negative, exact_positive);
    if (exact_negative == 0 || exact_positive == 0 || steps_up == 0 || steps_down == 0 ||
        lane0_steps == 0 || resets == 0 || gaps == 0) begin
      $display("ERROR: stimulus missed a required case");
      errors++;
    end
    if (errors == 0) $display("PASS: %s", name);
    else $display("FAIL: %s (%0d errors)", name, errors);
    $finish;
  end

endmodule
