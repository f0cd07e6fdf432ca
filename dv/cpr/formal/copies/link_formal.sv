// Formal harness: the active configuration of lth_regs, as the tracker reads it, changes only
// in cycle 1 of the marked beat that lth_ingress hands over
module link_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic in_valid,
    input logic in_frame_start,
    input lth_sym_t [POLS-1:0][LANES-1:0] in_sym,
    input logic [POLS-1:0][LANES-1:0] in_pilot,
    input lth_nco_t nco,
    input logic slip_valid,
    input logic slip_mark,
    input logic [FREQ_W-1:0] freq,
    input logic lock,
    input logic trk_sat,
    input logic trk_unlock,
    input lth_pol_stats_t [POLS-1:0] stats
);

  // Start in reset
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic mark_s0;
  lth_cfg_t cfg;

  lth_regs #(
      .LANES(LANES),
      .HAS_ML(1'b1),
      .HAS_CROSS(1'b1),
      .HAS_TRACKER(1'b1)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .in_valid(in_valid),
      .in_frame_start(in_frame_start),
      .regs_ingress_mark_s0(mark_s0),
      .regs_all_cfg(cfg),
      .tracker_regs_freq_s2(freq),
      .tracker_regs_lock_s2(lock),
      .tracker_regs_sat_s2(trk_sat),
      .tracker_regs_unlock_s2(trk_unlock),
      .slip_regs_valid_s52(slip_valid | slip_mark),
      .slip_regs_mark_s52(slip_mark),
      .slip_regs_stats_s52(stats),
      .irq(irq)
  );

  logic tracker_valid;
  logic tracker_mark;

  /* verilator lint_off PINCONNECTEMPTY */
  lth_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_sym(in_sym),
      .in_pilot(in_pilot),
      .in_frame_start(in_frame_start),
      .regs_ingress_mark_s0(mark_s0),
      .tracker_ingress_nco_s2(nco),
      .ingress_stage1_valid_s1(),
      .ingress_stage1_mark_s1(),
      .ingress_stage1_sym_s1(),
      .ingress_tracker_valid_s1(tracker_valid),
      .ingress_tracker_mark_s1(tracker_mark),
      .ingress_stage2_valid_s4(),
      .ingress_stage2_mark_s4(),
      .ingress_stage2_sym_s4(),
      .ingress_stage2_nco_s4(),
      .ingress_slip_valid_s44(),
      .ingress_slip_nco_s44(),
      .ingress_slip_valid_s45(),
      .ingress_slip_mark_s45(),
      .ingress_slip_pilot_s45(),
      .ingress_slip_frame_start_s45()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The active configuration one cycle back
  lth_cfg_t past_cfg;
  logic started_twice;

  always_ff @(posedge clk) begin
    past_cfg <= cfg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_twice <= 1'b0;
    end else begin
      started_twice <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started_twice && rst_n && !(tracker_valid && tracker_mark)) begin
      assert (cfg == past_cfg);
    end
  end

endmodule
