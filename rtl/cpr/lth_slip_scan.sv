// Pilot vote of one polarization. A two-cycle prefix count ranks the pilots of
// a beat, and the first eight are turned into quadrant offsets (pilot quadrant
// minus its PILOT_SEQ entry) in parallel. The vote over those offsets is then
// resolved at once for all sixteen incoming (s, run length) pairs, so the state
// register only selects one result and a new beat can follow every cycle.
module lth_slip_scan
  import lth_pkg::*;
#(
    parameter  int LANES   = 128,
    localparam int TALLY_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [VOTE_W-1:0] cfg_vote,
    input logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] cfg_pilot_seq,
    input logic in_valid_s45,
    input logic in_mark_s45,
    input logic in_frame_start_s45,
    input logic [LANES-1:0] in_pilot_s45,
    input logic [LANES-1:0] in_pilot_s48,
    input logic [LANES-1:0][QUAD_W-1:0] in_quad_s48,
    output logic [LANES-1:0][QUAD_W-1:0] out_slip_s50,
    output logic [TALLY_W-1:0] out_slips_s50,
    output logic [TALLY_W-1:0] out_pilots_s50,
    output logic [TALLY_W-1:0] out_errors_s50,
    output logic out_dense_s50
);

  localparam int LEVELS = $clog2(LANES);
  localparam int LEVELS_EARLY = (LEVELS + 1) / 2;
  localparam int LEVELS_LATE = LEVELS - LEVELS_EARLY;
  localparam int COUNT_W = ($clog2(LANES + 1) > TALLY_W) ? $clog2(LANES + 1) : TALLY_W;
  localparam int RANK_W = TALLY_W;
  localparam int INDEX_W = $clog2(PILOT_SEQ_LEN);
  localparam int RUN_W = 2;
  localparam int STEPS = PILOTS_PER_BEAT;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [QUAD_W-1:0] quad_t;

  typedef struct packed {
    quad_t slip;
    logic [RUN_W-1:0] run_length;
    quad_t run_value;
  } vote_state_t;

  typedef struct packed {
    vote_state_t state;
    quad_t [STEPS-1:0] slip_after;
    logic [TALLY_W-1:0] slips;
    logic [TALLY_W-1:0] errors;
  } vote_result_t;

  // Valid and mark pipeline
  logic valid_s46;
  logic valid_s47;
  logic valid_s48;
  logic valid_s49;
  logic mark_s46;
  logic mark_s47;
  logic mark_s48;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s46 <= 1'b0;
      valid_s47 <= 1'b0;
      valid_s48 <= 1'b0;
      valid_s49 <= 1'b0;
      mark_s46  <= 1'b0;
      mark_s47  <= 1'b0;
      mark_s48  <= 1'b0;
    end else begin
      valid_s46 <= in_valid_s45;
      valid_s47 <= valid_s46;
      valid_s48 <= valid_s47;
      valid_s49 <= valid_s48;
      mark_s46  <= in_valid_s45 & in_mark_s45;
      mark_s47  <= valid_s46 & mark_s46;
      mark_s48  <= valid_s47 & mark_s47;
    end
  end

  // Pilot prefix count, first levels
  count_t [LEVELS_EARLY:0][LANES-1:0] early_count;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_early_init
    assign early_count[0][lane] = count_t'(in_pilot_s45[lane]);
  end

  for (genvar level = 0; level < LEVELS_EARLY; level++) begin : g_early_level
    localparam int DISTANCE = 1 << level;
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (lane >= DISTANCE) begin : g_add
        assign early_count[level+1][lane] = early_count[level][lane]
            + early_count[level][lane-DISTANCE];
      end else begin : g_pass
        assign early_count[level+1][lane] = early_count[level][lane];
      end
    end
  end

  count_t [LANES-1:0] partial_s46;
  logic frame_start_s46;

  always_ff @(posedge clk) begin
    if (in_valid_s45) begin
      partial_s46 <= early_count[LEVELS_EARLY];
      frame_start_s46 <= in_frame_start_s45;
    end
  end

  // Pilot prefix count, last levels
  count_t [LEVELS_LATE:0][LANES-1:0] late_count;

  assign late_count[0] = partial_s46;

  for (genvar level = 0; level < LEVELS_LATE; level++) begin : g_late_level
    localparam int DISTANCE = 1 << (level + LEVELS_EARLY);
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (lane >= DISTANCE) begin : g_add
        assign late_count[level+1][lane] = late_count[level][lane]
            + late_count[level][lane-DISTANCE];
      end else begin : g_pass
        assign late_count[level+1][lane] = late_count[level][lane];
      end
    end
  end

  rank_t [LANES-1:0] rank_s47;
  count_t total_s47;
  logic frame_start_s47;

  always_ff @(posedge clk) begin
    if (valid_s46) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (late_count[LEVELS_LATE][lane] > count_t'(PILOTS_PER_BEAT)) begin
          rank_s47[lane] <= rank_t'(PILOTS_PER_BEAT + 1);
        end else begin
          rank_s47[lane] <= rank_t'(late_count[LEVELS_LATE][lane]);
        end
      end
      total_s47 <= late_count[LEVELS_LATE][LANES-1];
      frame_start_s47 <= frame_start_s46;
    end
  end

  // Pilot index and frame gate
  logic   frame_seen;
  index_t index_carry;
  logic   compare_s47;
  index_t index_start_s47;

  assign compare_s47 = frame_seen | frame_start_s47;
  assign index_start_s47 = frame_start_s47 ? '0 : index_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_seen  <= 1'b0;
      index_carry <= '0;
    end else if (valid_s47) begin
      if (frame_start_s47) begin
        frame_seen <= 1'b1;
      end
      if (compare_s47) begin
        index_carry <= index_start_s47 + index_t'(total_s47);
      end
    end
  end

  // Stage register 48
  rank_t [LANES-1:0] rank_s48;
  rank_t count_s48;
  logic dense_s48;
  index_t index_s48;
  quad_t [PILOT_SEQ_LEN-1:0] sequence_s48;

  always_ff @(posedge clk) begin
    if (valid_s47) begin
      rank_s48  <= rank_s47;
      index_s48 <= index_start_s47;
      dense_s48 <= compare_s47 && (total_s47 > count_t'(PILOTS_PER_BEAT));
      if (!compare_s47) begin
        count_s48 <= '0;
      end else if (total_s47 >= count_t'(PILOTS_PER_BEAT)) begin
        count_s48 <= rank_t'(PILOTS_PER_BEAT);
      end else begin
        count_s48 <= rank_t'(total_s47);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_s48 <= CFG_RESET.pilot_seq;
    end else if (valid_s47 && mark_s47) begin
      sequence_s48 <= cfg_pilot_seq;
    end
  end

  // Quadrant offsets of the first eight pilots
  quad_t [STEPS-1:0] offset_s48;

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      quad_t  found;
      index_t entry;
      found = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_pilot_s48[lane] && rank_s48[lane] == rank_t'(step + 1)) begin
          found = found | in_quad_s48[lane];
        end
      end
      entry = index_s48 + index_t'(step);
      offset_s48[step] = found - sequence_s48[entry];
    end
  end

  // Stage register 49
  quad_t [STEPS-1:0] offset_s49;
  rank_t [LANES-1:0] rank_s49;
  rank_t count_s49;
  logic dense_s49;
  logic [VOTE_W-1:0] vote_s49;

  always_ff @(posedge clk) begin
    if (valid_s48) begin
      offset_s49 <= offset_s48;
      rank_s49   <= rank_s48;
      count_s49  <= count_s48;
      dense_s49  <= dense_s48;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_s49 <= CFG_RESET.vote;
    end else if (valid_s48 && mark_s48) begin
      vote_s49 <= cfg_vote;
    end
  end

  // Vote for every incoming state
  // The run of the incoming state only matters while it continues with the
  // first offset, so we start each candidate with run value offset[0] and a
  // run length of 0 to 3, and fold the real run into that length below.
  vote_result_t [3:0][3:0] candidate;

  always_comb begin
    for (int start_slip = 0; start_slip < 4; start_slip++) begin
      for (int start_run = 0; start_run < 4; start_run++) begin
        quad_t slip;
        quad_t value;
        logic [VOTE_W-1:0] run;
        vote_result_t result;

        slip = quad_t'(start_slip);
        run = VOTE_W'(unsigned'(start_run));
        value = offset_s49[0];
        result = '0;
        for (int step = 0; step < STEPS; step++) begin
          if (rank_t'(step) < count_s49 && offset_s49[step] == slip) begin
            run = '0;
          end else if (rank_t'(step) < count_s49) begin
            result.errors = result.errors + 1'b1;
            if (run != '0 && offset_s49[step] == value) begin
              run = run + 1'b1;
            end else begin
              run   = VOTE_W'(1);
              value = offset_s49[step];
            end
            if (run >= vote_s49) begin
              slip = offset_s49[step];
              run = '0;
              result.slips = result.slips + 1'b1;
            end
          end
          result.slip_after[step] = slip;
        end
        result.state = '{slip: slip, run_length: run[RUN_W-1:0], run_value: value};
        candidate[start_slip][start_run] = result;
      end
    end
  end

  // Vote state
  vote_state_t state;
  logic [RUN_W-1:0] bonus;
  vote_result_t chosen;

  assign bonus  = (state.run_value == offset_s49[0]) ? state.run_length : '0;
  assign chosen = candidate[state.slip][bonus];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
    end else if (valid_s49 && count_s49 != '0) begin
      state <= chosen.state;
    end
  end

  // Stage register 50
  // Lanes past the eighth pilot hold rank 9 and take the final s, as the last
  // compared pilot does.
  quad_t [STEPS+1:0] lane_slip_s50;
  rank_t [LANES-1:0] rank_s50;

  always_ff @(posedge clk) begin
    if (valid_s49) begin
      lane_slip_s50[0] <= state.slip;
      for (int step = 0; step < STEPS; step++) begin
        lane_slip_s50[step+1] <= chosen.slip_after[step];
      end
      lane_slip_s50[STEPS+1] <= chosen.slip_after[STEPS-1];
      rank_s50 <= rank_s49;
      out_slips_s50 <= chosen.slips;
      out_errors_s50 <= chosen.errors;
      out_pilots_s50 <= count_s49;
      out_dense_s50 <= dense_s49;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_slip
    assign out_slip_s50[lane] = lane_slip_s50[rank_s50[lane]];
  end

endmodule
