// Hard decision of a symbol with 4 fraction bits. Each axis compares against
// the eleven thresholds at once, and the format keeps only the inner ones, so
// the clamp costs nothing. For the cross formats a decision that lands in a
// removed corner pulls in the component nearer to the axis.
module lth_slicer #(
    parameter bit HAS_CROSS = 1'b1,
    parameter int IN_W = 16,
    parameter int TH_W = 20
) (
    input  logic signed       [IN_W-1:0]           in_re,
    input  logic signed       [IN_W-1:0]           in_im,
    input  logic              [     4:0][TH_W-1:0] in_threshold,  // [j-1] = 2*j*DS for j = 1..5
    input  lth_pkg::lth_mod_e                      in_mod,
    output lth_pkg::lth_dec_t                      out_dec
);

  localparam int DEC_W = lth_pkg::DEC_W;
  localparam int CMP_W = ((IN_W > TH_W) ? IN_W : TH_W) + 1;

  typedef logic signed [DEC_W-1:0] level_t;

  // Thresholds reached, lowest first: -10DS .. -2DS, 0, 2DS .. 10DS. The
  // negative side tests ~value < T, which is value >= -T without a negation.
  function automatic logic [10:0] reach(input logic signed [IN_W-1:0] value,
                                        input logic [4:0][TH_W-1:0] threshold);
    logic signed [CMP_W-1:0] wide;
    logic signed [CMP_W-1:0] bound;
    logic [10:0] code;

    wide = CMP_W'(value);
    code[5] = !value[IN_W-1];
    for (int j = 0; j < 5; j++) begin
      bound = $signed(CMP_W'(threshold[j]));
      code[6+j] = wide >= bound;
      code[4-j] = ~wide < bound;
    end
    return code;
  endfunction

  // Level 2 * count - L over the thresholds the format keeps
  function automatic level_t decide(input logic [10:0] code, input lth_pkg::lth_mod_e modulation);
    logic   [10:0] kept;
    logic   [ 3:0] count;
    level_t        limit;

    case (modulation)
      lth_pkg::LTH_QAM16: begin
        kept  = code & 11'b000_0111_0000;
        limit = level_t'(3);
      end
      lth_pkg::LTH_QAM32: begin
        kept  = code & 11'b000_1111_1000;
        limit = level_t'(5);
      end
      lth_pkg::LTH_QAM64: begin
        kept  = code & 11'b001_1111_1100;
        limit = level_t'(7);
      end
      default: begin
        kept  = code;
        limit = level_t'(11);
      end
    endcase
    count = '0;
    for (int b = 0; b < 11; b++) begin
      count = count + 4'(kept[b]);
    end
    return level_t'(2 * count) - limit;
  endfunction

  logic [10:0] code_re;
  logic [10:0] code_im;
  level_t level_re;
  level_t level_im;

  assign code_re  = reach(in_re, in_threshold);
  assign code_im  = reach(in_im, in_threshold);
  assign level_re = decide(code_re, in_mod);
  assign level_im = decide(code_im, in_mod);

  if (HAS_CROSS) begin : g_cross
    localparam int MAG_W = IN_W + 1;

    logic outer_re;
    logic outer_im;
    logic in_corner;
    logic pull_im;
    level_t inner;
    logic signed [MAG_W:0] margin;

    // Outer levels straight from the comparators: 5 for 32QAM, 9 and 11 for 128QAM
    always_comb begin
      if (in_mod == lth_pkg::LTH_QAM32) begin
        outer_re = code_re[7] || !code_re[3];
        outer_im = code_im[7] || !code_im[3];
        inner = level_t'(3);
      end else begin
        outer_re = code_re[9] || !code_re[1];
        outer_im = code_im[9] || !code_im[1];
        inner = level_t'(7);
      end
    end

    assign in_corner = (in_mod == lth_pkg::LTH_QAM32 || in_mod == lth_pkg::LTH_QAM128) &&
        outer_re && outer_im;

    // |re| - |im| from the ones' complements plus the sign bits, in one adder
    assign margin = $signed(
        {2'b00, in_re[IN_W-1] ? ~in_re : in_re}
    ) - $signed(
        {2'b00, in_im[IN_W-1] ? ~in_im : in_im}
    ) + $signed(
        {{MAG_W{1'b0}}, in_re[IN_W-1]}
    ) - $signed(
        {{MAG_W{1'b0}}, in_im[IN_W-1]}
    );

    // Nearer component, the imaginary one on a tie
    assign pull_im = !margin[MAG_W];

    always_comb begin
      out_dec.re = level_re;
      out_dec.im = level_im;
      if (in_corner && pull_im) begin
        out_dec.im = level_im[DEC_W-1] ? -inner : inner;
      end else if (in_corner) begin
        out_dec.re = level_re[DEC_W-1] ? -inner : inner;
      end
    end
  end else begin : g_square
    assign out_dec.re = level_re;
    assign out_dec.im = level_im;
  end

endmodule
