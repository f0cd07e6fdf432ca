// Protocol and commit invariants of lth_regs
module lth_regs_checker (
    input logic clk,
    input logic rst_n,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [2:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic in_valid,
    input logic in_frame_start,
    input logic regs_ingress_mark_s0,
    input lth_pkg::lth_cfg_t regs_all_cfg,
    input logic slip_regs_valid_s52,
    input logic slip_regs_mark_s52,
    input logic [lth_pkg::STATUS_W-1:0] status,
    input logic [lth_pkg::STATUS_W-1:0] irq_mask,
    input logic irq
);

  logic [1:0] marks_inside;
  logic mark_leaving;

  assign mark_leaving = slip_regs_valid_s52 & slip_regs_mark_s52;

  // Marked beats between acceptance and presentation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_inside <= '0;
    end else if (regs_ingress_mark_s0 != mark_leaving) begin
      marks_inside <= regs_ingress_mark_s0 ? marks_inside + 1'b1 : marks_inside - 1'b1;
    end
  end

  // Commit rule of the specification, from the APB writes and the marks
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_VOTE = 12'h02C;

  logic full_write;
  logic commit_pending;
  logic mark_in_flight;
  logic commit_taken;
  logic [lth_pkg::VOTE_W-1:0] vote_shadow;
  logic [lth_pkg::VOTE_W-1:0] vote_active;

  assign full_write = psel & penable & pwrite & (pstrb == 4'b1111);
  assign commit_taken = in_valid & in_frame_start & commit_pending & ~mark_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
      mark_in_flight <= 1'b0;
      vote_shadow <= lth_pkg::CFG_RESET.vote;
      vote_active <= lth_pkg::CFG_RESET.vote;
    end else begin
      if (full_write && paddr == ADDR_CTRL && pwdata[0]) begin
        commit_pending <= 1'b1;
      end else if (commit_taken) begin
        commit_pending <= 1'b0;
      end
      if (commit_taken) begin
        mark_in_flight <= 1'b1;
      end else if (mark_leaving) begin
        mark_in_flight <= 1'b0;
      end
      if (full_write && paddr == ADDR_VOTE && pwdata[2:0] != 3'd0 && pwdata[2:0] <= 3'd4) begin
        vote_shadow <= pwdata[2:0];
      end
      if (commit_taken) begin
        vote_active <= vote_shadow;
      end
    end
  end

  // APB
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_pready_high :
  assert property (@(posedge clk) pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel & penable);

  a_refused_in_reset :
  assert property (@(posedge clk) !rst_n |-> prdata == '0 && pslverr == (psel & penable));

  // Commit
  a_mark_on_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_mark_s0 |-> in_valid & in_frame_start);

  a_one_mark_inside :
  assert property (@(posedge clk) disable iff (!rst_n) marks_inside <= 2'd1);

  a_mark_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ingress_mark_s0 |-> marks_inside == 2'd0);

  a_leaving_mark_known :
  assert property (@(posedge clk) disable iff (!rst_n) mark_leaving |-> marks_inside == 2'd1);

  a_mark_is_commit :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ingress_mark_s0 == commit_taken);

  a_vote_committed :
  assert property (@(posedge clk) disable iff (!rst_n) regs_all_cfg.vote == vote_active);

  a_config_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      regs_all_cfg
  ) |-> $past(
      regs_ingress_mark_s0
  ));

  // Interrupt
  a_irq_masked_status :
  assert property (@(posedge clk) irq == |(status & irq_mask));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_regs lth_regs_checker u_lth_regs_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .paddr               (paddr),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .pwdata              (pwdata[2:0]),
    .pstrb               (pstrb),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .in_valid            (in_valid),
    .in_frame_start      (in_frame_start),
    .regs_ingress_mark_s0(regs_ingress_mark_s0),
    .regs_all_cfg        (regs_all_cfg),
    .slip_regs_valid_s52 (slip_regs_valid_s52),
    .slip_regs_mark_s52  (slip_regs_mark_s52),
    .status              (status),
    .irq_mask            (irq_mask),
    .irq                 (irq)
);
