// Unit testbench of lth_eq_ingress: block, history after reset and gradient samples on their cycle
module tb_ingress;
  import lth_eq_pkg::*;

  parameter int LANES = 4;
  parameter int CYCLES = 3000;

  localparam int N = points(LANES);
  localparam int HALF = N / 2;
  localparam int SPAN = grad_span(LANES);
  localparam int FIRST = grad_first(LANES);
  localparam longint GRAD_DELAY = longint'(t_error(LANES));

  typedef lth_eq_smp_t [POLS-1:0][HALF-1:0] beat_t;
  typedef lth_eq_smp_t [POLS-1:0][N-1:0] block_t;
  typedef lth_eq_smp_t [POLS-1:0][SPAN-1:0] grad_t;

  typedef struct {
    block_t block;
    logic   mark;
  } front_t;

  logic   clk;
  logic   rst_n = 1'b0;
  logic   in_valid = 1'b0;
  logic   in_mark = 1'b0;
  beat_t  in_smp = '0;
  logic   ingress_fft_valid_s1;
  logic   ingress_fft_mark_s1;
  block_t ingress_fft_block_s1;
  logic   ingress_adapt_valid;
  grad_t  ingress_adapt_smp;

  lth_eq_ingress #(
      .LANES(LANES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (in_valid),
      .in_mark             (in_mark),
      .in_smp              (in_smp),
      .ingress_fft_valid_s1(ingress_fft_valid_s1),
      .ingress_fft_mark_s1 (ingress_fft_mark_s1),
      .ingress_fft_block_s1(ingress_fft_block_s1),
      .ingress_adapt_valid (ingress_adapt_valid),
      .ingress_adapt_smp   (ingress_adapt_smp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model: the block of a beat is the beat before it, or zeros for the first
  // beat after reset, followed by the beat
  bit have_previous;
  beat_t previous;
  front_t exp_front[longint];
  grad_t exp_grad[longint];

  longint cycle;
  int errors;
  int checks;
  int beats;
  int first_beats;
  int grads;
  int resets;
  int marks;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic void model_reset();
    have_previous = 1'b0;
    exp_front.delete();
    exp_grad.delete();
  endfunction

  function automatic void model_beat();
    front_t front;

    for (int pol = 0; pol < POLS; pol++) begin
      for (int i = 0; i < HALF; i++) begin
        front.block[pol][i] = have_previous ? previous[pol][i] : '0;
        front.block[pol][HALF+i] = in_smp[pol][i];
      end
    end
    front.mark = in_mark;
    if (!have_previous) first_beats++;
    exp_front[cycle+1] = front;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int i = 0; i < SPAN; i++) begin
        exp_grad[cycle+GRAD_DELAY][pol][i] = front.block[pol][FIRST+i];
      end
    end
    previous = in_smp;
    have_previous = 1'b1;
    beats++;
    if (in_mark) marks++;
  endfunction

  function automatic void check_outputs();
    if (exp_front.exists(cycle)) begin
      front_t front;

      front = exp_front[cycle];
      check(ingress_fft_valid_s1 === 1'b1, "block missing");
      check(ingress_fft_block_s1 === front.block, "block differs");
      check(ingress_fft_mark_s1 === front.mark, "mark differs");
      exp_front.delete(cycle);
    end else begin
      check(ingress_fft_valid_s1 === 1'b0, "unexpected block");
      check(ingress_fft_mark_s1 === 1'b0, "mark without a block");
    end
    if (exp_grad.exists(cycle)) begin
      check(ingress_adapt_valid === 1'b1, "gradient samples missing");
      check(ingress_adapt_smp === exp_grad[cycle], "gradient samples differ");
      grads++;
      exp_grad.delete(cycle);
    end else begin
      check(ingress_adapt_valid === 1'b0, "unexpected gradient samples");
    end
  endfunction

  int density;

  task automatic drive_cycle(bit allow);
    @(negedge clk);
    in_valid = allow && int'($urandom_range(99)) < density;
    in_mark  = 1'($urandom);
    for (int pol = 0; pol < POLS; pol++) begin
      for (int i = 0; i < HALF; i++) begin
        in_smp[pol][i] = 20'($urandom);
      end
    end
    #1;
    check_outputs();
    if (in_valid) model_beat();
    cycle++;
  endtask

  // Asynchronous assertion between edges, release on a falling edge
  task automatic pulse_reset();
    #2;
    rst_n = 1'b0;
    in_valid = 1'b0;
    resets++;
    repeat (2) begin
      @(negedge clk);
      cycle++;
    end
    model_reset();
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    string name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", name)) name = "ingress";
    process::self().srandom(seed);
    density = int'($urandom_range(40, 100));
    $display("%s: LANES %0d, density %0d%%, seed %0d", name, LANES, density, seed);

    cycle = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < longint'(CYCLES)) begin
      drive_cycle(1'b1);
      if ($urandom_range(499) == 0 || cycle == longint'(CYCLES) / 2) pulse_reset();
    end
    repeat (int'(GRAD_DELAY) + 2) drive_cycle(1'b0);
    check(exp_front.num() == 0 && exp_grad.num() == 0, "beats left at the end");

    $display("%s: %0d checks, %0d beats, %0d first beats after reset, %0d gradient beats", name,
             checks, beats, first_beats, grads);
    $display("%s: %0d marks, %0d resets", name, marks, resets);
    if (resets == 0 || first_beats < 2 || grads == 0 || marks == 0) fail("a case was not reached");
    if (errors == 0) $display("PASS: %s", name);
    else $display("FAIL: %s (%0d errors)", name, errors);
    $finish;
  end

endmodule
