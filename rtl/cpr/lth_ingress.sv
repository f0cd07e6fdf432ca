// Input register and history of Louth-CPR. Every accepted beat is registered
// for stage 1 and the tracker, and then walks a short flop line that picks up
// its NCO words at cycle 2. At cycle 4 a beat hold releases each beat to stage
// 2 when the next beat arrives. A second hold plus a memory delay line bring
// the NCO words to the slip corrector at cycle 44, and the pilots, frame start
// and mark one register later at cycle 45.
module lth_ingress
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
    output logic ingress_stage1_valid_s1,
    output logic ingress_stage1_mark_s1,
    output lth_sym_t [POLS-1:0][LANES-1:0] ingress_stage1_sym_s1,
    output logic ingress_tracker_valid_s1,
    output logic ingress_tracker_mark_s1,
    output logic ingress_stage2_valid_s4,
    output logic ingress_stage2_mark_s4,
    output lth_sym_t [POLS-1:0][LANES-1:0] ingress_stage2_sym_s4,
    output lth_nco_t ingress_stage2_nco_s4,
    output logic ingress_slip_valid_s44,
    output lth_nco_t ingress_slip_nco_s44,
    output logic ingress_slip_valid_s45,
    output logic ingress_slip_mark_s45,
    output logic [POLS-1:0][LANES-1:0] ingress_slip_pilot_s45,
    output logic ingress_slip_frame_start_s45
);

  typedef struct packed {
    lth_sym_t [POLS-1:0][LANES-1:0] sym;
    logic [POLS-1:0][LANES-1:0] pilot;
    logic frame_start;
    logic mark;
  } beat_t;

  typedef struct packed {
    logic [POLS-1:0][LANES-1:0] pilot;
    logic frame_start;
    logic mark;
    lth_nco_t nco;
  } side_t;

  typedef struct packed {
    lth_sym_t [POLS-1:0][LANES-1:0] sym;
    side_t side;
  } history_t;

  // Input register
  logic  valid_s1;
  beat_t beat_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      beat_s1.sym <= in_sym;
      beat_s1.pilot <= in_pilot;
      beat_s1.frame_start <= in_frame_start;
      beat_s1.mark <= regs_ingress_mark_s0;
    end
  end

  assign ingress_stage1_valid_s1  = valid_s1;
  assign ingress_stage1_mark_s1   = valid_s1 & beat_s1.mark;
  assign ingress_stage1_sym_s1    = beat_s1.sym;
  assign ingress_tracker_valid_s1 = valid_s1;
  assign ingress_tracker_mark_s1  = valid_s1 & beat_s1.mark;

  // Cycle 2, where the NCO words join
  logic  valid_s2;
  beat_t beat_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beat_s2 <= beat_s1;
    end
  end

  // Cycles 3 and 4
  logic valid_s3;
  logic valid_s4;
  history_t history_s3;
  history_t history_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      history_s3.sym <= beat_s2.sym;
      history_s3.side.pilot <= beat_s2.pilot;
      history_s3.side.frame_start <= beat_s2.frame_start;
      history_s3.side.mark <= beat_s2.mark;
      history_s3.side.nco <= tracker_ingress_nco_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      history_s4 <= history_s3;
    end
  end

  // Stage-1 window crossing
  logic held_valid_s4;
  history_t held_s4;

  lth_beat_hold #(
      .WIDTH($bits(history_t))
  ) u_stage2_hold (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_s4),
      .in_data(history_s4),
      .out_valid(held_valid_s4),
      .out_data(held_s4)
  );

  assign ingress_stage2_valid_s4 = held_valid_s4;
  assign ingress_stage2_mark_s4  = held_valid_s4 & held_s4.side.mark;
  assign ingress_stage2_sym_s4   = held_s4.sym;
  assign ingress_stage2_nco_s4   = held_s4.side.nco;

  // Stage-2 window crossing, placed at cycle 4 ahead of the long line
  logic  side_valid_s4;
  side_t side_s4;

  lth_beat_hold #(
      .WIDTH($bits(side_t))
  ) u_slip_hold (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(held_valid_s4),
      .in_data(held_s4.side),
      .out_valid(side_valid_s4),
      .out_data(side_s4)
  );

  // Delay line to the slip corrector
  logic  side_valid_s44;
  side_t side_s44;

  lth_delay_mem #(
      .WIDTH($bits(side_t)),
      .DEPTH(T_SLIP_NCO - T_S2_IN)
  ) u_slip_line (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(side_valid_s4),
      .in_data(side_s4),
      .out_valid(side_valid_s44),
      .out_data(side_s44)
  );

  assign ingress_slip_valid_s44 = side_valid_s44;
  assign ingress_slip_nco_s44   = side_s44.nco;

  // Cycle 45 for the flags
  logic flags_valid_s45;
  logic [POLS-1:0][LANES-1:0] pilot_s45;
  logic frame_start_s45;
  logic mark_s45;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_s45 <= 1'b0;
    end else begin
      flags_valid_s45 <= side_valid_s44;
    end
  end

  always_ff @(posedge clk) begin
    if (side_valid_s44) begin
      pilot_s45 <= side_s44.pilot;
      frame_start_s45 <= side_s44.frame_start;
      mark_s45 <= side_s44.mark;
    end
  end

  assign ingress_slip_valid_s45       = flags_valid_s45;
  assign ingress_slip_mark_s45        = flags_valid_s45 & mark_s45;
  assign ingress_slip_pilot_s45       = pilot_s45;
  assign ingress_slip_frame_start_s45 = frame_start_s45;

endmodule
