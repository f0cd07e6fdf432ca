// Assertions of the stage-2 configuration banks
module lth_stage2_cfg_checker #(
    parameter int LANES  = 128,
    parameter int GROUPS = 8,
    parameter int TH_W   = 20,
    parameter int HALF_W = 5
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only MOD, JOINT, N2 and SPACING are copied
    input lth_pkg::lth_cfg_t regs_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic in_valid_s4,
    input logic in_mark_s4,
    input logic out_epoch_s4,
    input logic slice_epoch,
    input logic [GROUPS-1:0][4:0][TH_W-1:0] slice_threshold,
    input lth_pkg::lth_mod_e [GROUPS-1:0] slice_mod,
    input logic half_epoch,
    input logic [HALF_W-1:0] half,
    input logic joint_epoch,
    input logic joint
);

  import lth_pkg::*;

  localparam int PRODUCT_W = SPACING_W + 15;

  // Reset N2 of the specification, min(15, NMAX2)
  localparam int NMAX2 = (2 * LANES - 1 < 63) ? 2 * LANES - 1 : 63;
  localparam int N2_RESET = (NMAX2 < 15) ? NMAX2 : 15;

  typedef struct packed {
    lth_mod_e mod;
    logic joint;
    logic [N2_W-1:0] n2;
    logic [SPACING_W-1:0] spacing;
  } fields_t;

  function automatic logic [4:0][TH_W-1:0] expected_threshold(logic [SPACING_W-1:0] spacing);
    logic [PRODUCT_W-1:0] product;
    logic [SCALED_SPACING_W-1:0] scaled;
    logic [4:0][TH_W-1:0] threshold;

    product = PRODUCT_W'(spacing) * PRODUCT_W'(KS12) + PRODUCT_W'(2 ** 11);
    scaled  = SCALED_SPACING_W'(product >> 12);
    for (int j = 1; j <= 5; j++) begin
      threshold[j-1] = TH_W'(2 * j) * TH_W'(scaled);
    end
    return threshold;
  endfunction

  // Configuration committed for each epoch
  logic capture;
  logic parity;
  logic [2:1] load_pending;
  logic [2:1] load_epoch;
  fields_t committed[2];

  assign capture = in_valid_s4 & in_mark_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity <= 1'b0;
      load_pending <= '0;
      load_epoch <= '0;
      for (int e = 0; e < 2; e++) begin
        committed[e] <= '{
            mod: CFG_RESET.mod,
            joint: CFG_RESET.joint,
            n2: N2_W'(N2_RESET),
            spacing: CFG_RESET.spacing
        };
      end
    end else begin
      load_pending <= {load_pending[1], capture};
      load_epoch   <= {load_epoch[1], !parity};
      if (capture) begin
        parity <= !parity;
        committed[!parity] <= '{
            mod: regs_all_cfg.mod,
            joint: regs_all_cfg.joint,
            n2: regs_all_cfg.n2,
            spacing: regs_all_cfg.spacing
        };
      end
    end
  end

  // Every mark opens a new epoch
  /* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) out_epoch_s4 == (parity ^ capture));

  // Each epoch reads what its marked beat committed
  a_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      half == HALF_W'((committed[half_epoch].n2 - N2_W'(1)) >> 1));

  a_joint :
  assert property (@(posedge clk) disable iff (!rst_n) joint == committed[joint_epoch].joint);

  // The slicer copies are written two cycles after the mark
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    a_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(load_pending[1] && load_epoch[1] == slice_epoch) &&
        !(load_pending[2] && load_epoch[2] == slice_epoch) |->
        slice_mod[g] == committed[slice_epoch].mod &&
        slice_threshold[g] == expected_threshold(
        committed[slice_epoch].spacing
    ));
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_stage2_cfg lth_stage2_cfg_checker #(
    .LANES (LANES),
    .GROUPS(GROUPS),
    .TH_W  (TH_W),
    .HALF_W(HALF_W)
) u_stage2_cfg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .regs_all_cfg(regs_all_cfg),
    .in_valid_s4(in_valid_s4),
    .in_mark_s4(in_mark_s4),
    .out_epoch_s4(out_epoch_s4),
    .slice_epoch(slice_epoch),
    .slice_threshold(slice_threshold),
    .slice_mod(slice_mod),
    .half_epoch(half_epoch),
    .half(half),
    .joint_epoch(joint_epoch),
    .joint(joint)
);
