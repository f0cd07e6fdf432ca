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
  localparam int STAGES = 5;

  typedef logic [QUAD_W-1:0] quad_t;

  // Serial vote, whose beat pipeline also paces the pilots to the scan
  logic [STAGES:1] valid_pipe;
  logic [3:1] mark_pipe;
  logic [3:1][LANES-1:0] pilot_pipe;
  logic serial_valid_s50;
  quad_t [LANES-1:0] serial_slip_s50;
  logic [TALLY_W-1:0] serial_slips_s50;
  logic [TALLY_W-1:0] serial_pilots_s50;
  logic [TALLY_W-1:0] serial_errors_s50;
  logic serial_dense_s50;

  lth_slip_vote_serial #(
      .LANES(LANES)
  ) serial (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_vote(vote),
      .cfg_pilot_seq(pilot_seq),
      .in_valid_s45(valid),
      .in_mark_s45(mark),
      .in_frame_start_s45(frame_start),
      .in_pilot_s48(pilot_pipe[3]),
      .in_quad_s48(quad),
      .out_valid_s50(serial_valid_s50),
      .out_slip_s50(serial_slip_s50),
      .out_slips_s50(serial_slips_s50),
      .out_pilots_s50(serial_pilots_s50),
      .out_errors_s50(serial_errors_s50),
      .out_dense_s50(serial_dense_s50)
  );

  assign valid_pipe = serial.beat_valid;
  assign mark_pipe  = serial.beat_mark;

  always_ff @(posedge clk) begin
    if (valid) begin
      pilot_pipe[1] <= pilot;
    end
    for (int stage = 2; stage <= 3; stage++) begin
      if (valid_pipe[stage-1]) begin
        pilot_pipe[stage] <= pilot_pipe[stage-1];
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

  // Properties
  always_comb begin
    if (started && rst_n && serial_valid_s50) begin
      assert (dut_slip == serial_slip_s50);
      assert (dut_slips == serial_slips_s50);
      assert (dut_pilots == serial_pilots_s50);
      assert (dut_errors == serial_errors_s50);
      assert (dut_dense == serial_dense_s50);
    end
  end

  // Induction lemmas: the scan's state against the serial state, which moves
  // one cycle earlier for the index and one cycle later for the vote state
  quad_t before_slip;
  logic [VOTE_W-1:0] before_run;
  quad_t before_value;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      before_slip  <= serial.serial_slip;
      before_run   <= serial.serial_run;
      before_value <= serial.serial_value;
    end
  end

  quad_t lemma_slip;
  logic [VOTE_W-1:0] lemma_run;
  quad_t lemma_value;

  assign lemma_slip  = valid_pipe[4] ? before_slip : serial.serial_slip;
  assign lemma_run   = valid_pipe[4] ? before_run : serial.serial_run;
  assign lemma_value = valid_pipe[4] ? before_value : serial.serial_value;

  always_comb begin
    if (started && rst_n) begin
      assert (dut.valid_s46 == valid_pipe[1]);
      assert (dut.valid_s47 == valid_pipe[2]);
      assert (dut.valid_s48 == valid_pipe[3]);
      assert (dut.valid_s49 == valid_pipe[4]);
      assert (dut.mark_s46 == mark_pipe[1]);
      assert (dut.mark_s47 == mark_pipe[2]);
      assert (dut.mark_s48 == mark_pipe[3]);
      assert (mark_pipe == (mark_pipe & valid_pipe[3:1]));
      assert (dut.frame_seen == (valid_pipe[3] ? serial.beat_compares : serial.serial_seen));
      assert (dut.index_carry == ((valid_pipe[3] && serial.beat_compares) ? serial.next_index : serial.serial_index));
      assert (dut.sequence_s48 == serial.beat_pilot_seq);
      assert (dut.vote_s49 == serial.copy_vote);
      assert (serial.copy_vote >= VOTE_W'(1) && serial.copy_vote <= VOTE_W'(4));
      assert (lemma_run <= VOTE_W'(3));
      assert (dut.state.slip == lemma_slip);
      assert (dut.state.run_length == lemma_run[1:0]);
      if (lemma_run != '0) begin
        assert (dut.state.run_value == lemma_value + lemma_slip);
      end
      if (!serial.serial_seen) begin
        assert (serial.serial_slip == '0 && serial.serial_run == '0 && serial.serial_index == '0);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n && serial_valid_s50) begin
      cover (serial_slips_s50 == TALLY_W'(2));
    end
  end

endmodule
