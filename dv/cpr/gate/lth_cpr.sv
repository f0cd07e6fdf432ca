// Stands in for lth_cpr at the gate level, with the synthesized netlist inside
module lth_cpr
  import lth_pkg::*;
#(
    parameter int LANES = 4,
    parameter bit HAS_ML = 1'b1,
    parameter bit HAS_CROSS = 1'b1,
    parameter bit HAS_TRACKER = 1'b1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        in_valid,
    input  lth_sym_t [POLS-1:0][LANES-1:0]              in_sym,
    input  logic     [POLS-1:0][LANES-1:0]              in_pilot,
    input  logic                                        in_frame_start,
    output logic                                        out_valid,
    output lth_sym_t [POLS-1:0][LANES-1:0]              out_sym,
    output lth_dec_t [POLS-1:0][LANES-1:0]              out_dec,
    output logic     [POLS-1:0][LANES-1:0][PHASE_W-1:0] out_phase,
    output logic     [POLS-1:0][LANES-1:0]              out_pilot,
    output logic                                        out_frame_start,
    input  logic     [    11:0]                         paddr,
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic     [    31:0]                         pwdata,
    input  logic     [     3:0]                         pstrb,
    input  logic     [     2:0]                         pprot,
    output logic     [    31:0]                         prdata,
    output logic                                        pready,
    output logic                                        pslverr,
    output logic                                        irq
);

  // The netlist holds one build only, so any other parameter set stops the run
  // rather than testing the wrong design.
  initial begin
    if (LANES != 4 || !HAS_ML || !HAS_CROSS || !HAS_TRACKER) begin
      $fatal(1, "gate netlist is LANES=4 default build, asked for LANES=%0d ML=%0d CROSS=%0d TRACKER=%0d",
             LANES, HAS_ML, HAS_CROSS, HAS_TRACKER);
    end
  end

  // Flattened ports keep the packed bit order
  lth_cpr_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_sym(in_sym),
      .in_pilot(in_pilot),
      .in_frame_start(in_frame_start),
      .out_valid(out_valid),
      .out_sym(out_sym),
      .out_dec(out_dec),
      .out_phase(out_phase),
      .out_pilot(out_pilot),
      .out_frame_start(out_frame_start),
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
      .irq(irq)
  );

endmodule
