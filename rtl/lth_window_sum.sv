// Centered sliding-window sum over a stream of beats. We keep the running sum
// C of the stream in modular SUM_W-bit arithmetic: a carry-save prefix inside
// the beat is resolved once, together with the base carried over from the last
// beat. The window of a symbol is then C(centre + h) - C(centre - h - 1), read
// out of the C vectors of the last three beats by two log shifters, so the
// window of beat k-1 leaves once beat k has arrived.
module lth_window_sum #(
    parameter int LANES  = 128,
    parameter int TERM_W = 18,
    parameter int SUM_W  = 26,
    parameter int HALF_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,  // beat k
    input logic signed [LANES-1:0][TERM_W-1:0] in_term,  // lane 0 earliest
    /* verilator lint_off UNUSEDSIGNAL */  // h never exceeds LANES-1, so its upper bits stay zero
    input logic [HALF_W-1:0] in_half,  // h of beat k, 0 to LANES-1
    /* verilator lint_on UNUSEDSIGNAL */
    output logic out_valid,  // window of beat k-1, 4 cycles after beat k
    output logic signed [LANES-1:0][SUM_W-1:0] out_sum
);

  localparam int LATENCY = 4;
  localparam int LEVELS = $clog2(LANES);
  localparam int SPLIT = (LEVELS + 1) / 2;
  localparam int SHIFT_W = LEVELS;
  localparam logic [SHIFT_W-1:0] LAST_LANE = SHIFT_W'(LANES - 1);

  typedef logic [SUM_W-1:0] word_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } redundant_t;

  // Adds two carry-save values with two rows of full adders
  function automatic redundant_t add_redundant(redundant_t a, redundant_t b);
    word_t partial_sum;
    word_t partial_carry;
    redundant_t result;

    partial_sum = a.sum ^ a.carry ^ b.sum;
    partial_carry = ((a.sum & a.carry) | (a.sum & b.sum) | (a.carry & b.sum)) << 1;
    result.sum = partial_sum ^ partial_carry ^ b.carry;
    result.carry = ((partial_sum & partial_carry) | (partial_sum & b.carry) |
                    (partial_carry & b.carry)) << 1;
    return result;
  endfunction

  typedef redundant_t [LANES-1:0] beat_t;

  // Sklansky prefix levels first to last-1 on carry-save values
  function automatic beat_t prefix_levels(beat_t value, int first, int last);
    beat_t result;

    result = value;
    for (int level = first; level < last; level++) begin
      for (int i = 0; i < LANES; i++) begin
        if (i[level]) begin
          result[i] = add_redundant(result[i], result[(i&~((2<<level)-1))+(1<<level)-1]);
        end
      end
    end
    return result;
  endfunction

  logic [LATENCY-2:0] valid_q;
  logic release_q;

  beat_t start;
  beat_t early;
  beat_t late;
  beat_t prefix_q1;
  beat_t prefix_q2;
  word_t cumulative[LANES];
  word_t cumulative_q3[LANES];
  logic [SHIFT_W-1:0] half_q1;
  logic [SHIFT_W-1:0] half_q2;
  logic [SHIFT_W-1:0] half_q3;

  word_t base;
  word_t behind_q[LANES];
  word_t behind_twice_q[LANES];
  logic [SHIFT_W-1:0] upper_shift_q;
  logic [SHIFT_W-1:0] lower_shift_q;
  logic primed;

  word_t upper[LANES];
  word_t lower[LANES];

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      release_q <= 1'b0;
    end else begin
      valid_q   <= {valid_q[LATENCY-3:0], in_valid};
      release_q <= valid_q[LATENCY-2] & primed;
    end
  end

  // In-beat prefix, first levels
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      start[i].sum   = SUM_W'($signed(in_term[i]));
      start[i].carry = '0;
    end
  end

  assign early = prefix_levels(start, 0, SPLIT);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prefix_q1 <= early;
      half_q1   <= SHIFT_W'(in_half);
    end
  end

  // In-beat prefix, remaining levels
  assign late = prefix_levels(prefix_q1, SPLIT, LEVELS);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      prefix_q2 <= late;
      half_q2   <= half_q1;
    end
  end

  // Resolving add with the running base
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      cumulative[i] = base + prefix_q2[i].sum + prefix_q2[i].carry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
    end else if (valid_q[1]) begin
      base <= cumulative[LANES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      cumulative_q3 <= cumulative;
      half_q3       <= half_q2;
    end
  end

  // Look-behind vectors of beats k-1 and k-2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed         <= 1'b0;
      behind_q       <= '{default: '0};
      behind_twice_q <= '{default: '0};
      upper_shift_q  <= '0;
      lower_shift_q  <= '0;
    end else if (valid_q[2]) begin
      primed         <= 1'b1;
      behind_q       <= cumulative_q3;
      behind_twice_q <= behind_q;
      upper_shift_q  <= half_q3;
      lower_shift_q  <= LAST_LANE - half_q3;
    end
  end

  // Window ends through the log shifters
  always_comb begin
    word_t upper_stage[2*LANES];
    word_t lower_stage[2*LANES];

    for (int j = 0; j < LANES; j++) begin
      upper_stage[j] = behind_q[j];
      upper_stage[LANES+j] = cumulative_q3[j];
      lower_stage[j] = behind_twice_q[j];
      lower_stage[LANES+j] = behind_q[j];
    end
    for (int b = 0; b < SHIFT_W; b++) begin
      for (int j = 0; j < 2 * LANES; j++) begin
        if (upper_shift_q[b]) begin
          upper_stage[j] = (j + (1 << b) < 2 * LANES) ? upper_stage[j+(1<<b)] : '0;
        end
        if (lower_shift_q[b]) begin
          lower_stage[j] = (j + (1 << b) < 2 * LANES) ? lower_stage[j+(1<<b)] : '0;
        end
      end
    end
    for (int i = 0; i < LANES; i++) begin
      upper[i] = upper_stage[i];
      lower[i] = lower_stage[i];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int i = 0; i < LANES; i++) begin
        out_sum[i] <= upper[i] - lower[i];
      end
    end
  end

  assign out_valid = release_q;

endmodule
