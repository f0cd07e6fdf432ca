// Serial pilot vote of one polarization, the reference for lth_slip_scan
module lth_slip_vote_serial
  import lth_pkg::*;
#(
    parameter int LANES = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [VOTE_W-1:0] cfg_vote,
    input logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] cfg_pilot_seq,
    input logic in_valid_s45,
    input logic in_mark_s45,
    input logic in_frame_start_s45,
    input logic [LANES-1:0] in_pilot_s48,
    input logic [LANES-1:0][QUAD_W-1:0] in_quad_s48,
    output logic out_valid_s50,
    output logic [LANES-1:0][QUAD_W-1:0] out_slip_s50,
    output logic [3:0] out_slips_s50,
    output logic [3:0] out_pilots_s50,
    output logic [3:0] out_errors_s50,
    output logic out_dense_s50
);

  localparam int TALLY_W = 4;
  localparam int INDEX_W = $clog2(PILOT_SEQ_LEN);

  typedef logic [QUAD_W-1:0] quad_t;

  typedef struct packed {
    quad_t [LANES-1:0] slip;
    logic [TALLY_W-1:0] slips;
    logic [TALLY_W-1:0] pilots;
    logic [TALLY_W-1:0] errors;
    logic dense;
  } result_t;

  // Beat pipeline beside the scan
  logic [5:1] beat_valid;
  logic [3:1] beat_mark;
  logic [3:1] beat_frame_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= '0;
      beat_mark  <= '0;
    end else begin
      beat_valid <= {beat_valid[4:1], in_valid_s45};
      beat_mark  <= {beat_mark[2:1], in_valid_s45 & in_mark_s45};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_s45) begin
      beat_frame_start[1] <= in_frame_start_s45;
    end
    if (beat_valid[1]) begin
      beat_frame_start[2] <= beat_frame_start[1];
    end
    if (beat_valid[2]) begin
      beat_frame_start[3] <= beat_frame_start[2];
    end
  end

  // Serial vote of the specification, one beat at a time at cycle 48, with the
  // configuration copied at the marked beat
  logic [VOTE_W-1:0] copy_vote;
  logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] copy_pilot_seq;
  quad_t serial_slip;
  logic [VOTE_W-1:0] serial_run;
  quad_t serial_value;
  logic serial_seen;
  logic [INDEX_W-1:0] serial_index;

  logic [VOTE_W-1:0] beat_vote;
  logic [PILOT_SEQ_LEN-1:0][QUAD_W-1:0] beat_pilot_seq;
  logic beat_compares;
  result_t beat_result;
  quad_t next_slip;
  logic [VOTE_W-1:0] next_run;
  quad_t next_value;
  logic [INDEX_W-1:0] next_index;

  always_comb begin
    logic [TALLY_W-1:0] compared;
    quad_t err;

    beat_vote = beat_mark[3] ? cfg_vote : copy_vote;
    beat_pilot_seq = beat_mark[3] ? cfg_pilot_seq : copy_pilot_seq;
    beat_compares = serial_seen || beat_frame_start[3];
    next_slip = serial_slip;
    next_run = serial_run;
    next_value = serial_value;
    next_index = beat_frame_start[3] ? '0 : serial_index;
    beat_result = '0;
    compared = '0;
    err = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_compares && in_pilot_s48[lane]) begin
        if (compared < TALLY_W'(PILOTS_PER_BEAT)) begin
          compared = compared + 1'b1;
          err = in_quad_s48[lane] - next_slip - beat_pilot_seq[next_index];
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
      serial_slip <= '0;
      serial_run <= '0;
      serial_value <= '0;
      serial_seen <= 1'b0;
      serial_index <= '0;
    end else if (beat_valid[3]) begin
      copy_vote <= beat_vote;
      copy_pilot_seq <= beat_pilot_seq;
      serial_slip <= next_slip;
      serial_run <= next_run;
      serial_value <= next_value;
      serial_seen <= beat_compares;
      if (beat_compares) begin
        serial_index <= next_index;
      end
    end
  end

  result_t result_s49;
  result_t result_s50;

  always_ff @(posedge clk) begin
    if (beat_valid[3]) begin
      result_s49 <= beat_result;
    end
    if (beat_valid[4]) begin
      result_s50 <= result_s49;
    end
  end

  assign out_valid_s50  = beat_valid[5];
  assign out_slip_s50   = result_s50.slip;
  assign out_slips_s50  = result_s50.slips;
  assign out_pilots_s50 = result_s50.pilots;
  assign out_errors_s50 = result_s50.errors;
  assign out_dense_s50  = result_s50.dense;

endmodule
