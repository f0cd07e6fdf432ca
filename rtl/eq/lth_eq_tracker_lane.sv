// One lane of the polarization tracker, both polarizations. We rotate the
// lane's two filter outputs by J, round and clamp them into output symbols,
// and form the ring error, the monitor terms and the lane's share of the
// gradient. The first lanes also form the fourth-power term of the phase step.
module lth_eq_tracker_lane
  import lth_eq_pkg::*;
  import lth_eq_tracker_pkg::*;
#(
    parameter bit PHASE = 1'b0
) (
    input  logic                                           clk,
    input  logic          [      S_GRAD-1:0]               beat_valid,
    input  lth_eq_cplx_t  [        POLS-1:0]               in_z,
    input  lth_eq_j_t                                      loop_lane_j_s0,
    input  logic          [RING_ENTRIES-1:0][    R2_W-1:0] ring_s3,
    input  logic          [RING_SHIFT_W-1:0]               ring_shift_s3,
    input  lth_eq_cplx_t  [        POLS-1:0]               delay_lane_z_s5,
    output lth_eq_smp_t   [        POLS-1:0]               lane_out_sym_s3,
    output logic          [        POLS-1:0]               lane_sat_s2,
    output lth_eq_err_t   [        POLS-1:0]               lane_adapt_err_s5,
    output logic          [        POLS-1:0][   POW_W-1:0] lane_monitor_pow_s3,
    output lth_eq_xcorr_t                                  lane_monitor_xcorr_s3,
    output logic          [        POLS-1:0][ERR_SQ_W-1:0] lane_monitor_err_s5,
    output lth_eq_grad_t                                   lane_loop_grad_s7,
    output logic signed   [PHASE_TERM_W-1:0]               lane_loop_phase_s5
);

  // Component order of J, z and e
  localparam int A_RE = 0;
  localparam int A_IM = 1;
  localparam int B_RE = 2;
  localparam int B_IM = 3;
  localparam int X_RE = 0;
  localparam int X_IM = 1;
  localparam int Y_RE = 2;
  localparam int Y_IM = 3;
  localparam int PARTS = 4;

  localparam int WIDE_W = PROD_W + 3;
  localparam int ROTATE_SHIFT = J_FRAC + Z_FRAC;
  localparam int ROUND_W = WIDE_W - ROTATE_SHIFT;
  localparam int ERR_PROD_W = DIFF_W + SYM_W;
  localparam int ERR_ROUND_W = ERR_PROD_W - E_SHIFT;
  localparam int SQUARE_W = 2 * SYM_W + 1;
  localparam int U_SQUARE_W = 2 * U_W;

  localparam logic signed [WIDE_W-1:0] ROTATE_HALF = WIDE_W'(1) <<< (ROTATE_SHIFT - 1);
  localparam logic signed [ERR_PROD_W-1:0] ERR_HALF = ERR_PROD_W'(1) <<< (E_SHIFT - 1);
  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};
  localparam logic signed [E_W-1:0] E_MAX = {1'b0, {(E_W - 1) {1'b1}}};
  localparam logic signed [E_W-1:0] E_MIN = {1'b1, {(E_W - 1) {1'b0}}};

  typedef struct packed {
    logic signed [SYM_W-1:0] value;
    logic                    clamped;
  } sym_clamp_t;

  function automatic sym_clamp_t sym_round(logic signed [WIDE_W-1:0] wide);
    logic signed [ROUND_W-1:0] rounded;
    sym_clamp_t result;
    rounded = ROUND_W'((wide + ROTATE_HALF) >>> ROTATE_SHIFT);
    result.clamped = 1'b1;
    if (rounded > ROUND_W'(SYM_MAX)) begin
      result.value = SYM_MAX;
    end else if (rounded < ROUND_W'(SYM_MIN)) begin
      result.value = SYM_MIN;
    end else begin
      result.value   = SYM_W'(rounded);
      result.clamped = 1'b0;
    end
    return result;
  endfunction

  function automatic logic signed [E_W-1:0] err_round(logic signed [ERR_PROD_W-1:0] product);
    logic signed [ERR_ROUND_W-1:0] rounded;
    rounded = ERR_ROUND_W'((product + ERR_HALF) >>> E_SHIFT);
    if (rounded > ERR_ROUND_W'(E_MAX)) begin
      return E_MAX;
    end else if (rounded < ERR_ROUND_W'(E_MIN)) begin
      return E_MIN;
    end
    return E_W'(rounded);
  endfunction

  // Rotation products, stage 1
  logic signed [J_W-1:0] j_part[PARTS];
  logic signed [FFT_W-1:0] z_part[PARTS];
  logic signed [PROD_W-1:0] rotate_prod_s1[PARTS][PARTS];

  assign j_part[A_RE] = loop_lane_j_s0.a.re;
  assign j_part[A_IM] = loop_lane_j_s0.a.im;
  assign j_part[B_RE] = loop_lane_j_s0.b.re;
  assign j_part[B_IM] = loop_lane_j_s0.b.im;
  assign z_part[X_RE] = in_z[0].re;
  assign z_part[X_IM] = in_z[0].im;
  assign z_part[Y_RE] = in_z[1].re;
  assign z_part[Y_IM] = in_z[1].im;

  always_ff @(posedge clk) begin
    if (beat_valid[0]) begin
      for (int j = 0; j < PARTS; j++) begin
        for (int z = 0; z < PARTS; z++) begin
          rotate_prod_s1[j][z] <= PROD_W'(j_part[j]) * PROD_W'(z_part[z]);
        end
      end
    end
  end

  // Rotation sums and output rounding, stage 2
  logic signed [WIDE_W-1:0] rotate_x_re;
  logic signed [WIDE_W-1:0] rotate_x_im;
  logic signed [WIDE_W-1:0] rotate_y_re;
  logic signed [WIDE_W-1:0] rotate_y_im;
  sym_clamp_t  [  POLS-1:0] sym_re;
  sym_clamp_t  [  POLS-1:0] sym_im;
  lth_eq_smp_t [  POLS-1:0] sym_s2;

  function automatic logic signed [WIDE_W-1:0] widen(logic signed [PROD_W-1:0] product);
    return WIDE_W'(product);
  endfunction

  assign rotate_x_re = widen(
      rotate_prod_s1[A_RE][X_RE]
  ) - widen(
      rotate_prod_s1[A_IM][X_IM]
  ) + widen(
      rotate_prod_s1[B_RE][Y_RE]
  ) - widen(
      rotate_prod_s1[B_IM][Y_IM]
  );
  assign rotate_x_im = widen(
      rotate_prod_s1[A_RE][X_IM]
  ) + widen(
      rotate_prod_s1[A_IM][X_RE]
  ) + widen(
      rotate_prod_s1[B_RE][Y_IM]
  ) + widen(
      rotate_prod_s1[B_IM][Y_RE]
  );
  assign rotate_y_re = widen(
      rotate_prod_s1[A_RE][Y_RE]
  ) + widen(
      rotate_prod_s1[A_IM][Y_IM]
  ) - widen(
      rotate_prod_s1[B_RE][X_RE]
  ) - widen(
      rotate_prod_s1[B_IM][X_IM]
  );
  assign rotate_y_im = widen(
      rotate_prod_s1[A_RE][Y_IM]
  ) - widen(
      rotate_prod_s1[A_IM][Y_RE]
  ) - widen(
      rotate_prod_s1[B_RE][X_IM]
  ) + widen(
      rotate_prod_s1[B_IM][X_RE]
  );

  assign sym_re[0] = sym_round(rotate_x_re);
  assign sym_im[0] = sym_round(rotate_x_im);
  assign sym_re[1] = sym_round(rotate_y_re);
  assign sym_im[1] = sym_round(rotate_y_im);

  always_ff @(posedge clk) begin
    if (beat_valid[1]) begin
      for (int pol = 0; pol < POLS; pol++) begin
        sym_s2[pol].re   <= sym_re[pol].value;
        sym_s2[pol].im   <= sym_im[pol].value;
        lane_sat_s2[pol] <= sym_re[pol].clamped | sym_im[pol].clamped;
      end
    end
  end

  // Output, power and cross term, stage 3
  logic [POLS-1:0][POW_W-1:0] pow_s3;
  logic [POLS-1:0][POW_W-1:0] pow;
  lth_eq_xcorr_t xcorr;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      pow[pol] = POW_W'($unsigned(SQUARE_W'(sym_s2[pol].re) * SQUARE_W'(sym_s2[pol].re) +
                                  SQUARE_W'(sym_s2[pol].im) * SQUARE_W'(sym_s2[pol].im)));
    end
    xcorr.re = XCORR_W'(sym_s2[0].re) * XCORR_W'(sym_s2[1].re) +
        XCORR_W'(sym_s2[0].im) * XCORR_W'(sym_s2[1].im);
    xcorr.im = XCORR_W'(sym_s2[0].im) * XCORR_W'(sym_s2[1].re) -
        XCORR_W'(sym_s2[0].re) * XCORR_W'(sym_s2[1].im);
  end

  always_ff @(posedge clk) begin
    if (beat_valid[2]) begin
      lane_out_sym_s3 <= sym_s2;
      pow_s3 <= pow;
      lane_monitor_xcorr_s3 <= xcorr;
    end
  end

  assign lane_monitor_pow_s3 = pow_s3;

  // Ring lookup and distance, stage 4
  lth_eq_smp_t [POLS-1:0] sym_s4;
  logic signed [DIFF_W-1:0] diff_s4[POLS];
  logic [POLS-1:0][POW_W-1:0] ring_index_wide;
  logic [POLS-1:0][RING_IDX_W-1:0] ring_index;
  logic signed [DIFF_W-1:0] diff[POLS];

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      ring_index_wide[pol] = pow_s3[pol] >> ring_shift_s3;
      if (ring_index_wide[pol] >= POW_W'(RING_ENTRIES)) begin
        ring_index[pol] = RING_IDX_W'(RING_ENTRIES - 1);
      end else begin
        ring_index[pol] = RING_IDX_W'(ring_index_wide[pol]);
      end
      diff[pol] = $signed(DIFF_W'(pow_s3[pol])) - $signed(DIFF_W'(ring_s3[ring_index[pol]]));
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid[3]) begin
      sym_s4  <= lane_out_sym_s3;
      diff_s4 <= diff;
    end
  end

  // Error and squared distance, stage 5
  lth_eq_err_t [POLS-1:0] err_s5;
  logic [POLS-1:0][ERR_SQ_W-1:0] err_sq_s5;

  // d**2 is below 2**40, so the product modulo 2**ERR_SQ_W is exact

  always_ff @(posedge clk) begin
    if (beat_valid[4]) begin
      for (int pol = 0; pol < POLS; pol++) begin
        err_s5[pol].re <= err_round(ERR_PROD_W'(diff_s4[pol]) * ERR_PROD_W'(sym_s4[pol].re));
        err_s5[pol].im <= err_round(ERR_PROD_W'(diff_s4[pol]) * ERR_PROD_W'(sym_s4[pol].im));
        err_sq_s5[pol] <= $unsigned(ERR_SQ_W'(diff_s4[pol]) * ERR_SQ_W'(diff_s4[pol]));
      end
    end
  end

  assign lane_adapt_err_s5   = err_s5;
  assign lane_monitor_err_s5 = err_sq_s5;

  // Gradient products, stage 6
  logic signed [E_W-1:0] e_part[PARTS];
  logic signed [FFT_W-1:0] delay_part[PARTS];
  logic signed [PROD_W-1:0] grad_prod_s6[PARTS][PARTS];

  assign e_part[X_RE] = err_s5[0].re;
  assign e_part[X_IM] = err_s5[0].im;
  assign e_part[Y_RE] = err_s5[1].re;
  assign e_part[Y_IM] = err_s5[1].im;
  assign delay_part[X_RE] = delay_lane_z_s5[0].re;
  assign delay_part[X_IM] = delay_lane_z_s5[0].im;
  assign delay_part[Y_RE] = delay_lane_z_s5[1].re;
  assign delay_part[Y_IM] = delay_lane_z_s5[1].im;

  always_ff @(posedge clk) begin
    if (beat_valid[5]) begin
      for (int e = 0; e < PARTS; e++) begin
        for (int z = 0; z < PARTS; z++) begin
          grad_prod_s6[e][z] <= PROD_W'(e_part[e]) * PROD_W'(delay_part[z]);
        end
      end
    end
  end

  // Lane gradient, stage 7
  // Ga takes e_x conj(z_x) + conj(e_y) z_y and Gb takes e_x conj(z_y) - conj(e_y) z_x
  function automatic logic signed [GRAD_LANE_W-1:0] grow(logic signed [PROD_W-1:0] product);
    return GRAD_LANE_W'(product);
  endfunction

  always_ff @(posedge clk) begin
    if (beat_valid[6]) begin
      lane_loop_grad_s7.a_re <= grow(
          grad_prod_s6[X_RE][X_RE]
      ) + grow(
          grad_prod_s6[X_IM][X_IM]
      ) + grow(
          grad_prod_s6[Y_RE][Y_RE]
      ) + grow(
          grad_prod_s6[Y_IM][Y_IM]
      );
      lane_loop_grad_s7.a_im <= grow(
          grad_prod_s6[X_IM][X_RE]
      ) - grow(
          grad_prod_s6[X_RE][X_IM]
      ) + grow(
          grad_prod_s6[Y_RE][Y_IM]
      ) - grow(
          grad_prod_s6[Y_IM][Y_RE]
      );
      lane_loop_grad_s7.b_re <= grow(
          grad_prod_s6[X_RE][Y_RE]
      ) + grow(
          grad_prod_s6[X_IM][Y_IM]
      ) - grow(
          grad_prod_s6[Y_RE][X_RE]
      ) - grow(
          grad_prod_s6[Y_IM][X_IM]
      );
      lane_loop_grad_s7.b_im <= grow(
          grad_prod_s6[X_IM][Y_RE]
      ) - grow(
          grad_prod_s6[X_RE][Y_IM]
      ) - grow(
          grad_prod_s6[Y_RE][X_IM]
      ) + grow(
          grad_prod_s6[Y_IM][X_RE]
      );
    end
  end

  // Fourth-power phase term of the first lanes, stages 3 to 5
  if (PHASE) begin : g_phase
    typedef struct packed {
      logic signed [U_W-1:0] re;
      logic signed [U_W-1:0] im;
    } square_t;

    typedef struct packed {
      logic signed [V_W-1:0] re;
      logic signed [V_W-1:0] im;
    } quad_t;

    localparam logic signed [SQUARE_W-1:0] SQUARE_HALF = SQUARE_W'(1) <<< (PHASE_SQ_SHIFT - 1);
    localparam logic signed [U_SQUARE_W-1:0] QUAD_HALF = U_SQUARE_W'(1) <<< (PHASE_QUAD_SHIFT - 1);

    square_t [POLS-1:0] square;
    square_t [POLS-1:0] square_s3;
    quad_t [POLS-1:0] quad;
    quad_t [POLS-1:0] quad_s4;
    logic signed [PHASE_TERM_W-1:0] phase_s5;

    // The ranges of y**2 and u**2 fit these widths with the rounding
    always_comb begin
      for (int pol = 0; pol < POLS; pol++) begin
        square[pol].re = U_W'((SQUARE_W'(sym_s2[pol].re) * SQUARE_W'(sym_s2[pol].re) -
                               SQUARE_W'(sym_s2[pol].im) * SQUARE_W'(sym_s2[pol].im) +
                               SQUARE_HALF) >>> PHASE_SQ_SHIFT);
        square[pol].im = U_W'((SQUARE_W'(2) * SQUARE_W'(sym_s2[pol].re) *
                               SQUARE_W'(sym_s2[pol].im) + SQUARE_HALF) >>> PHASE_SQ_SHIFT);
        quad[pol].re = V_W'((U_SQUARE_W'(square_s3[pol].re) * U_SQUARE_W'(square_s3[pol].re) -
                             U_SQUARE_W'(square_s3[pol].im) * U_SQUARE_W'(square_s3[pol].im) +
                             QUAD_HALF) >>> PHASE_QUAD_SHIFT);
        quad[pol].im = V_W'((U_SQUARE_W'(2) * U_SQUARE_W'(square_s3[pol].re) *
                             U_SQUARE_W'(square_s3[pol].im) + QUAD_HALF) >>> PHASE_QUAD_SHIFT);
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid[2]) begin
        square_s3 <= square;
      end
    end

    always_ff @(posedge clk) begin
      if (beat_valid[3]) begin
        quad_s4 <= quad;
      end
    end

    // im(v_x conj(v_y))
    always_ff @(posedge clk) begin
      if (beat_valid[4]) begin
        phase_s5 <= PHASE_TERM_W'(quad_s4[0].im) * PHASE_TERM_W'(quad_s4[1].re) -
            PHASE_TERM_W'(quad_s4[0].re) * PHASE_TERM_W'(quad_s4[1].im);
      end
    end

    assign lane_loop_phase_s5 = phase_s5;
  end else begin : g_no_phase
    assign lane_loop_phase_s5 = '0;
  end

endmodule
