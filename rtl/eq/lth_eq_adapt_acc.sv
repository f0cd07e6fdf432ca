// Correlation accumulators of the tap engine. Every beat adds, for each filter
// and tap, the four back-rotated errors times the conjugate of the block
// samples they meet, and the sums clamp at 48 bits. At a period end we round
// the sums by MU_H into the step for the update and restart them from the beat
// behind.
module lth_eq_adapt_acc
  import lth_eq_pkg::*;
  import lth_eq_adapt_pkg::*;
#(
    parameter  int LANES = 128,
    localparam int TAPS  = taps_max(LANES),
    localparam int SPAN  = grad_span(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid_s2,
    input lth_eq_err_t [POLS-1:0][GRAD_LANES-1:0] in_ez_s2,
    input lth_eq_smp_t [POLS-1:0][SPAN-1:0] in_smp_s2,
    input logic in_take_s4,
    input logic [MU_W-1:0] in_mu_h_s4,
    output lth_eq_step_t [FILTERS-1:0][TAPS-1:0] out_step_s5
);

  localparam int CENTRE = centre(LANES);
  localparam int PRODUCT_W = E_W + SMP_W;
  localparam int CORR_W = PRODUCT_W + 3;
  localparam int SUM_W = ACC_W + 1;

  localparam logic signed [SUM_W-1:0] ACC_HIGH = SUM_W'((64'sd1 <<< (ACC_W - 1)) - 64'sd1);
  localparam logic signed [SUM_W-1:0] ACC_LOW = -SUM_W'(64'sd1 <<< (ACC_W - 1));
  localparam logic signed [SUM_W-1:0] STEP_HIGH = SUM_W'((64'sd1 <<< (STEP_W - 1)) - 64'sd1);
  localparam logic signed [SUM_W-1:0] STEP_LOW = -SUM_W'(64'sd1 <<< (STEP_W - 1));

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } corr_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  // e * conj(x)
  function automatic corr_t correlate(lth_eq_err_t error, lth_eq_smp_t sample);
    logic signed [PRODUCT_W-1:0] rr;
    logic signed [PRODUCT_W-1:0] ii;
    logic signed [PRODUCT_W-1:0] ir;
    logic signed [PRODUCT_W-1:0] ri;
    corr_t result;

    rr = PRODUCT_W'(error.re) * PRODUCT_W'(sample.re);
    ii = PRODUCT_W'(error.im) * PRODUCT_W'(sample.im);
    ir = PRODUCT_W'(error.im) * PRODUCT_W'(sample.re);
    ri = PRODUCT_W'(error.re) * PRODUCT_W'(sample.im);
    result.re = CORR_W'(rr) + CORR_W'(ii);
    result.im = CORR_W'(ir) - CORR_W'(ri);
    return result;
  endfunction

  function automatic logic signed [ACC_W-1:0] add_clamp(logic signed [ACC_W-1:0] base,
                                                        logic signed [CORR_W-1:0] term);
    logic signed [SUM_W-1:0] sum;

    sum = SUM_W'(base) + SUM_W'(term);
    if (sum > ACC_HIGH) begin
      sum = ACC_HIGH;
    end else if (sum < ACC_LOW) begin
      sum = ACC_LOW;
    end
    return ACC_W'(sum);
  endfunction

  // rnd(value, shift) clamped to the step width. Shifts of ACC_W and more
  // leave nothing of a 48-bit value, and they would overflow the rounding bias.
  function automatic logic signed [STEP_W-1:0] round_step(logic signed [ACC_W-1:0] value,
                                                          logic [MU_W-1:0] shift);
    logic signed [SUM_W-1:0] rounded;

    if (shift == '0) begin
      rounded = SUM_W'(value);
    end else if (int'(shift) >= ACC_W) begin
      rounded = '0;
    end else begin
      rounded = (SUM_W'(value) + (SUM_W'(1) <<< (shift - 1'b1))) >>> shift;
    end
    if (rounded > STEP_HIGH) begin
      rounded = STEP_HIGH;
    end else if (rounded < STEP_LOW) begin
      rounded = STEP_LOW;
    end
    return STEP_W'(rounded);
  endfunction

  // Beat correlation, filter 2p + q pairs output p with input q
  corr_t [FILTERS-1:0][TAPS-1:0] corr_s2;
  corr_t [FILTERS-1:0][TAPS-1:0] corr_s3;
  logic valid_s3;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int t = 0; t < TAPS; t++) begin
        corr_s2[filter][t] = '0;
        for (int n = 0; n < GRAD_LANES; n++) begin
          corr_t term;
          term = correlate(in_ez_s2[filter/2][n], in_smp_s2[filter%2][2*CENTRE+2*n-t]);
          corr_s2[filter][t].re += term.re;
          corr_s2[filter][t].im += term.im;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= in_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_s2) begin
      corr_s3 <= corr_s2;
    end
  end

  // Accumulators
  acc_t [FILTERS-1:0][TAPS-1:0] acc_s4;
  acc_t [FILTERS-1:0][TAPS-1:0] acc_next;
  logic acc_enable;

  assign acc_enable = valid_s3 | in_take_s4;

  always_comb begin
    for (int filter = 0; filter < FILTERS; filter++) begin
      for (int t = 0; t < TAPS; t++) begin
        acc_next[filter][t] = in_take_s4 ? '0 : acc_s4[filter][t];
        if (valid_s3) begin
          acc_next[filter][t].re = add_clamp(acc_next[filter][t].re, corr_s3[filter][t].re);
          acc_next[filter][t].im = add_clamp(acc_next[filter][t].im, corr_s3[filter][t].im);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        acc_s4[filter] <= '0;
      end
    end else if (acc_enable) begin
      acc_s4 <= acc_next;
    end
  end

  // Step of the update
  always_ff @(posedge clk) begin
    if (in_take_s4) begin
      for (int filter = 0; filter < FILTERS; filter++) begin
        for (int t = 0; t < TAPS; t++) begin
          out_step_s5[filter][t].re <= round_step(acc_s4[filter][t].re, in_mu_h_s4);
          out_step_s5[filter][t].im <= round_step(acc_s4[filter][t].im, in_mu_h_s4);
        end
      end
    end
  end

endmodule
