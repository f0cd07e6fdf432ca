// Protocol and commit invariants of lth_eq_regs
module lth_eq_regs_checker #(
    parameter int LANES = 128
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic                    [31:0] prdata,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           in_valid,
    input logic                           regs_ingress_mark_s0,
    input lth_eq_pkg::lth_eq_cfg_t        regs_all_cfg,
    input logic                           regs_adapt_load_write,
    input logic                           commit_pending,
    input logic                           commit_request,
    input logic                           write_ctrl,
    input logic                           shadow_init,
    input logic                    [ 3:0] sticky,
    input logic                    [ 3:0] irq_mask,
    input logic                           irq
);

  localparam int MARK_SPAN = lth_eq_pkg::t_error(LANES);

  // Marks of the last MARK_SPAN cycles, index 1 is the previous cycle
  logic [MARK_SPAN:1] marks_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_before <= '0;
    end else begin
      marks_before <= {marks_before[MARK_SPAN-1:1], regs_ingress_mark_s0};
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  // APB
  a_pready_high :
  assert property (@(posedge clk) pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel & penable);

  a_load_write_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_adapt_load_write |-> psel & penable & pwrite & !pslverr);

  a_refused_in_reset :
  assert property (@(posedge clk) !rst_n |-> prdata == '0 && pslverr == (psel & penable) && !irq);

  // Mark rule
  a_mark_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ingress_mark_s0 |-> in_valid);

  a_mark_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ingress_mark_s0 |-> commit_pending);

  a_one_mark_inside :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ingress_mark_s0 |-> marks_before == '0);

  a_mark_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && commit_pending && marks_before == '0 |-> regs_ingress_mark_s0);

  // Active copy
  a_config_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      regs_all_cfg
  ) |-> $past(
      regs_ingress_mark_s0
  ));

  a_config_held_inside :
  assert property (@(posedge clk) disable iff (!rst_n) marks_before[MARK_SPAN:2] != '0 |-> $stable(
      regs_all_cfg
  ));

  // COMMIT and INIT clear at the mark and nowhere else
  a_commit_clears_at_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_mark_s0 && !commit_request |=> !commit_pending);

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending && !regs_ingress_mark_s0 |=> commit_pending);

  a_commit_rises_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_pending && !commit_request |=> !commit_pending);

  a_init_clears_at_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_mark_s0 && !write_ctrl |=> !shadow_init);

  // Interrupt
  a_irq_masked_sticky :
  assert property (@(posedge clk) irq == |(sticky & irq_mask));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_eq_regs lth_eq_regs_checker #(
    .LANES(LANES)
) u_lth_eq_regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .prdata               (prdata),
    .pready               (pready),
    .pslverr              (pslverr),
    .in_valid             (in_valid),
    .regs_ingress_mark_s0 (regs_ingress_mark_s0),
    .regs_all_cfg         (regs_all_cfg),
    .regs_adapt_load_write(regs_adapt_load_write),
    .commit_pending       (commit_pending),
    .commit_request       (commit_request),
    .write_ctrl           (write_ctrl),
    .shadow_init          (shadow.init),
    .sticky               (sticky),
    .irq_mask             (irq_mask),
    .irq                  (irq)
);
