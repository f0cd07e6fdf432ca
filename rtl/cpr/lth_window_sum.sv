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
  localparam int SHIFT_W = LEVELS;
  localparam logic [SHIFT_W-1:0] LAST_LANE = SHIFT_W'(LANES - 1);
  localparam int POSITIONS = 2 * LANES;

  // Lane groups of 16 share one copy of every wide control signal
  localparam int GROUP_LEVELS = (LEVELS < 4) ? LEVELS : 4;
  localparam int GROUP_LANES = 1 << GROUP_LEVELS;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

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

  // Shifter positions still needed after the mux of a level, and the copies of
  // its select that cover them
  function automatic int select_copies(int level);
    int needed;

    needed = LANES + (1 << SHIFT_W) - (2 << level);
    if (needed > POSITIONS) begin
      needed = POSITIONS;
    end
    return (needed + GROUP_LANES - 1) / GROUP_LANES;
  endfunction

  typedef int select_table_t[SHIFT_W+1];

  // First select copy of every level, and the total past the last level
  function automatic select_table_t select_table();
    select_table_t first;

    first[0] = 0;
    for (int b = 0; b < SHIFT_W; b++) begin
      first[b+1] = first[b] + select_copies(b);
    end
    return first;
  endfunction

  localparam select_table_t SELECT_FIRST = select_table();
  localparam int SELECTS = SELECT_FIRST[SHIFT_W];

  // Positions past the last copy of a level only feed pruned logic
  function automatic int select_copy(int level, int position);
    int group;

    group = position / GROUP_LANES;
    if (group >= select_copies(level)) begin
      group = select_copies(level) - 1;
    end
    return SELECT_FIRST[level] + group;
  endfunction

  logic [GROUPS-1:0][LATENCY-2:0] valid_q;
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
  logic [SHIFT_W-1:0] lower_shift;

  word_t [GROUPS-1:0] base_q;
  word_t behind_q[LANES];
  word_t behind_twice_q[LANES];
  logic [SELECTS-1:0] upper_select_q;
  logic [SELECTS-1:0] lower_select_q;
  logic primed;

  word_t upper[LANES];
  word_t lower[LANES];

  // Valid pipeline, one copy per lane group
  // We mark every register copy keep, because synthesis would otherwise merge
  // flops with equal inputs and bring the wide fan-out back.
  for (genvar g = 0; g < GROUPS; g++) begin : g_valid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[g] <= '0;
      end else begin
        valid_q[g] <= {valid_q[g][LATENCY-3:0], in_valid};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= valid_q[0][LATENCY-2] & primed;
    end
  end

  // In-beat prefix inside each lane group
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      start[i].sum   = SUM_W'($signed(in_term[i]));
      start[i].carry = '0;
    end
  end

  assign early = prefix_levels(start, 0, GROUP_LEVELS);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prefix_q1 <= early;
      half_q1   <= SHIFT_W'(in_half);
    end
  end

  // Group offsets
  // The upper Sklansky levels would fan one lane out to up to 64 lanes. We
  // take a prefix over the group totals instead, which fans out to 16 lanes.
  if (GROUPS > 1) begin : g_offset
    redundant_t group_prefix[GROUPS];

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        group_prefix[g] = prefix_q1[((g+1)*GROUP_LANES>LANES)?LANES-1 : (g+1)*GROUP_LANES-1];
      end
      for (int level = 0; level < $clog2(GROUPS); level++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (g[level]) begin
            group_prefix[g] =
                add_redundant(group_prefix[g], group_prefix[(g&~((2<<level)-1))+(1<<level)-1]);
          end
        end
      end
    end

    always_comb begin
      for (int i = 0; i < LANES; i++) begin
        if (i < GROUP_LANES) begin
          late[i] = prefix_q1[i];
        end else begin
          late[i] = add_redundant(prefix_q1[i], group_prefix[i/GROUP_LANES-1]);
        end
      end
    end
  end else begin : g_single_group
    assign late = prefix_q1;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (valid_q[i/GROUP_LANES][0]) begin
        prefix_q2[i] <= late[i];
      end
    end
    if (valid_q[0][0]) begin
      half_q2 <= half_q1;
    end
  end

  // Resolving add with the running base
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      cumulative[i] = base_q[i/GROUP_LANES] + prefix_q2[i].sum + prefix_q2[i].carry;
    end
  end

  // Running base, one copy per lane group
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (valid_q[g][1]) begin
          base_q[g] <= cumulative[LANES-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (valid_q[i/GROUP_LANES][1]) begin
        cumulative_q3[i] <= cumulative[i];
      end
    end
    if (valid_q[0][1]) begin
      half_q3 <= half_q2;
    end
  end

  // Look-behind vectors of beats k-1 and k-2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed         <= 1'b0;
      behind_q       <= '{default: '0};
      behind_twice_q <= '{default: '0};
    end else begin
      if (valid_q[0][2]) begin
        primed <= 1'b1;
      end
      for (int i = 0; i < LANES; i++) begin
        if (valid_q[i/GROUP_LANES][2]) begin
          behind_q[i]       <= cumulative_q3[i];
          behind_twice_q[i] <= behind_q[i];
        end
      end
    end
  end

  // Shifter selects, one copy per group of positions
  assign lower_shift = LAST_LANE - half_q3;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_select_q <= '0;
      lower_select_q <= '0;
    end else begin
      for (int b = 0; b < SHIFT_W; b++) begin
        for (int q = 0; q < select_copies(b); q++) begin
          if (valid_q[q%GROUPS][2]) begin
            upper_select_q[SELECT_FIRST[b]+q] <= half_q3[b];
            lower_select_q[SELECT_FIRST[b]+q] <= lower_shift[b];
          end
        end
      end
    end
  end

  // Window ends through the log shifters
  always_comb begin
    word_t upper_stage[POSITIONS];
    word_t lower_stage[POSITIONS];

    for (int j = 0; j < LANES; j++) begin
      upper_stage[j] = behind_q[j];
      upper_stage[LANES+j] = cumulative_q3[j];
      lower_stage[j] = behind_twice_q[j];
      lower_stage[LANES+j] = behind_q[j];
    end
    for (int b = 0; b < SHIFT_W; b++) begin
      for (int j = 0; j < POSITIONS; j++) begin
        if (upper_select_q[select_copy(b, j)]) begin
          upper_stage[j] = (j + (1 << b) < POSITIONS) ? upper_stage[j+(1<<b)] : '0;
        end
        if (lower_select_q[select_copy(b, j)]) begin
          lower_stage[j] = (j + (1 << b) < POSITIONS) ? lower_stage[j+(1<<b)] : '0;
        end
      end
    end
    for (int i = 0; i < LANES; i++) begin
      upper[i] = upper_stage[i];
      lower[i] = lower_stage[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (valid_q[i/GROUP_LANES][2]) begin
        out_sum[i] <= upper[i] - lower[i];
      end
    end
  end

  assign out_valid = release_q;

endmodule
