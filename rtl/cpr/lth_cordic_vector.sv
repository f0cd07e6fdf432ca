// Pipelined vectoring CORDIC with a half-turn fold, giving the A24 angle and
// the scaled magnitude of a vector. The first stage scales by 2**GUARD, folds
// the left half-plane onto the right one and runs its share of iterations, and
// every stage runs STAGE_ITER iterations into its own register. The angle
// register starts at ANGLE_OFFSET so that a caller's rounding constant costs no
// adder, and with ZERO_RULE the zero vector gives ANGLE_OFFSET and magnitude 0.
module lth_cordic_vector #(
    parameter int IN_W = 10,
    parameter int ITER = 12,
    parameter int GUARD = 4,
    parameter int STAGE_ITER = 2,
    parameter bit ZERO_RULE = 1'b1,
    parameter int ANGLE_OFFSET = 0,
    localparam int DATA_W = IN_W + GUARD + 2,
    localparam int LATENCY = (ITER + STAGE_ITER - 1) / STAGE_ITER
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,   // enables the data flops only
    input  logic signed [            IN_W-1:0] in_re,
    input  logic signed [            IN_W-1:0] in_im,
    output logic                               out_valid,  // in_valid delayed by LATENCY cycles
    output logic        [lth_pkg::ANGLE_W-1:0] out_angle,
    output logic signed [          DATA_W-1:0] out_mag
);

  localparam int ANGLE_W = lth_pkg::ANGLE_W;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);
  localparam logic [ANGLE_W-1:0] OFFSET = ANGLE_W'(ANGLE_OFFSET);

  localparam logic [ANGLE_W-1:0] ATAN[16] = lth_pkg::CORDIC_ATAN;

  typedef struct packed {
    logic signed [DATA_W-1:0] x;
    logic signed [DATA_W-1:0] y;
    logic [ANGLE_W-1:0] z;
    logic zero;
  } state_t;

  // Stage inputs, stage results and stage registers
  state_t start;
  state_t after[LATENCY];
  state_t stage_q[LATENCY];
  logic [LATENCY-1:0] valid_q;

  // Scale and fold
  always_comb begin
    start.x = DATA_W'(in_re) <<< GUARD;
    start.y = DATA_W'(in_im) <<< GUARD;
    start.z = OFFSET;
    start.zero = ZERO_RULE && (in_re == '0) && (in_im == '0);
    if (in_re < 0) begin
      start.x = -start.x;
      start.y = -start.y;
      start.z = OFFSET + HALF_TURN;
    end
  end

  // Iterations
  for (genvar s = 0; s < LATENCY; s++) begin : g_stage
    localparam int FIRST = s * STAGE_ITER;
    localparam int LAST = (FIRST + STAGE_ITER < ITER) ? FIRST + STAGE_ITER : ITER;

    state_t from;

    if (s == 0) begin : g_first
      assign from = start;
    end else begin : g_next
      assign from = stage_q[s-1];
    end

    always_comb begin
      logic signed [DATA_W-1:0] x_old;
      logic signed [DATA_W-1:0] y_old;

      after[s] = from;
      for (int i = FIRST; i < LAST; i++) begin
        x_old = after[s].x;
        y_old = after[s].y;
        if (!y_old[DATA_W-1]) begin
          after[s].x = x_old + (y_old >>> i);
          after[s].y = y_old - (x_old >>> i);
          after[s].z = after[s].z + ATAN[i];
        end else begin
          after[s].x = x_old - (y_old >>> i);
          after[s].y = y_old + (x_old >>> i);
          after[s].z = after[s].z - ATAN[i];
        end
      end
    end
  end

  // Valid pipeline and stage registers
  lth_cordic_stages #(
      .state_t(state_t),
      .LATENCY(LATENCY)
  ) u_stages (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_after (after),
      .out_stage(stage_q),
      .out_valid(valid_q)
  );

  assign out_valid = valid_q[LATENCY-1];
  assign out_angle = stage_q[LATENCY-1].zero ? OFFSET : stage_q[LATENCY-1].z;
  assign out_mag   = stage_q[LATENCY-1].zero ? '0 : stage_q[LATENCY-1].x;

endmodule
