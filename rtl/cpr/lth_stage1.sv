// Stage-1 phase estimator. Every symbol is turned into its weighted fourth
// harmonic with the NCO angle removed, and we sum those terms over a centered
// window of N1 symbols, optionally across both polarizations. The argument of
// the normalized sum, divided by four and rounded, is theta1, which leaves one
// beat late because the window of beat n needs beat n+1.
module lth_stage1 #(
    parameter int LANES = 128
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // stage 1 reads N1, JOINT, RSHIFT and WEIGHT only
    input lth_pkg::lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingress_stage1_valid_s1,
    input logic ingress_stage1_mark_s1,
    input lth_pkg::lth_sym_t [lth_pkg::POLS-1:0][LANES-1:0] ingress_stage1_sym_s1,
    input logic tracker_stage1_valid_s2,  // the same beat, one cycle later
    /* verilator lint_off UNUSEDSIGNAL */  // the x4 drops the top two bits of base
    input lth_pkg::lth_nco_t tracker_stage1_nco_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic stage1_unwrap_valid_s23,  // theta1 of beat n, at cycle 23 counted from beat n+1
    output logic signed [lth_pkg::POLS-1:0][LANES-1:0][lth_pkg::THETA1_W-1:0] stage1_unwrap_theta1_s23
);

  import lth_pkg::*;

  // Schedule points inside the stage
  localparam int T_RAMP = 7;
  localparam int T_WEIGHT = 8;
  localparam int T_TERM = 11;
  localparam int T_WINDOW = 15;

  localparam int NCO_W = ANGLE_W - 2;
  localparam logic [NCO_W-1:0] INDEX_ROUND = NCO_W'(1) << (NCO_W - TRIG_INDEX_W - 1);
  localparam int GROUP_LANES = (LANES < 8) ? LANES : 8;
  localparam int GROUPS = LANES / GROUP_LANES;
  localparam int HALF_W = N1_W - 1;
  localparam logic [HALF_W-1:0] LAST_HALF = HALF_W'(LANES - 1);
  localparam int ARG_IN_W = NORM1_SB + 1;
  localparam int ARG_ROUND = 1 << (ANGLE_W - THETA1_W - 1);

  typedef struct packed {
    logic [2:0] rshift;
    logic [WEIGHTS-1:0][WEIGHT_W-1:0] weights;
  } weight_cfg_t;

  typedef struct packed {
    logic [HALF_W-1:0] half;
    logic joint;
  } window_cfg_t;

  // The reset N1 of 17 is longer than two beats at LANES 4 and 8, so we clamp
  // h to LANES-1 there instead of letting the window shifters wrap.
  function automatic logic [HALF_W-1:0] window_half(logic [N1_W-1:0] n1);
    logic [HALF_W-1:0] half;

    half = HALF_W'(n1 >> 1);
    return ({1'b0, half} > {1'b0, LAST_HALF}) ? LAST_HALF : half;
  endfunction

  // Front control pipeline, cycles 2 to 11
  logic [T_TERM:T_IN+1] front_valid_q;
  logic [T_TERM-1:T_IN+1] front_mark_q;

  // NCO ramp
  logic [NCO_W-1:0] base_s3;
  logic [NCO_W-1:0] base_s4;
  logic [NCO_W-1:0] base_s5;
  logic [NCO_W-1:0] base_s6;
  logic [NCO_W-1:0] base_s7;
  logic signed [FREQ_W-1:0] freq_s3;
  logic signed [FREQ_W-1:0] freq_s4;
  logic signed [FREQ_W-1:0] freq_s5;
  logic signed [FREQ_W-1:0] freq_s6;
  logic [LANES-1:0][NCO_W-1:0] ramp_s7;
  logic [LANES-1:0][NCO_W-1:0] lane_nco_s8;

  // Configuration copies
  logic [GROUPS-1:0] weight_load_q;
  weight_cfg_t [GROUPS-1:0] weight_cfg_q;
  window_cfg_t window_cfg_q;

  // Terms and windows
  logic signed [POLS-1:0][LANES-1:0][TERM1_W-1:0] term_re;
  logic signed [POLS-1:0][LANES-1:0][TERM1_W-1:0] term_im;
  logic [POLS-1:0] window_re_valid;
  logic [POLS-1:0] window_im_valid;
  logic signed [POLS-1:0][LANES-1:0][SUM1_W-1:0] window_re;
  logic signed [POLS-1:0][LANES-1:0][SUM1_W-1:0] window_im;

  // Joint mode beside the window
  logic joint_release;
  logic joint_held;
  logic [T_WINDOW:T_TERM+1] joint_valid_q;
  logic [T_WINDOW:T_TERM+1] joint_q;

  // Joint sum, normalization and argument
  logic back_valid_s16;
  logic back_valid_s17;
  logic signed [POLS-1:0][LANES-1:0][JOINT1_W-1:0] field_re_s16;
  logic signed [POLS-1:0][LANES-1:0][JOINT1_W-1:0] field_im_s16;
  logic signed [POLS-1:0][LANES-1:0][ARG_IN_W-1:0] norm_re;
  logic signed [POLS-1:0][LANES-1:0][ARG_IN_W-1:0] norm_im;
  logic signed [POLS-1:0][LANES-1:0][ARG_IN_W-1:0] norm_re_s17;
  logic signed [POLS-1:0][LANES-1:0][ARG_IN_W-1:0] norm_im_s17;
  /* verilator lint_off UNUSEDSIGNAL */  // lane 0 of polarization 0 stands for every lane
  logic [POLS-1:0][LANES-1:0] arg_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the low byte only carried the rounding
  logic [POLS-1:0][LANES-1:0][ANGLE_W-1:0] arg_angle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Front control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid_q <= '0;
      front_mark_q  <= '0;
    end else begin
      front_valid_q <= {front_valid_q[T_TERM-1:T_IN+1], ingress_stage1_valid_s1};
      front_mark_q  <= {front_mark_q[T_TERM-2:T_IN+1], ingress_stage1_mark_s1};
    end
  end

  // NCO words travel as one word up to the ramp
  always_ff @(posedge clk) begin
    if (tracker_stage1_valid_s2) begin
      base_s3 <= tracker_stage1_nco_s2.base[NCO_W-1:0];
      freq_s3 <= tracker_stage1_nco_s2.freq;
    end
    if (front_valid_q[T_NCO+1]) begin
      base_s4 <= base_s3;
      freq_s4 <= freq_s3;
    end
    if (front_valid_q[T_NCO+2]) begin
      base_s5 <= base_s4;
      freq_s5 <= freq_s4;
    end
    if (front_valid_q[T_NCO+3]) begin
      base_s6 <= base_s5;
      freq_s6 <= freq_s5;
    end
  end

  // Lane offsets i * W, with the half step of the table index folded in
  always_ff @(posedge clk) begin
    if (front_valid_q[T_RAMP-1]) begin
      base_s7 <= base_s6;
      for (int i = 0; i < LANES; i++) begin
        ramp_s7[i] <= NCO_W'(NCO_W'(i) * NCO_W'(freq_s6)) - INDEX_ROUND;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (front_valid_q[T_RAMP]) begin
      for (int i = 0; i < LANES; i++) begin
        lane_nco_s8[i] <= base_s7 + ramp_s7[i];
      end
    end
  end

  // Weight copies, one per lane group to keep the fan-out of the table local.
  // They load one cycle after the marked beat passes cycle 6, so the marked
  // beat is the first to see them at cycle 8.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_load_q <= '0;
    end else begin
      weight_load_q <= {GROUPS{front_valid_q[T_WEIGHT-2] & front_mark_q[T_WEIGHT-2]}};
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_weight_copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_cfg_q[g] <= '{rshift: CFG_RESET.rshift, weights: CFG_RESET.weights};
      end else if (weight_load_q[g]) begin
        weight_cfg_q[g] <= '{rshift: regs_all_cfg.rshift, weights: regs_all_cfg.weights};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cfg_q <= '{half: window_half(CFG_RESET.n1), joint: CFG_RESET.joint};
    end else if (front_valid_q[T_TERM-1] & front_mark_q[T_TERM-1]) begin
      window_cfg_q <= '{half: window_half(regs_all_cfg.n1), joint: regs_all_cfg.joint};
    end
  end

  // Terms
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      lth_stage1_term u_term (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (ingress_stage1_valid_s1),
          .in_sym    (ingress_stage1_sym_s1[p][i]),
          .in_nco    (lane_nco_s8[i]),
          .in_rshift (weight_cfg_q[i/GROUP_LANES].rshift),
          .in_weights(weight_cfg_q[i/GROUP_LANES].weights),
          .out_re    (term_re[p][i]),
          .out_im    (term_im[p][i])
      );
    end

    // Windows
    lth_window_sum #(
        .LANES (LANES),
        .TERM_W(TERM1_W),
        .SUM_W (SUM1_W),
        .HALF_W(HALF_W)
    ) u_window_re (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (front_valid_q[T_TERM]),
        .in_term  (term_re[p]),
        .in_half  (window_cfg_q.half),
        .out_valid(window_re_valid[p]),
        .out_sum  (window_re[p])
    );

    lth_window_sum #(
        .LANES (LANES),
        .TERM_W(TERM1_W),
        .SUM_W (SUM1_W),
        .HALF_W(HALF_W)
    ) u_window_im (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (front_valid_q[T_TERM]),
        .in_term  (term_im[p]),
        .in_half  (window_cfg_q.half),
        .out_valid(window_im_valid[p]),
        .out_sum  (window_im[p])
    );
  end

  // JOINT of the held beat follows its window
  lth_beat_hold #(
      .WIDTH(1)
  ) u_joint_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (front_valid_q[T_TERM]),
      .in_data  (window_cfg_q.joint),
      .out_valid(joint_release),
      .out_data (joint_held)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joint_valid_q <= '0;
    end else begin
      joint_valid_q <= {joint_valid_q[T_WINDOW-1:T_TERM+1], joint_release};
    end
  end

  always_ff @(posedge clk) begin
    if (joint_release) begin
      joint_q[T_TERM+1] <= joint_held;
    end
    for (int s = T_TERM + 2; s <= T_WINDOW; s++) begin
      if (joint_valid_q[s-1]) begin
        joint_q[s] <= joint_q[s-1];
      end
    end
  end

  // Joint sum
  for (genvar p = 0; p < POLS; p++) begin : g_field
    always_ff @(posedge clk) begin
      if (window_re_valid[p]) begin
        for (int i = 0; i < LANES; i++) begin
          field_re_s16[p][i] <= joint_q[T_WINDOW] ? JOINT1_W'($signed(window_re[0][i])) +
              JOINT1_W'($signed(window_re[1][i])) : JOINT1_W'($signed(window_re[p][i]));
        end
      end
      if (window_im_valid[p]) begin
        for (int i = 0; i < LANES; i++) begin
          field_im_s16[p][i] <= joint_q[T_WINDOW] ? JOINT1_W'($signed(window_im[0][i])) +
              JOINT1_W'($signed(window_im[1][i])) : JOINT1_W'($signed(window_im[p][i]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_s16 <= 1'b0;
      back_valid_s17 <= 1'b0;
    end else begin
      back_valid_s16 <= window_re_valid[0];
      back_valid_s17 <= back_valid_s16;
    end
  end

  // Normalization and argument
  for (genvar p = 0; p < POLS; p++) begin : g_arg_pol
    for (genvar i = 0; i < LANES; i++) begin : g_arg_lane
      lth_norm #(
          .IN_W(JOINT1_W),
          .SB  (NORM1_SB)
      ) u_norm (
          .in_re (field_re_s16[p][i]),
          .in_im (field_im_s16[p][i]),
          .out_re(norm_re[p][i]),
          .out_im(norm_im[p][i])
      );

      always_ff @(posedge clk) begin
        if (back_valid_s16) begin
          norm_re_s17[p][i] <= norm_re[p][i];
          norm_im_s17[p][i] <= norm_im[p][i];
        end
      end

      // The angle starts at the rounding constant of the divide by four
      lth_cordic_vector #(
          .IN_W        (ARG_IN_W),
          .ITER        (S1_ARG_ITER),
          .GUARD       (2),
          .STAGE_ITER  (2),
          .ZERO_RULE   (1'b1),
          .ANGLE_OFFSET(ARG_ROUND)
      ) u_arg (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (back_valid_s17),
          .in_re    (norm_re_s17[p][i]),
          .in_im    (norm_im_s17[p][i]),
          .out_valid(arg_valid[p][i]),
          .out_angle(arg_angle[p][i]),
          /* verilator lint_off PINCONNECTEMPTY */  // only the angle of the sum is used
          .out_mag  ()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      assign stage1_unwrap_theta1_s23[p][i] = arg_angle[p][i][ANGLE_W-1-:THETA1_W];
    end
  end

  assign stage1_unwrap_valid_s23 = arg_valid[0][0];

endmodule
