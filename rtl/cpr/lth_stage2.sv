// Stage-2 maximum-likelihood refinement. We turn every symbol by its NCO
// angle (y) and then by the stage-1 phase (x1), slice x1, and sum conj(d) * y
// turned by the unwrap quadrant over a centred window of N2 symbols. The
// paired CORDIC finds the angle P of that sum and turns the centre symbol y by
// it, giving x2. Without HAS_ML only the two rotations are built, and the beat
// still waits in a one-beat hold so that the output keeps its schedule.
module lth_stage2
  import lth_pkg::*;
#(
    parameter int LANES = 128,
    parameter bit HAS_ML = 1'b1,
    parameter bit HAS_CROSS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the reduced build keeps no configuration
    input lth_pkg::lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingress_stage2_valid_s4,  // beat n, counted from beat n+1
    /* verilator lint_off UNUSEDSIGNAL */  // the reduced build keeps no configuration
    input logic ingress_stage2_mark_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input lth_pkg::lth_sym_t [lth_pkg::POLS-1:0][LANES-1:0] ingress_stage2_sym_s4,
    input lth_pkg::lth_nco_t ingress_stage2_nco_s4,
    input logic stage1_stage2_valid_s23,  // beat n, counted from beat n+1
    input logic signed [lth_pkg::POLS-1:0][LANES-1:0][lth_pkg::THETA1_W-1:0] stage1_stage2_theta1_s23,
    input logic unwrap_stage2_valid_s25,  // beat n, counted from beat n+1
    input logic [lth_pkg::POLS-1:0][LANES-1:0][1:0] unwrap_stage2_quad_s25,
    output logic stage2_slip_valid_s45,  // beat n, counted from beat n+2
    output lth_pkg::lth_fix_t [lth_pkg::POLS-1:0][LANES-1:0] stage2_slip_x2_s45,
    output logic [lth_pkg::POLS-1:0][LANES-1:0][lth_pkg::ANGLE_W-1:0] stage2_slip_phase_s45,
    output logic [lth_pkg::POLS-1:0][LANES-1:0][1:0] stage2_slip_quad_s45
);

  // Rotation settings and schedule points
  localparam int NCO_GUARD = 10;
  localparam int NCO_ROUND = NCO_GUARD - Y_FRAC;
  localparam int X1_GUARD = 2;
  localparam int X1_STAGE_ITER = 2;
  localparam int THETA1_SHIFT = ANGLE_W - 18;
  localparam int T_RAMP = T_S2_IN + 2;
  localparam int T_Y = T_RAMP + 1 + NCO_ROT_ITER;
  localparam int T_X1 = T_Y + X1_ROT_ITER / X1_STAGE_ITER;
  localparam int T_DEC = T_X1 + 1;
  localparam int T_TERM = T_DEC + 1;
  localparam int WINDOW_LAT = 4;
  localparam int T_WINDOW = T_TERM + WINDOW_LAT;
  localparam int T_JOINT = T_WINDOW + 1;
  localparam int T_NORM = T_JOINT + 1;
  localparam int PAIRED_STAGE_ITER = 2;
  localparam int PAIRED_LAT = (PAIRED_ITER + PAIRED_STAGE_ITER - 1) / PAIRED_STAGE_ITER;

  // Checker taps, each pair equal in every cycle
  localparam int ALIGN_CHECKS = 11;

  if (T_Y != T_S1_OUT || T_NORM + PAIRED_LAT != T_S2_OUT) begin : g_schedule_check
    $error("lth_stage2 steps do not add up to the schedule");
  end

  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  logic [ALIGN_CHECKS-1:0] align_valid;
  logic [ALIGN_CHECKS-1:0] align_reference;
  /* verilator lint_on UNUSEDSIGNAL */

  // NCO ramp, base + i*W, negated
  logic valid_s5;
  logic valid_s6;
  logic [ANGLE_W-1:0] nco_base_s5;
  logic [LANES-1:0][ANGLE_W-1:0] nco_offset_s5;
  logic [LANES-1:0][ANGLE_W-1:0] nco_angle_s6;
  lth_sym_t [POLS-1:0][LANES-1:0] sym_s5;
  lth_sym_t [POLS-1:0][LANES-1:0] sym_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s5 <= ingress_stage2_valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_stage2_valid_s4) begin
      nco_base_s5 <= ingress_stage2_nco_s4.base;
      for (int lane = 0; lane < LANES; lane++) begin
        nco_offset_s5[lane] <= ANGLE_W'(int'(ingress_stage2_nco_s4.freq) * lane);
      end
      sym_s5 <= ingress_stage2_sym_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int lane = 0; lane < LANES; lane++) begin
        nco_angle_s6[lane] <= -(nco_base_s5 + nco_offset_s5[lane]);
      end
      sym_s6 <= sym_s5;
    end
  end

  // NCO rotation, both polarizations of a lane on one angle path
  logic [LANES-1:0] nco_valid_s23;
  lth_fix_t [POLS-1:0][LANES-1:0] y_s23;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_nco_lane
    logic signed [POLS-1:0][SYM_W-1:0] sym_re;
    logic signed [POLS-1:0][SYM_W-1:0] sym_im;
    logic signed [POLS-1:0][  Y_W-1:0] y_re;
    logic signed [POLS-1:0][  Y_W-1:0] y_im;

    for (genvar p = 0; p < POLS; p++) begin : g_pol
      assign sym_re[p] = sym_s6[p][lane].re;
      assign sym_im[p] = sym_s6[p][lane].im;
      assign y_s23[p][lane].re = y_re[p];
      assign y_s23[p][lane].im = y_im[p];
    end

    lth_cordic_rotate #(
        .IN_W(SYM_W),
        .OUT_W(Y_W),
        .ITER(NCO_ROT_ITER),
        .GUARD(NCO_GUARD),
        .FOLD(1'b1),
        .STAGE_ITER(1),
        .ROUND_SHIFT(NCO_ROUND),
        .VECTORS(POLS)
    ) u_nco_rotate (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(valid_s6),
        .in_re(sym_re),
        .in_im(sym_im),
        .in_angle(nco_angle_s6[lane]),
        .out_valid(nco_valid_s23[lane]),
        .out_re(y_re),
        .out_im(y_im)
    );
  end

  // Stage-1 rotation by -theta1, passed as theta1 to the negated angle input
  logic [POLS-1:0][LANES-1:0] x1_valid_s29;
  lth_fix_t [POLS-1:0][LANES-1:0] x1_s29;

  for (genvar p = 0; p < POLS; p++) begin : g_x1_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [ANGLE_W-1:0] angle;

      assign angle = ANGLE_W'($signed(stage1_stage2_theta1_s23[p][lane])) << THETA1_SHIFT;

      lth_cordic_rotate #(
          .IN_W(Y_W),
          .OUT_W(Y_W),
          .ITER(X1_ROT_ITER),
          .GUARD(X1_GUARD),
          .FOLD(1'b0),
          .STAGE_ITER(X1_STAGE_ITER),
          .ROUND_SHIFT(X1_GUARD),
          .VECTORS(1),
          .ANGLE_NEGATED(1'b1)
      ) u_x1_rotate (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(stage1_stage2_valid_s23),
          .in_re(y_s23[p][lane].re),
          .in_im(y_s23[p][lane].im),
          .in_angle(angle),
          .out_valid(x1_valid_s29[p][lane]),
          .out_re(x1_s29[p][lane].re),
          .out_im(x1_s29[p][lane].im)
      );
    end
  end

  if (HAS_ML) begin : g_ml
    localparam int TH_W = 20;
    localparam int HALF_W = N2_W - 1;
    localparam int GROUP_LANES = 16;
    localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

    typedef struct packed {
      logic signed [SUM2_W-1:0] re;
      logic signed [SUM2_W-1:0] im;
    } sum_t;

    typedef struct packed {
      logic signed [JOINT2_W-1:0] re;
      logic signed [JOINT2_W-1:0] im;
    } joint_t;

    typedef struct packed {
      logic signed [NORM2_SB:0] re;
      logic signed [NORM2_SB:0] im;
    } norm_t;

    // Configuration of every beat
    logic epoch_s4;
    logic epoch_s29;
    logic epoch_s30;
    logic centre_epoch_s35;
    logic [GROUPS-1:0][4:0][TH_W-1:0] slice_threshold;
    lth_mod_e [GROUPS-1:0] slice_mod;
    logic [HALF_W-1:0] half_s30;
    logic joint_s35;

    lth_stage2_cfg #(
        .LANES (LANES),
        .GROUPS(GROUPS),
        .TH_W  (TH_W),
        .HALF_W(HALF_W)
    ) u_cfg (
        .clk(clk),
        .rst_n(rst_n),
        .regs_all_cfg(regs_all_cfg),
        .in_valid_s4(ingress_stage2_valid_s4),
        .in_mark_s4(ingress_stage2_mark_s4),
        .out_epoch_s4(epoch_s4),
        .slice_epoch(epoch_s29),
        .slice_threshold(slice_threshold),
        .slice_mod(slice_mod),
        .half_epoch(epoch_s30),
        .half(half_s30),
        .joint_epoch(centre_epoch_s35),
        .joint(joint_s35)
    );

    // Epoch of every beat, carried to the slicer
    logic epoch_valid_s29;

    lth_delay_mem #(
        .WIDTH(1),
        .DEPTH(T_X1 - T_S2_IN)
    ) u_epoch_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(ingress_stage2_valid_s4),
        .in_data(epoch_s4),
        .out_valid(epoch_valid_s29),
        .out_data(epoch_s29)
    );

    // y and m waiting for the decision
    logic y_valid_s30;
    logic quad_valid_s30;
    lth_fix_t [POLS-1:0][LANES-1:0] y_s30;
    logic [POLS-1:0][LANES-1:0][1:0] quad_s30;

    lth_delay_mem #(
        .WIDTH(POLS * LANES * 2 * Y_W),
        .DEPTH(T_DEC - T_Y)
    ) u_y_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(nco_valid_s23[0]),
        .in_data(y_s23),
        .out_valid(y_valid_s30),
        .out_data(y_s30)
    );

    lth_delay_mem #(
        .WIDTH(POLS * LANES * 2),
        .DEPTH(T_DEC - T_UNWRAP_OUT)
    ) u_quad_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(unwrap_stage2_valid_s25),
        .in_data(unwrap_stage2_quad_s25),
        .out_valid(quad_valid_s30),
        .out_data(quad_s30)
    );

    // Slicer
    logic dec_valid_s30;
    lth_dec_t [POLS-1:0][LANES-1:0] dec;
    lth_dec_t [POLS-1:0][LANES-1:0] dec_s30;

    for (genvar p = 0; p < POLS; p++) begin : g_slice_pol
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        lth_slicer #(
            .HAS_CROSS(HAS_CROSS),
            .IN_W(Y_W),
            .TH_W(TH_W)
        ) u_slicer (
            .in_re(x1_s29[p][lane].re),
            .in_im(x1_s29[p][lane].im),
            .in_threshold(slice_threshold[lane/GROUP_LANES]),
            .in_mod(slice_mod[lane/GROUP_LANES]),
            .out_dec(dec[p][lane])
        );
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dec_valid_s30 <= 1'b0;
      end else begin
        dec_valid_s30 <= x1_valid_s29[0][0];
      end
    end

    always_ff @(posedge clk) begin
      if (x1_valid_s29[0][0]) begin
        dec_s30   <= dec;
        epoch_s30 <= epoch_s29;
      end
    end

    // Conjugate product, turned by m
    logic term_valid_s31;
    logic [HALF_W-1:0] half_s31;
    logic signed [POLS-1:0][LANES-1:0][TERM2_W-1:0] term_re_s31;
    logic signed [POLS-1:0][LANES-1:0][TERM2_W-1:0] term_im_s31;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        term_valid_s31 <= 1'b0;
      end else begin
        term_valid_s31 <= dec_valid_s30;
      end
    end

    always_ff @(posedge clk) begin
      if (dec_valid_s30) begin
        half_s31 <= half_s30;
      end
    end

    for (genvar p = 0; p < POLS; p++) begin : g_term_pol
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        logic signed [  DEC_W-1:0] turned_re;
        logic signed [  DEC_W-1:0] turned_im;
        logic signed [TERM2_W-1:0] product_re;
        logic signed [TERM2_W-1:0] product_im;

        // conj(d) * j**m first, on the short operand
        always_comb begin
          case (quad_s30[p][lane])
            2'd0: begin
              turned_re = dec_s30[p][lane].re;
              turned_im = -dec_s30[p][lane].im;
            end
            2'd1: begin
              turned_re = dec_s30[p][lane].im;
              turned_im = dec_s30[p][lane].re;
            end
            2'd2: begin
              turned_re = -dec_s30[p][lane].re;
              turned_im = dec_s30[p][lane].im;
            end
            default: begin
              turned_re = -dec_s30[p][lane].im;
              turned_im = -dec_s30[p][lane].re;
            end
          endcase
        end

        assign product_re = TERM2_W'(turned_re) * TERM2_W'(y_s30[p][lane].re) -
            TERM2_W'(turned_im) * TERM2_W'(y_s30[p][lane].im);
        assign product_im = TERM2_W'(turned_re) * TERM2_W'(y_s30[p][lane].im) +
            TERM2_W'(turned_im) * TERM2_W'(y_s30[p][lane].re);

        always_ff @(posedge clk) begin
          if (dec_valid_s30) begin
            term_re_s31[p][lane] <= product_re;
            term_im_s31[p][lane] <= product_im;
          end
        end
      end
    end

    // Centre symbol held across the window point
    localparam int HOLD_W = POLS * LANES * (2 * Y_W + 2) + 1;

    logic held_valid_s30;
    lth_fix_t [POLS-1:0][LANES-1:0] held_y_s30;
    logic [POLS-1:0][LANES-1:0][1:0] held_quad_s30;
    logic held_epoch_s30;

    lth_beat_hold #(
        .WIDTH(HOLD_W)
    ) u_centre_hold (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(dec_valid_s30),
        .in_data({epoch_s30, quad_s30, y_s30}),
        .out_valid(held_valid_s30),
        .out_data({held_epoch_s30, held_quad_s30, held_y_s30})
    );

    logic centre_y_valid_s37;
    logic centre_quad_valid_s35;
    logic centre_quad_valid_s45;
    lth_fix_t [POLS-1:0][LANES-1:0] centre_y_s37;
    logic [POLS-1:0][LANES-1:0][1:0] centre_quad_s35;

    lth_delay_mem #(
        .WIDTH(POLS * LANES * 2 * Y_W),
        .DEPTH(T_NORM - T_DEC)
    ) u_centre_y_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(held_valid_s30),
        .in_data(held_y_s30),
        .out_valid(centre_y_valid_s37),
        .out_data(centre_y_s37)
    );

    lth_delay_mem #(
        .WIDTH(POLS * LANES * 2 + 1),
        .DEPTH(T_WINDOW - T_DEC)
    ) u_centre_quad_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(held_valid_s30),
        .in_data({held_epoch_s30, held_quad_s30}),
        .out_valid(centre_quad_valid_s35),
        .out_data({centre_epoch_s35, centre_quad_s35})
    );

    lth_delay_mem #(
        .WIDTH(POLS * LANES * 2),
        .DEPTH(T_S2_OUT - T_WINDOW)
    ) u_out_quad_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(centre_quad_valid_s35),
        .in_data(centre_quad_s35),
        .out_valid(centre_quad_valid_s45),
        .out_data(stage2_slip_quad_s45)
    );

    // Window sums, one per component and polarization
    logic [POLS-1:0][1:0] window_valid_s35;
    sum_t [POLS-1:0][LANES-1:0] sum_s35;

    for (genvar p = 0; p < POLS; p++) begin : g_window_pol
      logic signed [LANES-1:0][SUM2_W-1:0] sum_re;
      logic signed [LANES-1:0][SUM2_W-1:0] sum_im;

      lth_window_sum #(
          .LANES (LANES),
          .TERM_W(TERM2_W),
          .SUM_W (SUM2_W),
          .HALF_W(HALF_W)
      ) u_window_re (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(term_valid_s31),
          .in_term(term_re_s31[p]),
          .in_half(half_s31),
          .out_valid(window_valid_s35[p][0]),
          .out_sum(sum_re)
      );

      lth_window_sum #(
          .LANES (LANES),
          .TERM_W(TERM2_W),
          .SUM_W (SUM2_W),
          .HALF_W(HALF_W)
      ) u_window_im (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(term_valid_s31),
          .in_term(term_im_s31[p]),
          .in_half(half_s31),
          .out_valid(window_valid_s35[p][1]),
          .out_sum(sum_im)
      );

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        assign sum_s35[p][lane].re = sum_re[lane];
        assign sum_s35[p][lane].im = sum_im[lane];
      end
    end

    // Turn back by the centre quadrant, joint sum
    logic joint_valid_s36;
    sum_t [POLS-1:0][LANES-1:0] turned_sum;
    joint_t [POLS-1:0][LANES-1:0] joint_s36;

    always_comb begin
      for (int p = 0; p < POLS; p++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          case (centre_quad_s35[p][lane])
            2'd0: turned_sum[p][lane] = sum_s35[p][lane];
            2'd1: turned_sum[p][lane] = '{re: sum_s35[p][lane].im, im: -sum_s35[p][lane].re};
            2'd2: turned_sum[p][lane] = '{re: -sum_s35[p][lane].re, im: -sum_s35[p][lane].im};
            default: turned_sum[p][lane] = '{re: -sum_s35[p][lane].im, im: sum_s35[p][lane].re};
          endcase
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        joint_valid_s36 <= 1'b0;
      end else begin
        joint_valid_s36 <= window_valid_s35[0][0];
      end
    end

    always_ff @(posedge clk) begin
      if (window_valid_s35[0][0]) begin
        for (int p = 0; p < POLS; p++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            joint_s36[p][lane].re <= JOINT2_W'(turned_sum[p][lane].re) +
                (joint_s35 ? JOINT2_W'(turned_sum[1-p][lane].re) : '0);
            joint_s36[p][lane].im <= JOINT2_W'(turned_sum[p][lane].im) +
                (joint_s35 ? JOINT2_W'(turned_sum[1-p][lane].im) : '0);
          end
        end
      end
    end

    // Normalization
    logic norm_valid_s37;
    norm_t [POLS-1:0][LANES-1:0] norm;
    norm_t [POLS-1:0][LANES-1:0] norm_s37;

    for (genvar p = 0; p < POLS; p++) begin : g_norm_pol
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        lth_norm #(
            .IN_W(JOINT2_W),
            .SB  (NORM2_SB)
        ) u_norm (
            .in_re (joint_s36[p][lane].re),
            .in_im (joint_s36[p][lane].im),
            .out_re(norm[p][lane].re),
            .out_im(norm[p][lane].im)
        );
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        norm_valid_s37 <= 1'b0;
      end else begin
        norm_valid_s37 <= joint_valid_s36;
      end
    end

    always_ff @(posedge clk) begin
      if (joint_valid_s36) begin
        norm_s37 <= norm;
      end
    end

    // Paired CORDIC
    logic [POLS-1:0][LANES-1:0] paired_valid_s45;

    for (genvar p = 0; p < POLS; p++) begin : g_paired_pol
      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        lth_cordic_paired #(
            .VEC_W(NORM2_SB + 1),
            .ROT_W(Y_W),
            .OUT_W(Y_W),
            .ITER(PAIRED_ITER),
            .VEC_GUARD(3),
            .ROT_GUARD(2),
            .STAGE_ITER(PAIRED_STAGE_ITER)
        ) u_paired (
            .clk(clk),
            .rst_n(rst_n),
            .in_valid(norm_valid_s37),
            .in_vec_re(norm_s37[p][lane].re),
            .in_vec_im(norm_s37[p][lane].im),
            .in_rot_re(centre_y_s37[p][lane].re),
            .in_rot_im(centre_y_s37[p][lane].im),
            .out_valid(paired_valid_s45[p][lane]),
            .out_angle(stage2_slip_phase_s45[p][lane]),
            .out_rot_re(stage2_slip_x2_s45[p][lane].re),
            .out_rot_im(stage2_slip_x2_s45[p][lane].im)
        );
      end
    end

    assign stage2_slip_valid_s45 = paired_valid_s45[0][0];

    assign align_valid = {
      nco_valid_s23[0],
      &nco_valid_s23,
      &x1_valid_s29,
      &window_valid_s35,
      &paired_valid_s45,
      y_valid_s30,
      quad_valid_s30,
      epoch_valid_s29,
      centre_quad_valid_s35,
      centre_y_valid_s37,
      centre_quad_valid_s45
    };
    assign align_reference = {
      stage1_stage2_valid_s23,
      |nco_valid_s23,
      |x1_valid_s29,
      |window_valid_s35,
      |paired_valid_s45,
      dec_valid_s30,
      dec_valid_s30,
      x1_valid_s29[0][0],
      window_valid_s35[0][0],
      norm_valid_s37,
      stage2_slip_valid_s45
    };
  end else begin : g_reduced
    // theta1 and m wait for x1
    logic theta_valid_s29;
    logic quad_valid_s29;
    logic [POLS-1:0][LANES-1:0][THETA1_W-1:0] theta1_s29;
    logic [POLS-1:0][LANES-1:0][1:0] quad_s29;

    lth_delay_mem #(
        .WIDTH(POLS * LANES * THETA1_W),
        .DEPTH(T_X1 - T_S1_OUT)
    ) u_theta_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(stage1_stage2_valid_s23),
        .in_data(stage1_stage2_theta1_s23),
        .out_valid(theta_valid_s29),
        .out_data(theta1_s29)
    );

    lth_delay_mem #(
        .WIDTH(POLS * LANES * 2),
        .DEPTH(T_X1 - T_UNWRAP_OUT)
    ) u_quad_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(unwrap_stage2_valid_s25),
        .in_data(unwrap_stage2_quad_s25),
        .out_valid(quad_valid_s29),
        .out_data(quad_s29)
    );

    // Second window point without a window
    localparam int HOLD_W = POLS * LANES * (2 * Y_W + THETA1_W + 2);

    logic held_valid_s29;
    logic [HOLD_W-1:0] held_s29;
    lth_fix_t [POLS-1:0][LANES-1:0] x1_s45;
    logic [POLS-1:0][LANES-1:0][THETA1_W-1:0] theta1_s45;

    lth_beat_hold #(
        .WIDTH(HOLD_W)
    ) u_hold (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(x1_valid_s29[0][0]),
        .in_data({theta1_s29, quad_s29, x1_s29}),
        .out_valid(held_valid_s29),
        .out_data(held_s29)
    );

    lth_delay_mem #(
        .WIDTH(HOLD_W),
        .DEPTH(T_S2_OUT - T_X1)
    ) u_out_delay (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(held_valid_s29),
        .in_data(held_s29),
        .out_valid(stage2_slip_valid_s45),
        .out_data({theta1_s45, stage2_slip_quad_s45, x1_s45})
    );

    always_comb begin
      for (int p = 0; p < POLS; p++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          stage2_slip_x2_s45[p][lane] = x1_s45[p][lane];
          stage2_slip_phase_s45[p][lane] = ANGLE_W'($signed(theta1_s45[p][lane])) << THETA1_SHIFT;
        end
      end
    end

    assign align_valid = {
      nco_valid_s23[0], &nco_valid_s23, &x1_valid_s29, theta_valid_s29, quad_valid_s29, 6'd0
    };
    assign align_reference = {
      stage1_stage2_valid_s23,
      |nco_valid_s23,
      |x1_valid_s29,
      x1_valid_s29[0][0],
      x1_valid_s29[0][0],
      6'd0
    };
  end

endmodule
