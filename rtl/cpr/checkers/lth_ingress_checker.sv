// Assertions for lth_ingress: every beat reaches each stream once, in order, on its cycle
module lth_ingress_checker
  import lth_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input lth_sym_t [POLS-1:0][LANES-1:0] in_sym,
    input logic [POLS-1:0][LANES-1:0] in_pilot,
    input logic in_frame_start,
    input logic regs_ingress_mark_s0,
    input lth_nco_t tracker_ingress_nco_s2,
    input logic ingress_stage1_valid_s1,
    input logic ingress_stage1_mark_s1,
    input lth_sym_t [POLS-1:0][LANES-1:0] ingress_stage1_sym_s1,
    input logic ingress_tracker_valid_s1,
    input logic ingress_tracker_mark_s1,
    input logic ingress_stage2_valid_s4,
    input logic ingress_stage2_mark_s4,
    input lth_sym_t [POLS-1:0][LANES-1:0] ingress_stage2_sym_s4,
    input lth_nco_t ingress_stage2_nco_s4,
    input logic ingress_slip_valid_s44,
    input lth_nco_t ingress_slip_nco_s44,
    input logic ingress_slip_valid_s45,
    input logic ingress_slip_mark_s45,
    input logic [POLS-1:0][LANES-1:0] ingress_slip_pilot_s45,
    input logic ingress_slip_frame_start_s45
);

  localparam int SLIP_POINT = T_S2_OUT;
  localparam int SLIP_NCO_POINT = T_SLIP_NCO;
  localparam int STAGE2_POINT = T_S2_IN;
  localparam int NCO_POINT = T_NCO;
  localparam int RING_W = 6;
  localparam int SYM_RING_W = 3;
  localparam int INDEX_W = 32;

  typedef struct packed {
    logic [POLS-1:0][LANES-1:0] pilot;
    logic frame_start;
    logic mark;
  } flags_t;

  logic in_reset;

  assign in_reset = !rst_n;

  // Beat numbers since reset
  logic [INDEX_W-1:0] accepted;
  logic [INDEX_W-1:0] stage2_emitted;
  logic [INDEX_W-1:0] slip_nco_emitted;
  logic [INDEX_W-1:0] slip_emitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
      stage2_emitted <= '0;
      slip_nco_emitted <= '0;
      slip_emitted <= '0;
    end else begin
      if (in_valid) accepted <= accepted + 1'b1;
      if (ingress_stage2_valid_s4) stage2_emitted <= stage2_emitted + 1'b1;
      if (ingress_slip_valid_s44) slip_nco_emitted <= slip_nco_emitted + 1'b1;
      if (ingress_slip_valid_s45) slip_emitted <= slip_emitted + 1'b1;
    end
  end

  // Acceptance history: valid, beat number, and whether one or two beats came before
  logic [SLIP_POINT:1] accepted_pipe;
  logic [SLIP_POINT:1] follows_one_pipe;
  logic [SLIP_POINT:1] follows_two_pipe;
  logic [NCO_POINT:1][INDEX_W-1:0] number_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_pipe <= '0;
      follows_one_pipe <= '0;
      follows_two_pipe <= '0;
    end else begin
      accepted_pipe <= {accepted_pipe[SLIP_POINT-1:1], in_valid};
      follows_one_pipe <= {follows_one_pipe[SLIP_POINT-1:1], in_valid && accepted >= 1};
      follows_two_pipe <= {follows_two_pipe[SLIP_POINT-1:1], in_valid && accepted >= 2};
    end
  end

  always_ff @(posedge clk) begin
    number_pipe[1] <= accepted;
    for (int point = 2; point <= NCO_POINT; point++) begin
      number_pipe[point] <= number_pipe[point-1];
    end
  end

  // Contents of every accepted beat, by beat number
  lth_sym_t [2**SYM_RING_W-1:0][POLS-1:0][LANES-1:0] sym_ring;
  flags_t [2**RING_W-1:0] flags_ring;
  lth_nco_t [2**RING_W-1:0] nco_ring;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sym_ring[accepted[SYM_RING_W-1:0]] <= in_sym;
      flags_ring[accepted[RING_W-1:0]] <= '{
          pilot: in_pilot,
          frame_start: in_frame_start,
          mark: regs_ingress_mark_s0
      };
    end
    if (accepted_pipe[NCO_POINT]) begin
      nco_ring[number_pipe[NCO_POINT][RING_W-1:0]] <= tracker_ingress_nco_s2;
    end
  end

  // Ring slots of the beat each stream should carry now
  logic [RING_W-1:0] stage1_slot;
  logic [RING_W-1:0] stage2_slot;
  logic [RING_W-1:0] slip_nco_slot;
  logic [RING_W-1:0] slip_slot;

  assign stage1_slot   = RING_W'(accepted - 1'b1);
  assign stage2_slot   = stage2_emitted[RING_W-1:0];
  assign slip_nco_slot = slip_nco_emitted[RING_W-1:0];
  assign slip_slot     = slip_emitted[RING_W-1:0];

  // Stage 1 and tracker, one cycle after acceptance
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_stage1_valid_s1 == accepted_pipe[1]);
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_tracker_valid_s1 == accepted_pipe[1]);
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_stage1_valid_s1 |->
          ingress_stage1_sym_s1 == sym_ring[stage1_slot[SYM_RING_W-1:0]]
          && ingress_stage1_mark_s1 == flags_ring[stage1_slot].mark
          && ingress_tracker_mark_s1 == flags_ring[stage1_slot].mark);

  // Stage 2, beat n when beat n+1 is at cycle 4
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_stage2_valid_s4 == follows_one_pipe[STAGE2_POINT]);
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_stage2_valid_s4 |->
          ingress_stage2_sym_s4 == sym_ring[stage2_slot[SYM_RING_W-1:0]]
          && ingress_stage2_mark_s4 == flags_ring[stage2_slot].mark
          && ingress_stage2_nco_s4 == nco_ring[stage2_slot]);

  // Slip corrector, beat n when beat n+2 is at cycle 44 for the NCO words and 45 for the flags
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_slip_valid_s44 == follows_two_pipe[SLIP_NCO_POINT]);
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_slip_valid_s44 |-> ingress_slip_nco_s44 == nco_ring[slip_nco_slot]);
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_slip_valid_s45 == follows_two_pipe[SLIP_POINT]);
  assert property (@(posedge clk) disable iff (in_reset)
      ingress_slip_valid_s45 |->
          ingress_slip_pilot_s45 == flags_ring[slip_slot].pilot
          && ingress_slip_frame_start_s45 == flags_ring[slip_slot].frame_start
          && ingress_slip_mark_s45 == flags_ring[slip_slot].mark);

  // Each stream trails the input by the beats its windows hold back
  assert property (@(posedge clk) disable iff (in_reset)
      stage2_emitted < accepted || accepted == 0);
  assert property (@(posedge clk) disable iff (in_reset) slip_nco_emitted <= stage2_emitted);
  assert property (@(posedge clk) disable iff (in_reset) slip_emitted <= slip_nco_emitted);

  // No unknowns on valid outputs
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {
        ingress_stage1_valid_s1,
        ingress_tracker_valid_s1,
        ingress_stage2_valid_s4,
        ingress_slip_valid_s44,
        ingress_slip_valid_s45
      }
  ));
  assert property (@(posedge clk) disable iff (in_reset) ingress_stage1_valid_s1 |-> !$isunknown(
      {ingress_stage1_sym_s1, ingress_stage1_mark_s1, ingress_tracker_mark_s1}
  ));
  assert property (@(posedge clk) disable iff (in_reset) ingress_stage2_valid_s4 |-> !$isunknown(
      {ingress_stage2_sym_s4, ingress_stage2_mark_s4, ingress_stage2_nco_s4}
  ));
  assert property (@(posedge clk) disable iff (in_reset) ingress_slip_valid_s44 |-> !$isunknown(
      ingress_slip_nco_s44
  ));
  assert property (@(posedge clk) disable iff (in_reset) ingress_slip_valid_s45 |-> !$isunknown(
      {ingress_slip_pilot_s45, ingress_slip_mark_s45, ingress_slip_frame_start_s45}
  ));

