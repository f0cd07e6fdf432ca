// Output stage of Louth-CPR. We scale x2 by the CORDIC gain compensation, turn
// it back by the unwrap quadrant m, and let one lth_slip_scan per polarization
// vote on the pilots for the slip state s. Every lane is then turned by its own
// s, sliced with SPACING, and given its output phase. The NCO ramp of each lane
// is registered a cycle before the stage-2 phase is added to it, and only the
// quarter-turn bits are added later.
module lth_slip
  import lth_pkg::*;
#(
    parameter int LANES = 128,
    parameter bit HAS_CROSS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only MOD, SPACING, VOTE and PILOT_SEQ are used here
    input lth_pkg::lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingress_slip_valid_s44,
    input lth_pkg::lth_nco_t ingress_slip_nco_s44,
    input logic stage2_slip_valid_s45,
    input lth_pkg::lth_fix_t [lth_pkg::POLS-1:0][LANES-1:0] stage2_slip_x2_s45,
    input logic [lth_pkg::POLS-1:0][LANES-1:0][lth_pkg::ANGLE_W-1:0] stage2_slip_phase_s45,
    input logic [lth_pkg::POLS-1:0][LANES-1:0][1:0] stage2_slip_quad_s45,
    /* verilator lint_off UNUSEDSIGNAL */  // equals stage2_slip_valid_s45, see the checker
    input logic ingress_slip_valid_s45,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingress_slip_mark_s45,
    input logic [lth_pkg::POLS-1:0][LANES-1:0] ingress_slip_pilot_s45,
    input logic ingress_slip_frame_start_s45,
    output logic out_valid,
    output lth_pkg::lth_sym_t [lth_pkg::POLS-1:0][LANES-1:0] out_sym,
    output lth_pkg::lth_dec_t [lth_pkg::POLS-1:0][LANES-1:0] out_dec,
    output logic [lth_pkg::POLS-1:0][LANES-1:0][lth_pkg::PHASE_W-1:0] out_phase,
    output logic [lth_pkg::POLS-1:0][LANES-1:0] out_pilot,
    output logic out_frame_start,
    output logic slip_regs_valid_s52,
    output logic slip_regs_mark_s52,
    output lth_pkg::lth_pol_stats_t [lth_pkg::POLS-1:0] slip_regs_stats_s52
);

  localparam int GAIN_SHIFT = 18;
  localparam int PRODUCT_W = Y_W + 14;
  localparam int ROUNDED_W = PRODUCT_W - GAIN_SHIFT;
  localparam int PHASE_SHIFT = ANGLE_W - PHASE_W;
  localparam int THRESHOLD_W = 20;
  localparam int THRESHOLDS = 5;
  localparam int GROUP_LANES = (LANES < 16) ? LANES : 16;
  localparam int GROUPS = LANES / GROUP_LANES;
  localparam int TALLY_W = 4;
  localparam int CROSS_W = DEC_W + SYM_W + 1;

  localparam logic signed [PRODUCT_W-1:0] GAIN = PRODUCT_W'(CINV);
  localparam logic signed [PRODUCT_W-1:0] GAIN_ROUND = PRODUCT_W'(1 << (GAIN_SHIFT - 1));
  localparam logic signed [ROUNDED_W-1:0] SYM_HIGH = ROUNDED_W'(SYM_MAX);
  localparam logic signed [ROUNDED_W-1:0] SYM_LOW = -ROUNDED_W'(SYM_MAX);
  localparam logic [ANGLE_W-1:0] PHASE_ROUND = ANGLE_W'(1 << (PHASE_SHIFT - 1));
  localparam logic signed [SYM_W-1:0] SAT_HIGH = SYM_W'(SYM_MAX);
  localparam logic signed [SYM_W-1:0] SAT_LOW = -SYM_W'(SYM_MAX);

  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [THRESHOLDS-1:0][THRESHOLD_W-1:0] threshold_t;

  // Thresholds of the reset SPACING
  function automatic threshold_t reset_thresholds();
    for (int level = 0; level < THRESHOLDS; level++) begin
      reset_thresholds[level] = THRESHOLD_W'(unsigned'(2 * (level + 1) * int'(CFG_RESET.spacing)));
    end
  endfunction

  // Turn by j**-quarters
  function automatic lth_sym_t turn_back(lth_sym_t value, quad_t quarters);
    case (quarters)
      2'd0: turn_back = value;
      2'd1: turn_back = '{re: value.im, im: -value.re};
      2'd2: turn_back = '{re: -value.re, im: -value.im};
      default: turn_back = '{re: -value.im, im: value.re};
    endcase
  endfunction

  function automatic phase_t add_quarters(phase_t phase, quad_t quarters);
    return phase + {quarters, {(PHASE_W - QUAD_W) {1'b0}}};
  endfunction

  // Valid and mark pipeline
  logic [52:46] valid;
  logic [52:46] mark;
  logic valid_s45;
  logic mark_s45;

  assign valid_s45 = stage2_slip_valid_s45;
  assign mark_s45  = stage2_slip_valid_s45 & ingress_slip_mark_s45;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      mark  <= '0;
    end else begin
      valid <= {valid[51:46], valid_s45};
      mark  <= {mark[51:46], mark_s45};
    end
  end

  // Stage register 45: NCO ramp, shared by both polarizations
  // The ingress asserts its cycle-44 valid exactly one cycle ahead of
  // stage2_slip_valid_s45, so this register holds the beat that stage 2
  // presents at cycle 45.
  logic [LANES-1:0][ANGLE_W-1:0] nco_s45;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_nco_lane
    logic [ANGLE_W-1:0] ramp;

    assign ramp = ANGLE_W'(unsigned'(lane)) * $unsigned(ANGLE_W'(ingress_slip_nco_s44.freq));

    always_ff @(posedge clk) begin
      if (ingress_slip_valid_s44) begin
        nco_s45[lane] <= ingress_slip_nco_s44.base + ramp;
      end
    end
  end

  // Stage register 46: gain product and phase sum
  logic [POLS-1:0][LANES-1:0][ROUNDED_W-1:0] gain_re_s46;
  logic [POLS-1:0][LANES-1:0][ROUNDED_W-1:0] gain_im_s46;
  phase_t [POLS-1:0][LANES-1:0] phase_s46;
  quad_t [POLS-1:0][LANES-1:0] quad_s46;
  logic [POLS-1:0][LANES-1:0] pilot_s46;
  logic frame_start_s46;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_gain_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */  // bits below the rounding point are dropped
      logic signed [PRODUCT_W-1:0] product_re;
      logic signed [PRODUCT_W-1:0] product_im;
      logic [ANGLE_W-1:0] angle;
      /* verilator lint_on UNUSEDSIGNAL */

      assign product_re = PRODUCT_W'(stage2_slip_x2_s45[pol][lane].re) * GAIN + GAIN_ROUND;
      assign product_im = PRODUCT_W'(stage2_slip_x2_s45[pol][lane].im) * GAIN + GAIN_ROUND;

      // nco + P, rounded at the output LSB
      assign angle = nco_s45[lane] + stage2_slip_phase_s45[pol][lane] + PHASE_ROUND;

      always_ff @(posedge clk) begin
        if (valid_s45) begin
          gain_re_s46[pol][lane] <= product_re[PRODUCT_W-1:GAIN_SHIFT];
          gain_im_s46[pol][lane] <= product_im[PRODUCT_W-1:GAIN_SHIFT];
          phase_s46[pol][lane]   <= angle[ANGLE_W-1:PHASE_SHIFT];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s45) begin
      quad_s46 <= stage2_slip_quad_s45;
      pilot_s46 <= ingress_slip_pilot_s45;
      frame_start_s46 <= ingress_slip_frame_start_s45;
    end
  end

  // Stage register 47: saturation
  lth_sym_t [POLS-1:0][LANES-1:0] gain_s47;
  phase_t [POLS-1:0][LANES-1:0] phase_s47;
  quad_t [POLS-1:0][LANES-1:0] quad_s47;
  logic [POLS-1:0][LANES-1:0] pilot_s47;
  logic frame_start_s47;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_sat_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      always_ff @(posedge clk) begin
        if (valid[46]) begin
          if ($signed(gain_re_s46[pol][lane]) > SYM_HIGH) begin
            gain_s47[pol][lane].re <= SAT_HIGH;
          end else if ($signed(gain_re_s46[pol][lane]) < SYM_LOW) begin
            gain_s47[pol][lane].re <= SAT_LOW;
          end else begin
            gain_s47[pol][lane].re <= $signed(SYM_W'(gain_re_s46[pol][lane]));
          end
          if ($signed(gain_im_s46[pol][lane]) > SYM_HIGH) begin
            gain_s47[pol][lane].im <= SAT_HIGH;
          end else if ($signed(gain_im_s46[pol][lane]) < SYM_LOW) begin
            gain_s47[pol][lane].im <= SAT_LOW;
          end else begin
            gain_s47[pol][lane].im <= $signed(SYM_W'(gain_im_s46[pol][lane]));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid[46]) begin
      phase_s47 <= phase_s46;
      quad_s47 <= quad_s46;
      pilot_s47 <= pilot_s46;
      frame_start_s47 <= frame_start_s46;
    end
  end

  // Stage register 48: quadrant turn
  lth_sym_t [POLS-1:0][LANES-1:0] sym_s48;
  phase_t [POLS-1:0][LANES-1:0] phase_s48;
  logic [POLS-1:0][LANES-1:0] pilot_s48;
  logic frame_start_s48;
  quad_t [POLS-1:0][LANES-1:0] pilot_quad_s48;

  always_ff @(posedge clk) begin
    if (valid[47]) begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          sym_s48[pol][lane]   <= turn_back(gain_s47[pol][lane], quad_s47[pol][lane]);
          phase_s48[pol][lane] <= add_quarters(phase_s47[pol][lane], quad_s47[pol][lane]);
        end
      end
      pilot_s48 <= pilot_s47;
      frame_start_s48 <= frame_start_s47;
    end
  end

  // Pilot quadrant from the signs
  for (genvar pol = 0; pol < POLS; pol++) begin : g_quad_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic below;
      logic left;

      assign below = sym_s48[pol][lane].im[SYM_W-1];
      assign left = sym_s48[pol][lane].re[SYM_W-1];
      assign pilot_quad_s48[pol][lane] = {below, below ^ left};
    end
  end

  // Pilot vote
  quad_t [POLS-1:0][LANES-1:0] slip_s50;
  logic [POLS-1:0][TALLY_W-1:0] slips_s50;
  logic [POLS-1:0][TALLY_W-1:0] pilots_s50;
  logic [POLS-1:0][TALLY_W-1:0] errors_s50;
  logic [POLS-1:0] dense_s50;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_scan
    lth_slip_scan #(
        .LANES(LANES)
    ) u_scan (
        .clk(clk),
        .rst_n(rst_n),
        .cfg_vote(regs_all_cfg.vote),
        .cfg_pilot_seq(regs_all_cfg.pilot_seq),
        .in_valid_s45(valid_s45),
        .in_mark_s45(mark_s45),
        .in_frame_start_s45(ingress_slip_frame_start_s45),
        .in_pilot_s45(ingress_slip_pilot_s45[pol]),
        .in_pilot_s48(pilot_s48[pol]),
        .in_quad_s48(pilot_quad_s48[pol]),
        .out_slip_s50(slip_s50[pol]),
        .out_slips_s50(slips_s50[pol]),
        .out_pilots_s50(pilots_s50[pol]),
        .out_errors_s50(errors_s50[pol]),
        .out_dense_s50(dense_s50[pol])
    );
  end

  // Stage registers 49 and 50
  lth_sym_t [POLS-1:0][LANES-1:0] sym_s49;
  lth_sym_t [POLS-1:0][LANES-1:0] sym_s50;
  phase_t [POLS-1:0][LANES-1:0] phase_s49;
  phase_t [POLS-1:0][LANES-1:0] phase_s50;
  logic [POLS-1:0][LANES-1:0] pilot_s49;
  logic [POLS-1:0][LANES-1:0] pilot_s50;
  logic frame_start_s49;
  logic frame_start_s50;

  always_ff @(posedge clk) begin
    if (valid[48]) begin
      sym_s49 <= sym_s48;
      phase_s49 <= phase_s48;
      pilot_s49 <= pilot_s48;
      frame_start_s49 <= frame_start_s48;
    end
  end

  always_ff @(posedge clk) begin
    if (valid[49]) begin
      sym_s50 <= sym_s49;
      phase_s50 <= phase_s49;
      pilot_s50 <= pilot_s49;
      frame_start_s50 <= frame_start_s49;
    end
  end

  // Slicer configuration, one threshold copy per lane group
  threshold_t threshold_next;
  threshold_t [POLS-1:0][GROUPS-1:0] threshold_s50;
  lth_mod_e mod_s50;

  lth_slicer_thresholds #(
      .DS_W(SCALED_SPACING_W),
      .TH_W(THRESHOLD_W)
  ) u_thresholds (
      .in_spacing(SCALED_SPACING_W'(regs_all_cfg.spacing)),
      .out_threshold(threshold_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int group = 0; group < GROUPS; group++) begin
          threshold_s50[pol][group] <= reset_thresholds();
        end
      end
      mod_s50 <= CFG_RESET.mod;
    end else if (valid[49] && mark[49]) begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int group = 0; group < GROUPS; group++) begin
          threshold_s50[pol][group] <= threshold_next;
        end
      end
      mod_s50 <= regs_all_cfg.mod;
    end
  end

  // Slip turn, final slicer, phase
  lth_sym_t [POLS-1:0][LANES-1:0] sym_turned;
  lth_dec_t [POLS-1:0][LANES-1:0] dec_turned;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_slice_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic signed [Y_W-1:0] scaled_re;
      logic signed [Y_W-1:0] scaled_im;

      assign sym_turned[pol][lane] = turn_back(sym_s50[pol][lane], slip_s50[pol][lane]);
      assign scaled_re = Y_W'(sym_turned[pol][lane].re) <<< Y_FRAC;
      assign scaled_im = Y_W'(sym_turned[pol][lane].im) <<< Y_FRAC;

      lth_slicer #(
          .HAS_CROSS(HAS_CROSS),
          .IN_W(Y_W),
          .TH_W(THRESHOLD_W)
      ) u_slicer (
          .in_re(scaled_re),
          .in_im(scaled_im),
          .in_threshold(threshold_s50[pol][lane/GROUP_LANES]),
          .in_mod(mod_s50),
          .out_dec(dec_turned[pol][lane])
      );
    end
  end

  // Stage register 51
  lth_sym_t [POLS-1:0][LANES-1:0] sym_s51;
  lth_dec_t [POLS-1:0][LANES-1:0] dec_s51;
  phase_t [POLS-1:0][LANES-1:0] phase_s51;
  logic [POLS-1:0][LANES-1:0] pilot_s51;
  logic frame_start_s51;
  lth_pol_stats_t [POLS-1:0] stats_s51;

  always_ff @(posedge clk) begin
    if (valid[50]) begin
      sym_s51 <= sym_turned;
      dec_s51 <= dec_turned;
      for (int pol = 0; pol < POLS; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          phase_s51[pol][lane] <= add_quarters(phase_s50[pol][lane], slip_s50[pol][lane]);
        end
        stats_s51[pol] <= '{
            slips: slips_s50[pol],
            pilots: pilots_s50[pol],
            errors: errors_s50[pol],
            var_term: '0,
            dense: dense_s50[pol]
        };
      end
      pilot_s51 <= pilot_s50;
      frame_start_s51 <= frame_start_s50;
    end
  end

  // Lane-0 phase-error term
  // The decision of lane 0 is formed a cycle early for all four slip turns,
  // so that the cross product and its square get a cycle each. A marked beat
  // meets its new thresholds at cycle 50; we capture them from the active
  // configuration a cycle ahead, which holds still until the marked beat leaves.
  threshold_t threshold_early;
  lth_mod_e mod_early;
  lth_pol_stats_t [POLS-1:0] stats_with_var;

  always_ff @(posedge clk) begin
    if (valid[48] && mark[48]) begin
      threshold_early <= threshold_next;
      mod_early <= regs_all_cfg.mod;
    end
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_var_pol
    threshold_t threshold_beat;
    lth_mod_e mod_beat;
    lth_dec_t [3:0] candidate_dec;
    lth_dec_t [3:0] candidate_dec_s50;
    lth_dec_t dec_s50;
    logic signed [CROSS_W-1:0] real_term;
    logic signed [CROSS_W-1:0] imag_term;
    logic signed [CROSS_W-1:0] cross_product_s51;
    logic [VAR_TERM_W-1:0] cross_square;

    assign threshold_beat = (valid[49] && mark[49]) ? threshold_early : threshold_s50[pol][0];
    assign mod_beat = (valid[49] && mark[49]) ? mod_early : mod_s50;

    for (genvar turn = 0; turn < 4; turn++) begin : g_turn
      lth_sym_t candidate_sym;
      logic signed [Y_W-1:0] candidate_re;
      logic signed [Y_W-1:0] candidate_im;

      assign candidate_sym = turn_back(sym_s49[pol][0], quad_t'(turn));
      assign candidate_re  = Y_W'(candidate_sym.re) <<< Y_FRAC;
      assign candidate_im  = Y_W'(candidate_sym.im) <<< Y_FRAC;

      lth_slicer #(
          .HAS_CROSS(HAS_CROSS),
          .IN_W(Y_W),
          .TH_W(THRESHOLD_W)
      ) u_slicer (
          .in_re(candidate_re),
          .in_im(candidate_im),
          .in_threshold(threshold_beat),
          .in_mod(mod_beat),
          .out_dec(candidate_dec[turn])
      );
    end

    always_ff @(posedge clk) begin
      if (valid[49]) begin
        candidate_dec_s50 <= candidate_dec;
      end
    end

    // Equals the final decision of lane 0
    assign dec_s50   = candidate_dec_s50[slip_s50[pol][0]];
    assign real_term = CROSS_W'(dec_s50.re) * CROSS_W'(sym_turned[pol][0].im);
    assign imag_term = CROSS_W'(dec_s50.im) * CROSS_W'(sym_turned[pol][0].re);

    always_ff @(posedge clk) begin
      if (valid[50]) begin
        cross_product_s51 <= real_term - imag_term;
      end
    end

    assign cross_square = VAR_TERM_W'($unsigned(
        (2 * CROSS_W)'(cross_product_s51) * (2 * CROSS_W)'(cross_product_s51)
    ));

    always_comb begin
      stats_with_var[pol] = stats_s51[pol];
      stats_with_var[pol].var_term = cross_square;
    end
  end

  // Output register 52
  always_ff @(posedge clk) begin
    if (valid[51]) begin
      out_sym <= sym_s51;
      out_dec <= dec_s51;
      out_phase <= phase_s51;
      out_pilot <= pilot_s51;
      slip_regs_stats_s52 <= stats_with_var;
    end
  end

  // The frame flag is reset because integrators read it as control, even
  // between beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_frame_start <= 1'b0;
    end else if (valid[51]) begin
      out_frame_start <= frame_start_s51;
    end
  end

  assign out_valid = valid[52];
  assign slip_regs_valid_s52 = valid[52];
  assign slip_regs_mark_s52 = mark[52];

endmodule
