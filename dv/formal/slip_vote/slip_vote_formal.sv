// Formal harness: lth_slip_scan against the serial pilot vote, lane by lane
module slip_vote_formal
  import lth_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic mark,
    input logic frame_start,
    input logic [LANES-1:0] pilot,
    input logic [LANES-1:0][QUAD_W-1:0] quad,
    input logic [VOTE_W-1:0] vote,
    input logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] pilot_seq
);

  localparam int TALLY_W = 4;
  localparam int INDEX_W = $clog2(PILOT_SEQ_LEN);
  localparam int STAGES = 5;

  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    quad_t [LANES-1:0] slip;
    logic [TALLY_W-1:0] slips;
    logic [TALLY_W-1:0] pilots;
    logic [TALLY_W-1:0] errors;
    logic dense;
  } result_t;

  // Beat pipeline beside the scan, as in lth_slip
  logic [STAGES:1] valid_pipe;
  logic [STAGES:1] mark_pipe;
  logic [3:1][LANES-1:0] pilot_pipe;
  logic [3:1] frame_start_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      mark_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-1:1], valid};
      mark_pipe  <= {mark_pipe[STAGES-1:1], valid & mark};
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      pilot_pipe[1] <= pilot;
      frame_start_pipe[1] <= frame_start;
    end
    for (int stage = 2; stage <= 3; stage++) begin
      if (valid_pipe[stage-1]) begin
        pilot_pipe[stage] <= pilot_pipe[stage-1];
        frame_start_pipe[stage] <= frame_start_pipe[stage-1];
      end
    end
  end

  quad_t [LANES-1:0] dut_slip;
  logic [TALLY_W-1:0] dut_slips;
  logic [TALLY_W-1:0] dut_pilots;
  logic [TALLY_W-1:0] dut_errors;
  logic dut_dense;

  lth_slip_scan #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_vote(vote),
      .cfg_pilot_seq(pilot_seq),
      .in_valid_s45(valid),
      .in_mark_s45(mark),
      .in_frame_start_s45(frame_start),
      .in_pilot_s45(pilot),
      .in_pilot_s48(pilot_pipe[3]),
      .in_quad_s48(quad),
      .out_slip_s50(dut_slip),
      .out_slips_s50(dut_slips),
      .out_pilots_s50(dut_pilots),
      .out_errors_s50(dut_errors),
      .out_dense_s50(dut_dense)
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

  // The active configuration holds while a marked beat takes its copies, and
  // VOTE is legal
  always_comb begin
    assume (vote >= VOTE_W'(1) && vote <= VOTE_W'(4));
  end

  logic [VOTE_W-1:0] past_vote;
  logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] past_pilot_seq;

  always_ff @(posedge clk) begin
    past_vote <= vote;
    past_pilot_seq <= pilot_seq;
  end

  always_comb begin
    if (started && (mark_pipe[1] || mark_pipe[2] || mark_pipe[3])) begin
      assume (vote == past_vote);
      assume (pilot_seq == past_pilot_seq);
    end
  end

  // Serial vote of the specification, one beat at a time at cycle 48
  logic [VOTE_W-1:0] copy_vote;
  logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] copy_pilot_seq;
  quad_t state_slip;
  logic [VOTE_W-1:0] state_run;
  quad_t state_value;
  logic state_seen;
  index_t state_index;

  logic [VOTE_W-1:0] beat_vote;
  logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] beat_pilot_seq;
  result_t beat_result;
  quad_t next_slip;
  logic [VOTE_W-1:0] next_run;
  quad_t next_value;
  index_t next_index;
  logic beat_compares;

  always_comb begin
    logic [TALLY_W-1:0] compared;
    quad_t err;

    beat_vote = mark_pipe[3] ? vote : copy_vote;
    beat_pilot_seq = mark_pipe[3] ? pilot_seq : copy_pilot_seq;
    beat_compares = state_seen || frame_start_pipe[3];
    next_slip = state_slip;
    next_run = state_run;
    next_value = state_value;
    next_index = frame_start_pipe[3] ? '0 : state_index;
    beat_result = '0;
    compared = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_compares && pilot_pipe[3][lane]) begin
        if (compared < TALLY_W'(PILOTS_PER_BEAT)) begin
          compared = compared + 1'b1;
          err = quad[lane] - next_slip - beat_pilot_seq[next_index];
          if (err == '0) begin
            next_run = '0;
          end else begin
            beat_result.errors = beat_result.errors + 1'b1;
            if (next_run != '0 && err == next_value) begin
              next_run = next_run + 1'b1;
            end else begin
              next_run   = VOTE_W'(1);
              next_value = err;
            end
            if (next_run >= beat_vote) begin
              next_slip = next_slip + err;
              next_run = '0;
              beat_result.slips = beat_result.slips + 1'b1;
            end
          end
        end else begin
          beat_result.dense = 1'b1;
        end
        next_index = next_index + 1'b1;
      end
      beat_result.slip[lane] = next_slip;
    end
    beat_result.pilots = compared;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_vote <= CFG_RESET.vote;
      copy_pilot_seq <= CFG_RESET.pilot_seq;
      state_slip <= '0;
      state_run <= '0;
      state_value <= '0;
      state_seen <= 1'b0;
      state_index <= '0;
    end else if (valid_pipe[3]) begin
      copy_vote <= beat_vote;
      copy_pilot_seq <= beat_pilot_seq;
      state_slip <= next_slip;
      state_run <= next_run;
      state_value <= next_value;
      state_seen <= beat_compares;
      if (beat_compares) begin
        state_index <= next_index;
      end
    end
  end

  result_t result_s49;
  result_t result_s50;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      result_s49 <= beat_result;
    end
    if (valid_pipe[4]) begin
      result_s50 <= result_s49;
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n && valid_pipe[STAGES]) begin
      assert (dut_slip == result_s50.slip);
      assert (dut_slips == result_s50.slips);
      assert (dut_pilots == result_s50.pilots);
      assert (dut_errors == result_s50.errors);
      assert (dut_dense == result_s50.dense);
    end
  end

  // Induction lemmas: the scan's state against the serial state, which moves
  // one cycle earlier for the index and one cycle later for the vote state
  quad_t before_slip;
  logic [VOTE_W-1:0] before_run;
  quad_t before_value;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      before_slip  <= state_slip;
      before_run   <= state_run;
      before_value <= state_value;
    end
  end

  quad_t lemma_slip;
  logic [VOTE_W-1:0] lemma_run;
  quad_t lemma_value;

  assign lemma_slip  = valid_pipe[4] ? before_slip : state_slip;
  assign lemma_run   = valid_pipe[4] ? before_run : state_run;
  assign lemma_value = valid_pipe[4] ? before_value : state_value;

  always_comb begin
    if (started && rst_n) begin
      assert (dut.valid_s46 == valid_pipe[1]);
      assert (dut.valid_s47 == valid_pipe[2]);
      assert (dut.valid_s48 == valid_pipe[3]);
      assert (dut.valid_s49 == valid_pipe[4]);
      assert (dut.mark_s46 == mark_pipe[1]);
      assert (dut.mark_s47 == mark_pipe[2]);
      assert (dut.mark_s48 == mark_pipe[3]);
      assert (mark_pipe[STAGES:1] == (mark_pipe[STAGES:1] & valid_pipe[STAGES:1]));
      assert (dut.frame_seen == (valid_pipe[3] ? beat_compares : state_seen));
      assert (dut.index_carry == ((valid_pipe[3] && beat_compares) ? next_index : state_index));
      assert (dut.sequence_s48 == beat_pilot_seq);
      assert (dut.vote_s49 == copy_vote);
      assert (copy_vote >= VOTE_W'(1) && copy_vote <= VOTE_W'(4));
      assert (lemma_run <= VOTE_W'(3));
      assert (dut.state.slip == lemma_slip);
      assert (dut.state.run_length == lemma_run[1:0]);
      if (lemma_run != '0) begin
        assert (dut.state.run_value == lemma_value + lemma_slip);
      end
      if (!state_seen) begin
        assert (state_slip == '0 && state_run == '0 && state_index == '0);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n && valid_pipe[STAGES]) begin
      cover (result_s50.slips == TALLY_W'(2));
    end
  end

endmodule
