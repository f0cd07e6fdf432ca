// Paired CORDIC of stage 2. A vectoring CORDIC finds the angle of the
// normalized window sum, and a second datapath turns the centre symbol
// clockwise by that angle with the same fold and the same direction bits, so
// the symbol is derotated without ever forming the angle. The first stage
// folds and runs the odd iteration left over, and every later stage runs
// STAGE_ITER iterations, rounding the turned symbol in the last one.
module lth_cordic_paired #(
    parameter int VEC_W = 17,
    parameter int ROT_W = 16,
    parameter int OUT_W = 16,
    parameter int ITER = 15,
    parameter int VEC_GUARD = 3,
    parameter int ROT_GUARD = 2,
    parameter int STAGE_ITER = 2,
    localparam int VEC_DATA_W = VEC_W + VEC_GUARD + 3,
    localparam int ROT_DATA_W = ROT_W + ROT_GUARD + 3,
    localparam int LATENCY = (ITER + STAGE_ITER - 1) / STAGE_ITER
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,    // enables the data flops only
    input  logic signed [           VEC_W-1:0] in_vec_re,
    input  logic signed [           VEC_W-1:0] in_vec_im,
    input  logic signed [           ROT_W-1:0] in_rot_re,
    input  logic signed [           ROT_W-1:0] in_rot_im,
    output logic                               out_valid,   // in_valid delayed by LATENCY
    output logic        [lth_pkg::ANGLE_W-1:0] out_angle,
    output logic signed [           OUT_W-1:0] out_rot_re,
    output logic signed [           OUT_W-1:0] out_rot_im
);

  localparam int ANGLE_W = lth_pkg::ANGLE_W;
  localparam int FIRST_ITER = ITER - (LATENCY - 1) * STAGE_ITER;
  localparam int ROUND_W = ROT_DATA_W - ROT_GUARD;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);
  localparam logic signed [ROT_DATA_W-1:0] ROUND_BIAS =
      (ROT_GUARD > 0) ? ROT_DATA_W'(1) <<< (ROT_GUARD - 1) : '0;

  localparam logic [ANGLE_W-1:0] ATAN[16] = lth_pkg::CORDIC_ATAN;

  typedef struct packed {
    logic signed [VEC_DATA_W-1:0] x;
    logic signed [VEC_DATA_W-1:0] y;
    logic [ANGLE_W-1:0] z;
    logic signed [ROT_DATA_W-1:0] rot_x;
    logic signed [ROT_DATA_W-1:0] rot_y;
  } state_t;

  state_t start;
  state_t after[LATENCY];
  state_t stage_q[LATENCY-1];
  logic [LATENCY-1:0] valid_q;

  // Scale and fold
  always_comb begin
    start.x = VEC_DATA_W'(in_vec_re) <<< VEC_GUARD;
    start.y = VEC_DATA_W'(in_vec_im) <<< VEC_GUARD;
    start.z = '0;
    start.rot_x = ROT_DATA_W'(in_rot_re) <<< ROT_GUARD;
    start.rot_y = ROT_DATA_W'(in_rot_im) <<< ROT_GUARD;
    if (in_vec_re < 0) begin
      start.x = -start.x;
      start.y = -start.y;
      start.z = HALF_TURN;
      start.rot_x = -start.rot_x;
      start.rot_y = -start.rot_y;
    end
  end

  // Iterations, each turning the symbol the way the vector went
  for (genvar s = 0; s < LATENCY; s++) begin : g_stage
    localparam int FIRST = (s == 0) ? 0 : FIRST_ITER + (s - 1) * STAGE_ITER;
    localparam int LAST = (s == 0) ? FIRST_ITER : FIRST + STAGE_ITER;

    state_t from;

    if (s == 0) begin : g_first
      assign from = start;
    end else begin : g_next
      assign from = stage_q[s-1];
    end

    always_comb begin
      state_t old;

      after[s] = from;
      for (int i = FIRST; i < LAST; i++) begin
        old = after[s];
        if (!old.y[VEC_DATA_W-1]) begin
          after[s].x = old.x + (old.y >>> i);
          after[s].y = old.y - (old.x >>> i);
          after[s].z = old.z + ATAN[i];
          after[s].rot_x = old.rot_x + (old.rot_y >>> i);
          after[s].rot_y = old.rot_y - (old.rot_x >>> i);
        end else begin
          after[s].x = old.x - (old.y >>> i);
          after[s].y = old.y + (old.x >>> i);
          after[s].z = old.z - ATAN[i];
          after[s].rot_x = old.rot_x - (old.rot_y >>> i);
          after[s].rot_y = old.rot_y + (old.rot_x >>> i);
        end
      end
    end
  end

  // Valid pipeline and stage registers
  lth_cordic_stages #(
      .state_t  (state_t),
      .LATENCY  (LATENCY),
      .REGISTERS(LATENCY - 1)
  ) u_stages (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_after (after[0:LATENCY-2]),
      .out_stage(stage_q),
      .out_valid(valid_q)
  );

  // Angle and rounded symbol into the output register
  always_ff @(posedge clk) begin
    if (valid_q[LATENCY-2]) begin
      out_angle  <= after[LATENCY-1].z;
      out_rot_re <= OUT_W'(ROUND_W'((after[LATENCY-1].rot_x + ROUND_BIAS) >>> ROT_GUARD));
      out_rot_im <= OUT_W'(ROUND_W'((after[LATENCY-1].rot_y + ROUND_BIAS) >>> ROT_GUARD));
    end
  end

  if (LATENCY < 2) begin : g_latency_check
    $error("lth_cordic_paired needs at least two stages");
  end

  assign out_valid = valid_q[LATENCY-1];

endmodule
