// Assertions for lth_slip
module lth_slip_checker
  import lth_pkg::*;
#(
    parameter int LANES = 128,
    parameter bit HAS_CROSS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only MOD is checked
    input lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ingress_slip_valid_s44,
    input logic stage2_slip_valid_s45,
    input logic ingress_slip_valid_s45,
    input logic ingress_slip_mark_s45,
    input logic out_valid,
    input lth_sym_t [POLS-1:0][LANES-1:0] out_sym,
    input lth_dec_t [POLS-1:0][LANES-1:0] out_dec,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] out_phase,
    input logic slip_regs_valid_s52,
    input logic slip_regs_mark_s52,
    input lth_pol_stats_t [POLS-1:0] slip_regs_stats_s52
);

  localparam int DEPTH = T_OUT - T_S2_OUT;
  localparam logic [3:0] MOST_PILOTS = 4'(unsigned'(PILOTS_PER_BEAT));

  logic in_reset;

  assign in_reset = !rst_n;

  // Expected valid and mark
  logic [DEPTH-1:0] valid_history;
  logic [DEPTH-1:0] mark_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
      mark_history  <= '0;
    end else begin
      valid_history <= {valid_history[DEPTH-2:0], stage2_slip_valid_s45};
      mark_history  <= {mark_history[DEPTH-2:0], stage2_slip_valid_s45 & ingress_slip_mark_s45};
    end
  end

  // NCO valid one cycle on
  logic nco_valid_s45;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_s45 <= 1'b0;
    end else begin
      nco_valid_s45 <= ingress_slip_valid_s44;
    end
  end

  // Modulation of the presented beat
  // A marked beat at the output still sees its own configuration in
  // regs_all_cfg, so we take MOD from there and hold it for later beats.
  lth_mod_e mod_held;
  lth_mod_e mod_out;

  assign mod_out = (out_valid && slip_regs_mark_s52) ? regs_all_cfg.mod : mod_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_held <= CFG_RESET.mod;
    end else if (out_valid) begin
      mod_held <= mod_out;
    end
  end

  // Output ranges
  logic sym_in_range;
  logic dec_legal;

  always_comb begin
    int limit;
    sym_in_range = 1'b1;
    dec_legal = 1'b1;
    unique case (mod_out)
      LTH_QAM16:  limit = 3;
      LTH_QAM32:  limit = 5;
      LTH_QAM64:  limit = 7;
      LTH_QAM128: limit = 11;
    endcase
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int sym_re;
        int sym_im;
        int dec_re;
        int dec_im;
        int size_re;
        int size_im;
        sym_re  = int'(out_sym[pol][lane].re);
        sym_im  = int'(out_sym[pol][lane].im);
        dec_re  = int'(out_dec[pol][lane].re);
        dec_im  = int'(out_dec[pol][lane].im);
        size_re = (dec_re < 0) ? -dec_re : dec_re;
        size_im = (dec_im < 0) ? -dec_im : dec_im;
        if (sym_re > SYM_MAX || sym_re < -SYM_MAX || sym_im > SYM_MAX || sym_im < -SYM_MAX) begin
          sym_in_range = 1'b0;
        end
        if (!dec_re[0] || !dec_im[0] || size_re > limit || size_im > limit) begin
          dec_legal = 1'b0;
        end
        if (mod_out == LTH_QAM32 && size_re == 5 && size_im == 5) begin
          dec_legal = 1'b0;
        end
        if (mod_out == LTH_QAM128 && size_re >= 9 && size_im >= 9) begin
          dec_legal = 1'b0;
        end
      end
    end
  end

  // Handshakes
  assert property (@(posedge clk) disable iff (in_reset)
      stage2_slip_valid_s45 == ingress_slip_valid_s45);

  assert property (@(posedge clk) disable iff (in_reset) stage2_slip_valid_s45 == nco_valid_s45);

  assert property (@(posedge clk) disable iff (in_reset) out_valid == valid_history[DEPTH-1]);

  assert property (@(posedge clk) disable iff (in_reset) slip_regs_valid_s52 == out_valid);

  assert property (@(posedge clk) disable iff (in_reset)
      slip_regs_mark_s52 == mark_history[DEPTH-1]);

  // Output values
  assert property (@(posedge clk) disable iff (in_reset) out_valid |-> !$isunknown(
      out_sym
  ) && !$isunknown(
      out_dec
  ) && !$isunknown(
      out_phase
  ));

  assert property (@(posedge clk) disable iff (in_reset) out_valid |-> sym_in_range);

  assert property (@(posedge clk) disable iff (in_reset) out_valid |-> dec_legal);

  if (!HAS_CROSS) begin : g_square
    assert property (@(posedge clk) disable iff (in_reset)
        out_valid |-> mod_out != LTH_QAM32 && mod_out != LTH_QAM128);
  end

  // Statistics
  for (genvar pol = 0; pol < POLS; pol++) begin : g_stats
    assert property (@(posedge clk) disable iff (in_reset) slip_regs_valid_s52 |-> !$isunknown(
        slip_regs_stats_s52[pol]
    ));

    assert property (@(posedge clk) disable iff (in_reset)
        slip_regs_valid_s52 |-> slip_regs_stats_s52[pol].pilots <= MOST_PILOTS &&
        slip_regs_stats_s52[pol].errors <= slip_regs_stats_s52[pol].pilots &&
        slip_regs_stats_s52[pol].slips <= slip_regs_stats_s52[pol].errors);

    assert property (@(posedge clk) disable iff (in_reset)
        slip_regs_valid_s52 && slip_regs_stats_s52[pol].dense |->
        slip_regs_stats_s52[pol].pilots == MOST_PILOTS);
  end

endmodule

bind lth_slip lth_slip_checker #(
    .LANES(LANES),
    .HAS_CROSS(HAS_CROSS)
) u_lth_slip_checker (
    .clk(clk),
    .rst_n(rst_n),
    .regs_all_cfg(regs_all_cfg),
    .ingress_slip_valid_s44(ingress_slip_valid_s44),
    .stage2_slip_valid_s45(stage2_slip_valid_s45),
    .ingress_slip_valid_s45(ingress_slip_valid_s45),
    .ingress_slip_mark_s45(ingress_slip_mark_s45),
    .out_valid(out_valid),
    .out_sym(out_sym),
    .out_dec(out_dec),
    .out_phase(out_phase),
    .slip_regs_valid_s52(slip_regs_valid_s52),
    .slip_regs_mark_s52(slip_regs_mark_s52),
    .slip_regs_stats_s52(slip_regs_stats_s52)
);