endmodule

bind lth_ingress lth_ingress_checker #(
    .LANES(LANES)
) u_lth_ingress_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_sym(in_sym),
    .in_pilot(in_pilot),
    .in_frame_start(in_frame_start),
    .regs_ingress_mark_s0(regs_ingress_mark_s0),
    .tracker_ingress_nco_s2(tracker_ingress_nco_s2),
    .ingress_stage1_valid_s1(ingress_stage1_valid_s1),
    .ingress_stage1_mark_s1(ingress_stage1_mark_s1),
    .ingress_stage1_sym_s1(ingress_stage1_sym_s1),
    .ingress_tracker_valid_s1(ingress_tracker_valid_s1),
    .ingress_tracker_mark_s1(ingress_tracker_mark_s1),
    .ingress_stage2_valid_s4(ingress_stage2_valid_s4),
    .ingress_stage2_mark_s4(ingress_stage2_mark_s4),
    .ingress_stage2_sym_s4(ingress_stage2_sym_s4),
    .ingress_stage2_nco_s4(ingress_stage2_nco_s4),
    .ingress_slip_valid_s44(ingress_slip_valid_s44),
    .ingress_slip_nco_s44(ingress_slip_nco_s44),
    .ingress_slip_valid_s45(ingress_slip_valid_s45),
    .ingress_slip_mark_s45(ingress_slip_mark_s45),
    .ingress_slip_pilot_s45(ingress_slip_pilot_s45),
    .ingress_slip_frame_start_s45(ingress_slip_frame_start_s45)
);
