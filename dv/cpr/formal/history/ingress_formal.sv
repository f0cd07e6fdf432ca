// Formal harness: lth_ingress hands every beat to each stream once, in order,
// at its fixed cycle. We follow one beat picked by the solver through all three
// streams; since the pick is free, the proof covers every beat.
module ingress_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input lth_sym_t [POLS-1:0][LANES-1:0] in_sym,
    input logic [POLS-1:0][LANES-1:0] in_pilot,
    input logic in_frame_start,
    input logic mark,
    input lth_nco_t nco,
    input logic pick
);

  localparam int STAGE1_POINT = T_IN;
  localparam int STAGE2_POINT = T_S2_IN;
  localparam int SLIP_NCO_POINT = T_SLIP_NCO;
  localparam int SLIP_POINT = T_S2_OUT;
  localparam int COUNT_W = 6;

  logic dut_stage1_valid;
  logic dut_stage1_mark;
  lth_sym_t [POLS-1:0][LANES-1:0] dut_stage1_sym;
  logic dut_tracker_valid;
  logic dut_tracker_mark;
  logic dut_stage2_valid;
  logic dut_stage2_mark;
  lth_sym_t [POLS-1:0][LANES-1:0] dut_stage2_sym;
  lth_nco_t dut_stage2_nco;
  logic dut_slip_nco_valid;
  lth_nco_t dut_slip_nco;
  logic dut_slip_valid;
  logic dut_slip_mark;
  logic [POLS-1:0][LANES-1:0] dut_slip_pilot;
  logic dut_slip_frame_start;

  lth_ingress #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_sym(in_sym),
      .in_pilot(in_pilot),
      .in_frame_start(in_frame_start),
      .regs_ingress_mark_s0(mark),
      .tracker_ingress_nco_s2(nco),
      .ingress_stage1_valid_s1(dut_stage1_valid),
      .ingress_stage1_mark_s1(dut_stage1_mark),
      .ingress_stage1_sym_s1(dut_stage1_sym),
      .ingress_tracker_valid_s1(dut_tracker_valid),
      .ingress_tracker_mark_s1(dut_tracker_mark),
      .ingress_stage2_valid_s4(dut_stage2_valid),
      .ingress_stage2_mark_s4(dut_stage2_mark),
      .ingress_stage2_sym_s4(dut_stage2_sym),
      .ingress_stage2_nco_s4(dut_stage2_nco),
      .ingress_slip_valid_s44(dut_slip_nco_valid),
      .ingress_slip_nco_s44(dut_slip_nco),
      .ingress_slip_valid_s45(dut_slip_valid),
      .ingress_slip_mark_s45(dut_slip_mark),
      .ingress_slip_pilot_s45(dut_slip_pilot),
      .ingress_slip_frame_start_s45(dut_slip_frame_start)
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

  // Beats seen since reset, up to two
  logic [1:0] seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (in_valid && seen != 2'd2) begin
      seen <= seen + 2'd1;
    end
  end

  // Acceptance history
  logic [SLIP_POINT:1] accepted_pipe;
  logic [SLIP_POINT:1] follows_one_pipe;
  logic [SLIP_POINT:1] follows_two_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_pipe <= '0;
      follows_one_pipe <= '0;
      follows_two_pipe <= '0;
    end else begin
      accepted_pipe <= {accepted_pipe[SLIP_POINT-1:1], in_valid};
      follows_one_pipe <= {follows_one_pipe[SLIP_POINT-1:1], in_valid && seen != 2'd0};
      follows_two_pipe <= {follows_two_pipe[SLIP_POINT-1:1], in_valid && seen == 2'd2};
    end
  end

  // Followed beat
  typedef enum logic [2:0] {
    IDLE,
    WAIT_NEXT,
    WAIT_SECOND,
    TRAVEL,
    DONE
  } follow_e;

  follow_e follow;
  logic [COUNT_W-1:0] since_accept;
  logic [COUNT_W-1:0] since_next;
  logic [COUNT_W-1:0] since_second;
  lth_sym_t [POLS-1:0][LANES-1:0] picked_sym;
  logic [POLS-1:0][LANES-1:0] picked_pilot;
  logic picked_frame_start;
  logic picked_mark;
  lth_nco_t picked_nco;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow <= IDLE;
      since_accept <= '0;
      since_next <= '0;
      since_second <= '0;
    end else begin
      if (follow == IDLE && in_valid && pick) begin
        since_accept <= COUNT_W'(1);
      end else if (follow != IDLE && since_accept != '1) begin
        since_accept <= since_accept + 1'b1;
      end
      if (follow == WAIT_NEXT && in_valid) begin
        since_next <= COUNT_W'(1);
      end else if (follow != IDLE && since_next != '0 && since_next != '1) begin
        since_next <= since_next + 1'b1;
      end
      if (follow == WAIT_SECOND && in_valid) begin
        since_second <= COUNT_W'(1);
      end else if (follow != IDLE && since_second != '0 && since_second != '1) begin
        since_second <= since_second + 1'b1;
      end
      case (follow)
        IDLE: begin
          if (in_valid && pick) begin
            follow <= WAIT_NEXT;
          end
        end
        WAIT_NEXT: begin
          if (in_valid) begin
            follow <= WAIT_SECOND;
          end
        end
        WAIT_SECOND: begin
          if (in_valid) begin
            follow <= TRAVEL;
          end
        end
        TRAVEL: begin
          if (since_second == COUNT_W'(SLIP_POINT)) begin
            follow <= DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (follow == IDLE && in_valid && pick) begin
      picked_sym <= in_sym;
      picked_pilot <= in_pilot;
      picked_frame_start <= in_frame_start;
      picked_mark <= mark;
    end
    if (follow != IDLE && since_accept == COUNT_W'(T_NCO)) begin
      picked_nco <= nco;
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      assert (dut_stage1_valid == accepted_pipe[STAGE1_POINT]);
      assert (dut_tracker_valid == accepted_pipe[STAGE1_POINT]);
      assert (dut_stage2_valid == follows_one_pipe[STAGE2_POINT]);
      assert (dut_slip_nco_valid == follows_two_pipe[SLIP_NCO_POINT]);
      assert (dut_slip_valid == follows_two_pipe[SLIP_POINT]);
      if (follow != IDLE && since_accept == COUNT_W'(STAGE1_POINT)) begin
        assert (dut_stage1_sym == picked_sym);
        assert (dut_stage1_mark == picked_mark);
        assert (dut_tracker_mark == picked_mark);
      end
      if (since_next == COUNT_W'(STAGE2_POINT)) begin
        assert (dut_stage2_valid);
        assert (dut_stage2_sym == picked_sym);
        assert (dut_stage2_mark == picked_mark);
        assert (dut_stage2_nco == picked_nco);
      end
      if (since_second == COUNT_W'(SLIP_NCO_POINT)) begin
        assert (dut_slip_nco_valid);
        assert (dut_slip_nco == picked_nco);
      end
      if (since_second == COUNT_W'(SLIP_POINT)) begin
        assert (dut_slip_valid);
        assert (dut_slip_pilot == picked_pilot);
        assert (dut_slip_frame_start == picked_frame_start);
        assert (dut_slip_mark == picked_mark);
      end
    end
  end

  // Induction lemmas: where the followed beat sits inside the ingress
  localparam int ENTRIES = SLIP_NCO_POINT - STAGE2_POINT - 1;

  logic in_stage1;
  logic in_stage2;
  logic in_stage3;
  logic in_stage4;
  logic in_stage2_hold;
  logic in_slip_hold;
  logic in_line;
  logic [COUNT_W-1:0] line_slot;
  logic [1:0] seen_delay[SLIP_POINT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_delay <= '{default: '0};
    end else begin
      seen_delay[0] <= seen;
      for (int stage = 1; stage < SLIP_POINT; stage++) begin
        seen_delay[stage] <= seen_delay[stage-1];
      end
    end
  end

  assign in_stage1 = follow == WAIT_NEXT && since_accept >= COUNT_W'(1);
  assign in_stage2 = since_accept >= COUNT_W'(2) && (follow == WAIT_NEXT ||
      (follow != IDLE && since_next < COUNT_W'(2)));
  assign in_stage3 = since_accept >= COUNT_W'(3) && (follow == WAIT_NEXT ||
      (follow != IDLE && since_next < COUNT_W'(3)));
  assign in_stage4 = since_accept >= COUNT_W'(4) && (follow == WAIT_NEXT ||
      (follow != IDLE && since_next < COUNT_W'(4)));
  assign in_stage2_hold = since_accept >= COUNT_W'(5) && (follow == WAIT_NEXT ||
      (follow != IDLE && since_next < COUNT_W'(5)));
  assign in_slip_hold = since_next >= COUNT_W'(5) && (follow == WAIT_SECOND ||
      (follow == TRAVEL && since_second < COUNT_W'(5)));
  assign in_line = follow == TRAVEL && since_second >= COUNT_W'(5) &&
      since_second <= COUNT_W'(SLIP_NCO_POINT - 1);
  assign line_slot = COUNT_W'((int'(dut.u_slip_line.g_memory.pointer) + ENTRIES -
      (int'(since_second) - STAGE2_POINT)) % ENTRIES);

  always_comb begin
    if (started && rst_n) begin
      assert (dut.u_slip_line.g_memory.pointer < ENTRIES);
      assert (since_accept >= since_next && since_next >= since_second);
      assert (since_next == '0 || since_accept > since_next || since_accept == '1);
      assert (follow != TRAVEL || since_next > since_second);
      assert ((follow == TRAVEL || follow == DONE) == (since_second != '0));
      assert (follow != DONE || since_second > COUNT_W'(SLIP_POINT));
      assert (follow == IDLE || seen != 2'd0);
      assert (follow == IDLE || follow == WAIT_NEXT || seen == 2'd2);
      assert (follow <= DONE);
      assert (follow == IDLE || since_accept != '0);
      assert ((follow == IDLE || follow == WAIT_NEXT) == (since_next == '0));
      assert ((follow == TRAVEL) == (since_second != '0 && since_second <= COUNT_W'(SLIP_POINT)));
      assert ((follow == IDLE) == (since_accept == '0));
      assert (dut.valid_s1 == accepted_pipe[1]);
      assert (dut.valid_s2 == accepted_pipe[2]);
      assert (dut.valid_s3 == accepted_pipe[3]);
      assert (dut.valid_s4 == accepted_pipe[4]);
      assert (dut.u_stage2_hold.primed == (seen_delay[3] != 2'd0));
      assert (dut.u_slip_hold.primed == (seen_delay[3] == 2'd2));
      assert (seen == ((seen_delay[0] == 2'd2) ? 2'd2 : seen_delay[0] + 2'(accepted_pipe[1])));
      assert (seen != 2'd3);
      for (int stage = 0; stage < SLIP_POINT; stage++) begin
        assert (seen_delay[stage] != 2'd3);
      end
      for (int stage = 1; stage < SLIP_POINT; stage++) begin
        assert (seen_delay[stage-1] == ((seen_delay[stage] == 2'd2) ? 2'd2 :
            seen_delay[stage] + 2'(accepted_pipe[stage+1])));
      end
      for (int stage = 1; stage <= SLIP_POINT; stage++) begin
        assert (follows_one_pipe[stage] == (accepted_pipe[stage] && seen_delay[stage-1] != 2'd0));
        assert (follows_two_pipe[stage] == (accepted_pipe[stage] && seen_delay[stage-1] == 2'd2));
      end
      assert (dut.u_slip_line.valid_pipe[SLIP_NCO_POINT-STAGE2_POINT:1] ==
          follows_two_pipe[SLIP_NCO_POINT:STAGE2_POINT+1]);
      assert (dut.flags_valid_s45 == follows_two_pipe[SLIP_POINT]);
      for (int stage = 1; stage <= SLIP_POINT; stage++) begin
        if (follow == WAIT_NEXT && stage < int'(since_accept)) begin
          assert (!accepted_pipe[stage]);
        end
        if (follow == WAIT_SECOND && stage < int'(since_next)) begin
          assert (!accepted_pipe[stage]);
        end
        if (follow != IDLE && stage == int'(since_accept)) begin
          assert (accepted_pipe[stage]);
        end
        if (since_next != '0 && stage == int'(since_next)) begin
          assert (accepted_pipe[stage]);
        end
        if (since_second != '0 && stage == int'(since_second)) begin
          assert (accepted_pipe[stage]);
          assert (seen_delay[stage-1] == 2'd2);
        end
        if (since_next != '0 && stage == int'(since_next)) begin
          assert (seen_delay[stage-1] != 2'd0);
        end
      end
      if (in_stage1) begin
        assert (dut.beat_s1.sym == picked_sym);
        assert (dut.beat_s1.pilot == picked_pilot);
        assert (dut.beat_s1.frame_start == picked_frame_start);
        assert (dut.beat_s1.mark == picked_mark);
      end
      if (in_stage2) begin
        assert (dut.beat_s2.sym == picked_sym);
        assert (dut.beat_s2.pilot == picked_pilot);
        assert (dut.beat_s2.frame_start == picked_frame_start);
        assert (dut.beat_s2.mark == picked_mark);
      end
      if (in_stage3) begin
        assert (dut.history_s3.sym == picked_sym);
        assert (dut.history_s3.side.pilot == picked_pilot);
        assert (dut.history_s3.side.frame_start == picked_frame_start);
        assert (dut.history_s3.side.mark == picked_mark);
        assert (dut.history_s3.side.nco == picked_nco);
      end
      if (in_stage4) begin
        assert (dut.history_s4.sym == picked_sym);
        assert (dut.history_s4.side.pilot == picked_pilot);
        assert (dut.history_s4.side.frame_start == picked_frame_start);
        assert (dut.history_s4.side.mark == picked_mark);
        assert (dut.history_s4.side.nco == picked_nco);
      end
      if (in_stage2_hold) begin
        assert (dut.held_s4.sym == picked_sym);
        assert (dut.held_s4.side.pilot == picked_pilot);
        assert (dut.held_s4.side.frame_start == picked_frame_start);
        assert (dut.held_s4.side.mark == picked_mark);
        assert (dut.held_s4.side.nco == picked_nco);
      end
      if (in_slip_hold) begin
        assert (dut.side_s4.pilot == picked_pilot);
        assert (dut.side_s4.frame_start == picked_frame_start);
        assert (dut.side_s4.mark == picked_mark);
        assert (dut.side_s4.nco == picked_nco);
      end
      if (in_line) begin
        assert (dut.u_slip_line.g_memory.mem[line_slot] ==
            {picked_pilot, picked_frame_start, picked_mark, picked_nco});
      end
      if (follow == TRAVEL && since_second == COUNT_W'(SLIP_NCO_POINT)) begin
        assert (dut.side_s44 == {picked_pilot, picked_frame_start, picked_mark, picked_nco});
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (follow == TRAVEL && since_second == COUNT_W'(SLIP_POINT) && picked_mark);
    end
  end

endmodule
