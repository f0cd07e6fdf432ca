// Widths and pipeline depths shared by the polarization tracker's modules
package lth_eq_tracker_pkg;

  import lth_eq_pkg::*;

  localparam int SUM_FANIN = 4;

  // Levels of a four-input adder tree over count terms
  function automatic int sum_levels(int count);
    int remaining;
    int levels;
    remaining = count;
    levels = 0;
    while (remaining > 1) begin
      remaining = (remaining + SUM_FANIN - 1) / SUM_FANIN;
      levels++;
    end
    return levels;
  endfunction

  // Lane results
  localparam int PROD_W = J_W + FFT_W;  // J or e (18 bits) times z (20 bits)
  localparam int GRAD_LANE_W = PROD_W + 2;  // four products
  localparam int XCORR_W = 2 * SYM_W + 1;
  localparam int ERR_SQ_W = 2 * (DIFF_W - 1);  // d**2 with |d| < 2**20
  localparam int U_W = 13;
  localparam int V_W = 12;
  localparam int PHASE_TERM_W = 2 * V_W - 1;

  // Beat stages of the tracker, counted from the cycle of in_valid
  localparam int S_OUT = L_ROTATE;  // out_sym
  localparam int S_ERR = 5;  // e
  localparam int S_GRAD = 7;  // per-lane gradient sums
  localparam int S_ENGINE = L_ROTATE + L_ERROR;

  // Gradient sums, step rounding, step sum and queue write follow the lanes
  function automatic int s_push(int lanes);
    return S_GRAD + sum_levels(lanes) + 2;
  endfunction

  // Packed lane gradient: Ga and Gb of one lane
  typedef struct packed {
    logic signed [GRAD_LANE_W-1:0] a_re;
    logic signed [GRAD_LANE_W-1:0] a_im;
    logic signed [GRAD_LANE_W-1:0] b_re;
    logic signed [GRAD_LANE_W-1:0] b_im;
  } lth_eq_grad_t;

  typedef struct packed {
    logic signed [XCORR_W-1:0] re;
    logic signed [XCORR_W-1:0] im;
  } lth_eq_xcorr_t;

endpackage
