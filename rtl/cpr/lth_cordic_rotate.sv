// Pipelined rotation CORDIC that turns VECTORS vectors by one shared A24
// angle, so the angle path is built once. With FOLD a first stage turns
// angles beyond a quarter turn by a half turn, and the last stage rounds
// ROUND_SHIFT fraction bits away (halves up) into the output register. With
// ANGLE_NEGATED the caller passes -t and we track the negated residual, which
// saves a carry chain in front of the first direction.
module lth_cordic_rotate #(
    parameter int IN_W = 16,
    parameter int OUT_W = 16,
    parameter int ITER = 12,
    parameter int GUARD = 2,
    parameter bit FOLD = 1'b0,
    parameter int STAGE_ITER = 2,
    parameter int ROUND_SHIFT = 2,
    parameter int VECTORS = 1,
    parameter bit ANGLE_NEGATED = 1'b0,
    localparam int DATA_W = IN_W + GUARD + 3,
    localparam int ITER_STAGES = (ITER + STAGE_ITER - 1) / STAGE_ITER,
    localparam int LATENCY = ITER_STAGES + (FOLD ? 1 : 0)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          in_valid,   // enables the data flops only
    input  logic signed [         VECTORS-1:0][ IN_W-1:0] in_re,
    input  logic signed [         VECTORS-1:0][ IN_W-1:0] in_im,
    input  logic        [lth_pkg::ANGLE_W-1:0]            in_angle,   // t, or -t with ANGLE_NEGATED
    output logic                                          out_valid,  // in_valid delayed by LATENCY
    output logic signed [         VECTORS-1:0][OUT_W-1:0] out_re,
    output logic signed [         VECTORS-1:0][OUT_W-1:0] out_im
);

  localparam int ANGLE_W = lth_pkg::ANGLE_W;
  localparam int ROUND_W = DATA_W - ROUND_SHIFT;
  localparam logic signed [DATA_W-1:0] ROUND_BIAS =
      (ROUND_SHIFT > 0) ? DATA_W'(1) <<< (ROUND_SHIFT - 1) : '0;

  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  localparam logic [ANGLE_W-1:0] ATAN[16] = lth_pkg::CORDIC_ATAN;

  typedef struct packed {
    logic signed [DATA_W-1:0] x;
    logic signed [DATA_W-1:0] y;
  } point_t;

  typedef struct packed {
    point_t [VECTORS-1:0] point;
    logic signed [ANGLE_W-1:0] z;
  } state_t;

  // Counter-clockwise step when the residual z is at least 0. A negated
  // residual -z must be at most 0 instead, except that a start at exactly the
  // half turn wraps to z = -2**23 and so turns clockwise.
  function automatic logic turn_left(input logic [ANGLE_W-1:0] residual, input logic first);
    if (!ANGLE_NEGATED) begin
      return !residual[ANGLE_W-1];
    end
    if (residual[ANGLE_W-1]) begin
      return !(first && residual == HALF_TURN);
    end
    return residual == '0;
  endfunction

  state_t start;
  state_t after[LATENCY];
  state_t stage_q[LATENCY-1];
  logic [LATENCY-1:0] valid_q;

  // Scale
  always_comb begin
    for (int v = 0; v < VECTORS; v++) begin
      start.point[v].x = DATA_W'($signed(in_re[v])) <<< GUARD;
      start.point[v].y = DATA_W'($signed(in_im[v])) <<< GUARD;
    end
    start.z = in_angle;
  end

  for (genvar s = 0; s < LATENCY; s++) begin : g_stage
    state_t from;

    if (s == 0) begin : g_first
      assign from = start;
    end else begin : g_next
      assign from = stage_q[s-1];
    end

    if (FOLD && s == 0) begin : g_fold
      // The fold flips the top angle bit, which is the same as subtracting a half turn
      always_comb begin
        after[s] = from;
        if (from.z[ANGLE_W-1] != from.z[ANGLE_W-2]) begin
          for (int v = 0; v < VECTORS; v++) begin
            after[s].point[v].x = -from.point[v].x;
            after[s].point[v].y = -from.point[v].y;
          end
          after[s].z[ANGLE_W-1] = ~from.z[ANGLE_W-1];
        end
      end
    end else begin : g_iterate
      localparam int FIRST = (s - (FOLD ? 1 : 0)) * STAGE_ITER;
      localparam int LAST = (FIRST + STAGE_ITER < ITER) ? FIRST + STAGE_ITER : ITER;

      always_comb begin
        point_t old;
        logic   left;

        after[s] = from;
        for (int i = FIRST; i < LAST; i++) begin
          left = turn_left(after[s].z, i == 0);
          for (int v = 0; v < VECTORS; v++) begin
            old = after[s].point[v];
            if (left) begin
              after[s].point[v].x = old.x - (old.y >>> i);
              after[s].point[v].y = old.y + (old.x >>> i);
            end else begin
              after[s].point[v].x = old.x + (old.y >>> i);
              after[s].point[v].y = old.y - (old.x >>> i);
            end
          end
          if (left != ANGLE_NEGATED) begin
            after[s].z = after[s].z - ATAN[i];
          end else begin
            after[s].z = after[s].z + ATAN[i];
          end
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

  // Round into the output register
  always_ff @(posedge clk) begin
    if (valid_q[LATENCY-2]) begin
      for (int v = 0; v < VECTORS; v++) begin
        out_re[v] <= OUT_W'(ROUND_W'((after[LATENCY-1].point[v].x + ROUND_BIAS) >>> ROUND_SHIFT));
        out_im[v] <= OUT_W'(ROUND_W'((after[LATENCY-1].point[v].y + ROUND_BIAS) >>> ROUND_SHIFT));
      end
    end
  end

  if (LATENCY < 2) begin : g_latency_check
    $error("lth_cordic_rotate needs at least two stages");
  end

  if (FOLD && ANGLE_NEGATED) begin : g_negated_check
    $error("lth_cordic_rotate folds only a plain angle");
  end

  assign out_valid = valid_q[LATENCY-1];

endmodule
