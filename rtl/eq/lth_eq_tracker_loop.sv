// Tracker loop. Each beat rotates by the J register and pops one step from the
// queue into it, which forms J of the next beat. Beside the lanes we form the
// norm and phase terms of the beat's step from its J, sum the lane gradients in
// an adder tree, and push the finished step, which the beat D_J - 1 places
// later pops. Reset leaves D_J - 1 zero steps in the queue, so J_k takes the
// step of beat k - D_J.
module lth_eq_tracker_loop
  import lth_eq_pkg::*;
  import lth_eq_tracker_pkg::*;
#(
    parameter int LANES = 128
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the loop reads four fields
    input  lth_eq_cfg_t                                      in_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [       S_GRAD:0]                   beat_valid,
    input  logic                                             in_mark,
    input  logic         [PHASE_LANES-1:0][PHASE_TERM_W-1:0] lane_loop_phase_s5,
    input  lth_eq_grad_t [      LANES-1:0]                   lane_loop_grad_s7,
    output lth_eq_j_t                                        loop_lane_j_s0,
    output lth_eq_j_t                                        loop_regs_j,
    output logic                                             loop_regs_j_sat_s3,
    output lth_eq_j_t                                        loop_adapt_j_s7
);

  localparam int LEVELS = sum_levels(LANES);
  localparam int GRAD_W = GRAD_LANE_W + 2 * LEVELS;
  localparam int S_PUSH = s_push(LANES);
  localparam int QUEUE_DEPTH = D_J;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int PRELOAD = D_J - 1;
  localparam int J_SQ_W = 2 * J_W - 1;
  localparam int PJ_W = J_SQ_W + 3;
  localparam int NE_W = 20;
  localparam int NE_ROUND_W = PJ_W - J_FRAC;
  localparam int NORM_PROD_W = NE_W + J_W;
  localparam int NORM_SHIFT_BITS = J_FRAC + NORM_SHIFT;
  localparam int NORM_W = NORM_PROD_W - NORM_SHIFT_BITS;
  localparam int NAP_W = J_W + 1;
  localparam int PHASE_SUM_W = PHASE_TERM_W + 2;
  localparam int RATE_W = 20;
  localparam int STEP_SUM_W = RATE_W + 2;
  localparam int PARTS = 4;

  localparam logic signed [J_W-1:0] J_ONE = J_W'(1) <<< J_FRAC;
  localparam logic signed [J_W-1:0] J_MAX = {1'b0, {(J_W - 1) {1'b1}}};
  localparam logic signed [J_W-1:0] J_MIN = {1'b1, {(J_W - 1) {1'b0}}};
  localparam logic signed [PJ_W-1:0] PJ_ONE = PJ_W'(1) <<< (2 * J_FRAC);
  localparam logic signed [PJ_W-1:0] PJ_HALF = PJ_W'(1) <<< (J_FRAC - 1);
  localparam logic signed [NE_W-1:0] NE_MAX = {1'b0, {(NE_W - 1) {1'b1}}};
  localparam logic signed [NE_W-1:0] NE_MIN = {1'b1, {(NE_W - 1) {1'b0}}};
  localparam logic signed [NORM_PROD_W-1:0] NORM_HALF = NORM_PROD_W'(1) <<< (NORM_SHIFT_BITS - 1);
  localparam logic signed [RATE_W-1:0] RATE_MAX = {1'b0, {(RATE_W - 1) {1'b1}}};
  localparam logic signed [RATE_W-1:0] RATE_MIN = {1'b1, {(RATE_W - 1) {1'b0}}};

  if (QUEUE_DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("lth_eq_tracker_loop needs D_J to be a power of two");
  end

  if (S_PUSH > D_J - 2) begin : g_loop_check
    $error("lth_eq_tracker_loop cannot push a step within D_J - 1 beats");
  end

  typedef struct packed {
    logic              adapt_j;
    logic              phase_en;
    logic [MU_W-1:0]   mu_j;
    logic [MU_P_W-1:0] mu_p;
  } loop_cfg_t;

  typedef struct packed {
    logic signed [NAP_W-1:0] a_re;
    logic signed [NAP_W-1:0] a_im;
    logic signed [NAP_W-1:0] b_re;
    logic signed [NAP_W-1:0] b_im;
  } nap_t;

  typedef struct packed {
    logic            adapt_j;
    logic [MU_W-1:0] mu_j;
    nap_t            nap;
  } side_t;

  typedef struct packed {
    logic signed [J_W-1:0] value;
    logic                  clamped;
  } j_sum_t;

  function automatic j_sum_t j_add(logic signed [J_W-1:0] value, logic signed [J_W-1:0] step);
    logic signed [J_W:0] sum;
    j_sum_t result;
    sum = (J_W + 1)'(value) + (J_W + 1)'(step);
    result.clamped = 1'b1;
    if (sum > (J_W + 1)'(J_MAX)) begin
      result.value = J_MAX;
    end else if (sum < (J_W + 1)'(J_MIN)) begin
      result.value = J_MIN;
    end else begin
      result.value   = J_W'(sum);
      result.clamped = 1'b0;
    end
    return result;
  endfunction

  // rnd(value, shift) as the floor shift plus the bit below it
  /* verilator lint_off UNUSEDSIGNAL */  // below keeps only its lowest bit
  function automatic logic signed [J_W-1:0] j_round(logic signed [J_W-1:0] value,
                                                    logic [MU_P_W-1:0] shift);
    logic signed [J_W-1:0] below;
    logic signed [J_W-1:0] floor;
    logic half;
    below = value >>> (shift - 1'b1);
    half  = (shift != '0) && below[0];
    floor = value >>> shift;
    return floor + $signed(J_W'(half));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // rnd(G, MU_J), clamped to RATE_W bits. The clamp leaves sat(nap - rate, 18)
  // unchanged, because |nap| < 2**18.
  /* verilator lint_off UNUSEDSIGNAL */  // below keeps only its lowest bit
  function automatic logic signed [RATE_W-1:0] grad_round(logic signed [GRAD_W-1:0] value,
                                                          logic [MU_W-1:0] shift);
    logic signed [GRAD_W-1:0] below;
    logic signed [GRAD_W-1:0] floor;
    logic half;
    logic signed [RATE_W-1:0] result;
    below = value >>> (shift - 1'b1);
    half  = (shift != '0) && below[0];
    floor = value >>> shift;
    if (floor >= GRAD_W'(RATE_MAX)) begin
      result = RATE_MAX;
    end else if (floor < GRAD_W'(RATE_MIN)) begin
      result = RATE_MIN;
    end else begin
      result = RATE_W'(floor) + $signed(RATE_W'(half));
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [J_W-1:0] step_clamp(logic signed [STEP_SUM_W-1:0] sum);
    logic signed [J_W-1:0] result;
    if (sum > STEP_SUM_W'(J_MAX)) begin
      result = J_MAX;
    end else if (sum < STEP_SUM_W'(J_MIN)) begin
      result = J_MIN;
    end else begin
      result = J_W'(sum);
    end
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  logic queue_push;
  logic queue_pop;
  /* verilator lint_on UNUSEDSIGNAL */

  // Step queue and J register, stage 0
  lth_eq_j_t queue_mem[QUEUE_DEPTH];
  logic [PTR_W-1:0] queue_write_ptr;
  logic [PTR_W-1:0] queue_read_ptr;
  logic [PTR_W-1:0] queue_zeros;
  lth_eq_j_t queue_head;
  lth_eq_j_t step_push;
  lth_eq_j_t j_reg;
  logic j_reg_clamped;
  j_sum_t [PARTS-1:0] j_next;

  assign queue_pop  = beat_valid[0];

  // The preloaded zero steps are counted rather than stored, so the memory
  // needs no reset
  assign queue_head = (queue_zeros != '0) ? '0 : queue_mem[queue_read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_zeros <= PTR_W'(PRELOAD);
      queue_read_ptr <= '0;
    end else if (queue_pop && queue_zeros != '0) begin
      queue_zeros <= queue_zeros - 1'b1;
    end else if (queue_pop) begin
      queue_read_ptr <= queue_read_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_ptr <= '0;
    end else if (queue_push) begin
      queue_write_ptr <= queue_write_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_mem[queue_write_ptr] <= step_push;
    end
  end

  assign j_next[0] = j_add(j_reg.a.re, queue_head.a.re);
  assign j_next[1] = j_add(j_reg.a.im, queue_head.a.im);
  assign j_next[2] = j_add(j_reg.b.re, queue_head.b.re);
  assign j_next[3] = j_add(j_reg.b.im, queue_head.b.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_reg.a.re <= J_ONE;
      j_reg.a.im <= '0;
      j_reg.b.re <= '0;
      j_reg.b.im <= '0;
      j_reg_clamped <= 1'b0;
    end else if (queue_pop) begin
      j_reg.a.re <= j_next[0].value;
      j_reg.a.im <= j_next[1].value;
      j_reg.b.re <= j_next[2].value;
      j_reg.b.im <= j_next[3].value;
      j_reg_clamped <= j_next[0].clamped | j_next[1].clamped | j_next[2].clamped |
          j_next[3].clamped;
    end
  end

  assign loop_lane_j_s0 = j_reg;

  // J travels with its beat to the engine
  lth_eq_j_t j_pipe[1:S_ENGINE];
  logic j_clamped_s1;
  logic j_clamped_s2;

  always_ff @(posedge clk) begin
    if (beat_valid[0]) begin
      j_pipe[1] <= j_reg;
      j_clamped_s1 <= j_reg_clamped;
    end
    if (beat_valid[1]) begin
      j_clamped_s2 <= j_clamped_s1;
    end
    for (int stage = 2; stage <= S_ENGINE; stage++) begin
      if (beat_valid[stage-1]) begin
        j_pipe[stage] <= j_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_regs_j.a.re   <= J_ONE;
      loop_regs_j.a.im   <= '0;
      loop_regs_j.b.re   <= '0;
      loop_regs_j.b.im   <= '0;
      loop_regs_j_sat_s3 <= 1'b0;
    end else begin
      if (beat_valid[2]) begin
        loop_regs_j <= j_pipe[2];
      end
      loop_regs_j_sat_s3 <= beat_valid[2] & j_clamped_s2;
    end
  end

  assign loop_adapt_j_s7 = j_pipe[S_ENGINE];

  // Loop configuration, loaded by the marked beat on its way into stage 1
  loop_cfg_t cfg_s1;
  loop_cfg_t cfg_pipe[2:S_GRAD-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_s1.adapt_j <= 1'b0;
      cfg_s1.phase_en <= 1'b0;
      cfg_s1.mu_j <= MU_W'(MU_J_RESET);
      cfg_s1.mu_p <= MU_P_W'(MU_P_RESET);
    end else if (beat_valid[0] && in_mark) begin
      cfg_s1.adapt_j <= in_cfg.adapt_j;
      cfg_s1.phase_en <= in_cfg.phase_en;
      cfg_s1.mu_j <= in_cfg.mu_j;
      cfg_s1.mu_p <= in_cfg.mu_p;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid[1]) begin
      cfg_pipe[2] <= cfg_s1;
    end
    for (int stage = 3; stage < S_GRAD; stage++) begin
      if (beat_valid[stage-1]) begin
        cfg_pipe[stage] <= cfg_pipe[stage-1];
      end
    end
  end

  // Norm squares and phase rates, stage 2
  logic [J_SQ_W-1:0] j_square_s2[PARTS];
  logic signed [J_W-1:0] j_rate_pipe[PARTS][2:S_ERR];
  logic signed [J_W-1:0] j_part[PARTS];

  assign j_part[0] = j_pipe[1].a.re;
  assign j_part[1] = j_pipe[1].a.im;
  assign j_part[2] = j_pipe[1].b.re;
  assign j_part[3] = j_pipe[1].b.im;

  always_ff @(posedge clk) begin
    if (beat_valid[1]) begin
      for (int part = 0; part < PARTS; part++) begin
        j_square_s2[part] <= $unsigned(J_SQ_W'(j_part[part]) * J_SQ_W'(j_part[part]));
        j_rate_pipe[part][2] <= j_round(j_part[part], cfg_s1.mu_p);
      end
    end
    for (int stage = 3; stage <= S_ERR; stage++) begin
      if (beat_valid[stage-1]) begin
        for (int part = 0; part < PARTS; part++) begin
          j_rate_pipe[part][stage] <= j_rate_pipe[part][stage-1];
        end
      end
    end
  end

  // Norm error, stage 3
  logic signed [PJ_W-1:0] norm_power;
  logic signed [NE_ROUND_W-1:0] norm_rounded;
  logic signed [NE_W-1:0] norm_err_s3;

  assign norm_power = $signed(
      PJ_W'(j_square_s2[0])
  ) + $signed(
      PJ_W'(j_square_s2[1])
  ) + $signed(
      PJ_W'(j_square_s2[2])
  ) + $signed(
      PJ_W'(j_square_s2[3])
  ) - PJ_ONE;
  assign norm_rounded = NE_ROUND_W'((norm_power + PJ_HALF) >>> J_FRAC);

  always_ff @(posedge clk) begin
    if (beat_valid[2]) begin
      if (norm_rounded > NE_ROUND_W'(NE_MAX)) begin
        norm_err_s3 <= NE_MAX;
      end else if (norm_rounded < NE_ROUND_W'(NE_MIN)) begin
        norm_err_s3 <= NE_MIN;
      end else begin
        norm_err_s3 <= NE_W'(norm_rounded);
      end
    end
  end

  // Norm products, stage 4, and their rounding, stage 5
  logic signed [NORM_PROD_W-1:0] norm_prod_s4[PARTS];
  logic signed [NORM_W-1:0] norm_s5[PARTS];
  logic signed [J_W-1:0] j_part_s3[PARTS];

  assign j_part_s3[0] = j_pipe[3].a.re;
  assign j_part_s3[1] = j_pipe[3].a.im;
  assign j_part_s3[2] = j_pipe[3].b.re;
  assign j_part_s3[3] = j_pipe[3].b.im;

  always_ff @(posedge clk) begin
    if (beat_valid[3]) begin
      for (int part = 0; part < PARTS; part++) begin
        norm_prod_s4[part] <= NORM_PROD_W'(norm_err_s3) * NORM_PROD_W'(j_part_s3[part]);
      end
    end
    if (beat_valid[4]) begin
      for (int part = 0; part < PARTS; part++) begin
        norm_s5[part] <= NORM_W'((norm_prod_s4[part] + NORM_HALF) >>> NORM_SHIFT_BITS);
      end
    end
  end

  // Norm plus phase step for both phase directions, and the phase sum, stage 6
  // The direction is known only once the phase sum is registered, so we form
  // the three candidates here and pick one on the way into the tree.
  nap_t nap_zero_s6;
  nap_t nap_up_s6;
  nap_t nap_down_s6;
  logic signed [PHASE_SUM_W-1:0] phase_sum_s6;
  logic signed [PHASE_SUM_W-1:0] phase_sum;

  function automatic logic signed [NAP_W-1:0] grow(logic signed [J_W-1:0] value);
    return NAP_W'(value);
  endfunction

  always_comb begin
    phase_sum = '0;
    for (int lane = 0; lane < PHASE_LANES; lane++) begin
      phase_sum = phase_sum + PHASE_SUM_W'($signed(lane_loop_phase_s5[lane]));
    end
  end

  // na = -rnd(ne * a, 21); up adds j * rnd(a, MU_P), down subtracts it
  always_ff @(posedge clk) begin
    if (beat_valid[5]) begin
      phase_sum_s6 <= phase_sum;
      nap_zero_s6.a_re <= -NAP_W'(norm_s5[0]);
      nap_zero_s6.a_im <= -NAP_W'(norm_s5[1]);
      nap_zero_s6.b_re <= -NAP_W'(norm_s5[2]);
      nap_zero_s6.b_im <= -NAP_W'(norm_s5[3]);
      nap_up_s6.a_re <= -NAP_W'(norm_s5[0]) - grow(j_rate_pipe[1][S_ERR]);
      nap_up_s6.a_im <= -NAP_W'(norm_s5[1]) + grow(j_rate_pipe[0][S_ERR]);
      nap_up_s6.b_re <= -NAP_W'(norm_s5[2]) - grow(j_rate_pipe[3][S_ERR]);
      nap_up_s6.b_im <= -NAP_W'(norm_s5[3]) + grow(j_rate_pipe[2][S_ERR]);
      nap_down_s6.a_re <= -NAP_W'(norm_s5[0]) + grow(j_rate_pipe[1][S_ERR]);
      nap_down_s6.a_im <= -NAP_W'(norm_s5[1]) - grow(j_rate_pipe[0][S_ERR]);
      nap_down_s6.b_re <= -NAP_W'(norm_s5[2]) + grow(j_rate_pipe[3][S_ERR]);
      nap_down_s6.b_im <= -NAP_W'(norm_s5[3]) - grow(j_rate_pipe[2][S_ERR]);
    end
  end

  // Direction and tree side word, stage 7
  logic  phase_positive;
  logic  phase_negative;
  side_t side_s7;
  logic  valid_s7;

  assign phase_positive = cfg_pipe[S_GRAD-1].phase_en && !phase_sum_s6[PHASE_SUM_W-1] &&
      phase_sum_s6 != '0;
  assign phase_negative = cfg_pipe[S_GRAD-1].phase_en && phase_sum_s6[PHASE_SUM_W-1];

  always_ff @(posedge clk) begin
    if (beat_valid[S_GRAD-1]) begin
      side_s7.adapt_j <= cfg_pipe[S_GRAD-1].adapt_j;
      side_s7.mu_j <= cfg_pipe[S_GRAD-1].mu_j;
      if (phase_positive) begin
        side_s7.nap <= nap_down_s6;
      end else if (phase_negative) begin
        side_s7.nap <= nap_up_s6;
      end else begin
        side_s7.nap <= nap_zero_s6;
      end
    end
  end

  assign valid_s7 = beat_valid[S_GRAD];

  // Gradient sums over the lanes
  logic [LANES-1:0][PARTS-1:0][GRAD_LANE_W-1:0] grad_terms;
  logic grad_valid;
  logic [PARTS-1:0][GRAD_W-1:0] grad_sum;
  side_t grad_side;

  assign grad_terms = lane_loop_grad_s7;

  lth_eq_sum_tree #(
      .COUNT (LANES),
      .PARTS (PARTS),
      .IN_W  (GRAD_LANE_W),
      .SIDE_W($bits(side_t))
  ) u_grad_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s7),
      .in_term  (grad_terms),
      .in_side  (side_s7),
      .out_valid(grad_valid),
      .out_sum  (grad_sum),
      .out_side (grad_side)
  );

  // Gradient rate, one stage after the tree; PARTS run Ga.re, Ga.im, Gb.re, Gb.im
  // from the top of the packed lane word
  logic rate_valid;
  logic signed [RATE_W-1:0] rate[PARTS];
  nap_t rate_nap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_valid <= 1'b0;
    end else begin
      rate_valid <= grad_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grad_valid) begin
      for (int part = 0; part < PARTS; part++) begin
        if (grad_side.adapt_j) begin
          rate[part] <= grad_round($signed(grad_sum[PARTS-1-part]), grad_side.mu_j);
        end else begin
          rate[part] <= '0;
        end
      end
      rate_nap <= grad_side.nap;
    end
  end

  // Step, then queue write
  logic step_valid;

  function automatic logic signed [STEP_SUM_W-1:0] step_sum(logic signed [NAP_W-1:0] nap,
                                                            logic signed [RATE_W-1:0] gradient);
    return STEP_SUM_W'(nap) - STEP_SUM_W'(gradient);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= rate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rate_valid) begin
      step_push.a.re <= step_clamp(step_sum(rate_nap.a_re, rate[0]));
      step_push.a.im <= step_clamp(step_sum(rate_nap.a_im, rate[1]));
      step_push.b.re <= step_clamp(step_sum(rate_nap.b_re, rate[2]));
      step_push.b.im <= step_clamp(step_sum(rate_nap.b_im, rate[3]));
    end
  end

  assign queue_push = step_valid;

endmodule
