// Register file of Louth-CPR. Software writes the configuration shadows over
// APB4 and then requests a commit. We hand the commit to the first frame-start
// beat accepted while no earlier marked beat is still in the pipeline, and copy
// the shadows into the active copy at the end of that cycle. Status bits are
// sticky and write-one-to-clear, and the statistics of each polarization are
// added when the slip corrector presents a beat.
module lth_regs #(
    parameter int LANES = 128,
    parameter bit HAS_ML = 1'b1,
    parameter bit HAS_CROSS = 1'b1,
    parameter bit HAS_TRACKER = 1'b1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                    [               11:0] paddr,
    input  logic                                          psel,
    input  logic                                          penable,
    input  logic                                          pwrite,
    input  logic                    [               31:0] pwdata,
    input  logic                    [                3:0] pstrb,
    input  logic                    [                2:0] pprot,
    output logic                    [               31:0] prdata,
    output logic                                          pready,
    output logic                                          pslverr,
    input  logic                                          in_valid,
    input  logic                                          in_frame_start,
    output logic                                          regs_ingress_mark_s0,
    output lth_pkg::lth_cfg_t                             regs_all_cfg,
    input  logic                    [lth_pkg::FREQ_W-1:0] tracker_regs_freq_s2,
    input  logic                                          tracker_regs_lock_s2,
    input  logic                                          tracker_regs_sat_s2,
    input  logic                                          tracker_regs_unlock_s2,
    input  logic                                          slip_regs_valid_s52,
    input  logic                                          slip_regs_mark_s52,
    input  lth_pkg::lth_pol_stats_t [  lth_pkg::POLS-1:0] slip_regs_stats_s52,
    output logic                                          irq
);

  import lth_pkg::*;

  localparam int DATA_W = 32;
  localparam int WORD_W = 10;
  localparam int LANES_LOG2 = $clog2(LANES);

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_ID = 10'h000;
  localparam logic [WORD_W-1:0] WORD_BUILD = 10'h001;
  localparam logic [WORD_W-1:0] WORD_TIMING = 10'h002;
  localparam logic [WORD_W-1:0] WORD_CTRL = 10'h004;
  localparam logic [WORD_W-1:0] WORD_MODE = 10'h005;
  localparam logic [WORD_W-1:0] WORD_WINDOW = 10'h006;
  localparam logic [WORD_W-1:0] WORD_SLICER = 10'h007;
  localparam logic [WORD_W-1:0] WORD_LOOP = 10'h008;
  localparam logic [WORD_W-1:0] WORD_PRELOAD = 10'h009;
  localparam logic [WORD_W-1:0] WORD_LOCK_THR = 10'h00A;
  localparam logic [WORD_W-1:0] WORD_VOTE = 10'h00B;
  localparam logic [WORD_W-1:0] WORD_STATUS = 10'h00C;
  localparam logic [WORD_W-1:0] WORD_IRQ_MASK = 10'h00D;
  localparam logic [WORD_W-1:0] WORD_VAR_CTRL = 10'h00E;
  localparam logic [WORD_W-1:0] WORD_FREQ = 10'h010;

  // Fixed values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4C54_4843;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {16'(LANES), 13'd0, HAS_TRACKER, HAS_CROSS, HAS_ML};
  localparam logic [DATA_W-1:0] TIMING_VALUE = {16'd0, 8'(TRK_DELAY), 8'(LATENCY)};

  // Field limits
  localparam int N1_LIMIT = window_limit(LANES, N1_MAX);
  localparam int N2_LIMIT = window_limit(LANES, N2_MAX);
  localparam int N1_RESET = window_reset(LANES, N1_MAX, int'(CFG_RESET.n1));
  localparam int N2_RESET = window_reset(LANES, N2_MAX, int'(CFG_RESET.n2));
  localparam int KI_LOW = LANES_LOG2 + 3;
  localparam int KP_LOW = (LANES_LOG2 - 2 > 1) ? LANES_LOG2 - 2 : 1;
  localparam int SHIFT_HIGH = 24;
  localparam int SPACING_LOW = 16;
  localparam int VOTE_HIGH = 4;
  localparam int VAR_LOG2_W = 5;
  localparam int VAR_LOG2_HIGH = 20;
  localparam int VAR_BEATS_W = VAR_LOG2_HIGH + 1;
  localparam logic [VAR_LOG2_W-1:0] VAR_LOG2_RESET = 5'd10;

  // CTRL bits
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_PRELOAD = 1;
  localparam int CTRL_CLEAR_STATS = 8;

  logic [WORD_W-1:0] word;
  logic access;
  logic aligned;
  logic full_word;

  logic select_id;
  logic select_build;
  logic select_timing;
  logic select_ctrl;
  logic select_mode;
  logic select_window;
  logic select_slicer;
  logic select_loop;
  logic select_preload;
  logic select_lock_thr;
  logic select_vote;
  logic select_status;
  logic select_irq_mask;
  logic select_var_ctrl;
  logic select_freq;
  logic select_weight;
  logic select_pilot_seq;
  logic select_stats;
  logic mapped;
  logic read_only;

  logic mode_legal;
  logic window_legal;
  logic slicer_legal;
  logic loop_legal;
  logic vote_legal;
  logic var_ctrl_legal;
  logic value_legal;
  logic error;
  logic write_ok;

  logic write_ctrl;
  logic write_mode;
  logic write_window;
  logic write_slicer;
  logic write_loop;
  logic write_preload;
  logic write_lock_thr;
  logic write_vote;
  logic write_status;
  logic write_irq_mask;
  logic write_var_ctrl;
  logic write_weight;
  logic write_pilot_seq;

  logic [WEIGHT_IDX_W-1:0] weight_index;
  logic [$clog2(PILOT_SEQ_LEN)-1:0] pilot_index;
  logic stats_pol;
  logic [1:0] stats_item;

  lth_cfg_t shadow;
  lth_cfg_t active;
  logic commit_pending;
  logic commit_request;
  logic commit_take;
  logic mark_inside;
  logic mark_leaving;

  logic [STATUS_W-1:0] status;
  logic [STATUS_W-1:0] status_event;
  logic [STATUS_W-1:0] status_clear;
  logic [STATUS_W-1:0] irq_mask;
  logic [VAR_LOG2_W-1:0] var_log2;

  logic clear_stats;
  logic [VAR_BEATS_W-1:0] var_beats;
  logic [VAR_BEATS_W-1:0] var_beats_next;
  logic [VAR_BEATS_W-1:0] var_period;
  logic var_period_end;
  logic [POLS-1:0] stats_saturated;
  logic [POLS-1:0] stats_slip;
  logic [POLS-1:0] stats_dense;
  logic [POLS-1:0][DATA_W-1:0] slip_count;
  logic [POLS-1:0][DATA_W-1:0] pilot_count;
  logic [POLS-1:0][DATA_W-1:0] error_count;
  logic [POLS-1:0][DATA_W-1:0] var_value;

  logic [DATA_W-1:0] read_data;

  // Address decode
  assign word = paddr[11:2];
  assign access = psel & penable;
  assign aligned = paddr[1:0] == 2'b00;
  assign full_word = pstrb == 4'b1111;

  assign select_id = word == WORD_ID;
  assign select_build = word == WORD_BUILD;
  assign select_timing = word == WORD_TIMING;
  assign select_ctrl = word == WORD_CTRL;
  assign select_mode = word == WORD_MODE;
  assign select_window = word == WORD_WINDOW;
  assign select_slicer = word == WORD_SLICER;
  assign select_loop = HAS_TRACKER & (word == WORD_LOOP);
  assign select_preload = HAS_TRACKER & (word == WORD_PRELOAD);
  assign select_lock_thr = HAS_TRACKER & (word == WORD_LOCK_THR);
  assign select_vote = word == WORD_VOTE;
  assign select_status = word == WORD_STATUS;
  assign select_irq_mask = word == WORD_IRQ_MASK;
  assign select_var_ctrl = word == WORD_VAR_CTRL;
  assign select_freq = HAS_TRACKER & (word == WORD_FREQ);
  assign select_weight = word[9:5] == 5'b00001;
  assign select_pilot_seq = word[9:6] == 4'b0001;
  assign select_stats = (word[9:4] == 6'b001000) & ~word[2];

  assign weight_index = word[4:0];
  assign pilot_index = word[5:0];
  assign stats_pol = word[3];
  assign stats_item = word[1:0];

  assign mapped = select_id | select_build | select_timing | select_ctrl | select_mode |
      select_window | select_slicer | select_loop | select_preload | select_lock_thr |
      select_vote | select_status | select_irq_mask | select_var_ctrl | select_freq |
      select_weight | select_pilot_seq | select_stats;
  assign read_only = select_id | select_build | select_timing | select_freq | select_stats;

  // Field legality
  assign mode_legal = (HAS_CROSS | ~pwdata[0]) & (HAS_TRACKER | ~pwdata[8]);
  /* verilator lint_off CMPCONST */  // at large LANES the limits equal the field maxima
  assign window_legal = pwdata[0] & (pwdata[7:0] <= 8'(N1_LIMIT)) &
      (~HAS_ML | (pwdata[16] & (pwdata[21:16] <= 6'(N2_LIMIT))));
  /* verilator lint_on CMPCONST */
  assign slicer_legal = pwdata[13:0] >= 14'(SPACING_LOW);
  assign loop_legal = (pwdata[4:0] >= 5'(KI_LOW)) & (pwdata[4:0] <= 5'(SHIFT_HIGH)) &
      ((pwdata[12:8] == 5'd0) |
       ((pwdata[12:8] >= 5'(KP_LOW)) & (pwdata[12:8] <= 5'(SHIFT_HIGH))));
  assign vote_legal = (pwdata[2:0] != 3'd0) & (pwdata[2:0] <= 3'(VOTE_HIGH));
  assign var_ctrl_legal = pwdata[4:0] <= 5'(VAR_LOG2_HIGH);

  assign value_legal = ~(select_mode & ~mode_legal) & ~(select_window & ~window_legal) &
      ~(select_slicer & ~slicer_legal) & ~(select_loop & ~loop_legal) &
      ~(select_vote & ~vote_legal) & ~(select_var_ctrl & ~var_ctrl_legal);

  // Error response
  assign error = ~aligned | ~mapped | (pwrite & (~full_word | read_only | ~value_legal));
  assign write_ok = access & pwrite & ~error;

  assign write_ctrl = write_ok & select_ctrl;
  assign write_mode = write_ok & select_mode;
  assign write_window = write_ok & select_window;
  assign write_slicer = write_ok & select_slicer;
  assign write_loop = write_ok & select_loop;
  assign write_preload = write_ok & select_preload;
  assign write_lock_thr = write_ok & select_lock_thr;
  assign write_vote = write_ok & select_vote;
  assign write_status = write_ok & select_status;
  assign write_irq_mask = write_ok & select_irq_mask;
  assign write_var_ctrl = write_ok & select_var_ctrl;
  assign write_weight = write_ok & select_weight;
  assign write_pilot_seq = write_ok & select_pilot_seq;

  // Commit handshake
  assign commit_request = write_ctrl & pwdata[CTRL_COMMIT];
  assign commit_take = in_valid & in_frame_start & commit_pending & ~mark_inside;
  assign mark_leaving = slip_regs_valid_s52 & slip_regs_mark_s52;
  assign regs_ingress_mark_s0 = commit_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
    end else if (commit_request | commit_take) begin
      commit_pending <= commit_request;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_inside <= 1'b0;
    end else if (commit_take | mark_leaving) begin
      mark_inside <= commit_take;
    end
  end

  // Shadow copy
  // Writes sit after the commit clear, so a CTRL.PRELOAD written in the commit
  // cycle survives for the next commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow    <= CFG_RESET;
      shadow.n1 <= N1_W'(N1_RESET);
      shadow.n2 <= N2_W'(N2_RESET);
    end else begin
      if (commit_take) begin
        shadow.preload_req <= 1'b0;
      end
      if (write_ctrl & HAS_TRACKER) begin
        shadow.preload_req <= pwdata[CTRL_PRELOAD];
      end
      if (write_mode) begin
        shadow.mod   <= lth_mod_e'(pwdata[1:0]);
        shadow.joint <= pwdata[4];
      end
      if (write_mode & HAS_TRACKER) begin
        shadow.trk_en <= pwdata[8];
      end
      if (write_window) begin
        shadow.n1 <= pwdata[7:0];
      end
      if (write_window & HAS_ML) begin
        shadow.n2 <= pwdata[21:16];
      end
      if (write_slicer) begin
        shadow.spacing <= pwdata[13:0];
        shadow.rshift  <= pwdata[18:16];
      end
      if (write_loop) begin
        shadow.ki <= pwdata[4:0];
        shadow.kp <= pwdata[12:8];
      end
      if (write_preload) begin
        shadow.preload <= pwdata[15:0];
      end
      if (write_lock_thr) begin
        shadow.lock_thr <= pwdata[15:0];
      end
      if (write_vote) begin
        shadow.vote <= pwdata[2:0];
      end
      if (write_weight) begin
        shadow.weights[weight_index] <= pwdata[7:0];
      end
      if (write_pilot_seq) begin
        shadow.pilot_seq[pilot_index] <= pwdata[1:0];
      end
    end
  end

  // Active copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= CFG_RESET;
      active.n1 <= N1_W'(N1_RESET);
      active.n2 <= N2_W'(N2_RESET);
    end else if (commit_take) begin
      active <= shadow;
    end
  end

  assign regs_all_cfg = active;

  // Immediate controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask <= '0;
    end else if (write_irq_mask) begin
      irq_mask <= pwdata[STATUS_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_log2 <= VAR_LOG2_RESET;
    end else if (write_var_ctrl) begin
      var_log2 <= pwdata[VAR_LOG2_W-1:0];
    end
  end

  // Statistics
  assign clear_stats = write_ctrl & pwdata[CTRL_CLEAR_STATS];
  assign var_beats_next = var_beats + 1'b1;
  assign var_period = VAR_BEATS_W'(1) << var_log2;
  assign var_period_end = slip_regs_valid_s52 & (var_beats_next >= var_period);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_beats <= '0;
    end else if (slip_regs_valid_s52 | clear_stats) begin
      var_beats <= (clear_stats | var_period_end) ? '0 : var_beats_next;
    end
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    lth_regs_stats u_stats (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (slip_regs_valid_s52),
        .in_clear       (clear_stats),
        .in_period_end  (var_period_end),
        .in_slips       (slip_regs_stats_s52[pol].slips),
        .in_pilots      (slip_regs_stats_s52[pol].pilots),
        .in_errors      (slip_regs_stats_s52[pol].errors),
        .in_var_term    (slip_regs_stats_s52[pol].var_term),
        .out_slip_count (slip_count[pol]),
        .out_pilot_count(pilot_count[pol]),
        .out_error_count(error_count[pol]),
        .out_var        (var_value[pol]),
        .out_saturated  (stats_saturated[pol])
    );

    assign stats_slip[pol]  = slip_regs_stats_s52[pol].slips != '0;
    assign stats_dense[pol] = slip_regs_stats_s52[pol].dense;
  end

  // Sticky status
  assign status_event[ST_SLIP] = slip_regs_valid_s52 & (|stats_slip);
  assign status_event[ST_TRK_SAT] = HAS_TRACKER & tracker_regs_sat_s2;
  assign status_event[ST_TRK_UNLOCK] = HAS_TRACKER & tracker_regs_unlock_s2;
  assign status_event[ST_CNT_SAT] = |stats_saturated;
  assign status_event[ST_PILOT_DENSE] = slip_regs_valid_s52 & (|stats_dense);
  assign status_clear = write_status ? pwdata[STATUS_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else if (write_status | (|status_event)) begin
      status <= (status & ~status_clear) | status_event;
    end
  end

  assign irq = |(status & irq_mask);

  // Read data
  always_comb begin
    read_data = '0;
    if (select_id) read_data = ID_VALUE;
    if (select_build) read_data = BUILD_VALUE;
    if (select_timing) read_data = TIMING_VALUE;
    if (select_ctrl) begin
      read_data[CTRL_COMMIT]  = commit_pending;
      read_data[CTRL_PRELOAD] = shadow.preload_req;
    end
    if (select_mode) begin
      read_data[1:0] = shadow.mod;
      read_data[4]   = shadow.joint;
      read_data[8]   = shadow.trk_en;
    end
    if (select_window) begin
      read_data[7:0] = shadow.n1;
      if (HAS_ML) read_data[21:16] = shadow.n2;
    end
    if (select_slicer) begin
      read_data[13:0]  = shadow.spacing;
      read_data[18:16] = shadow.rshift;
    end
    if (select_loop) begin
      read_data[4:0]  = shadow.ki;
      read_data[12:8] = shadow.kp;
    end
    if (select_preload) read_data[15:0] = shadow.preload;
    if (select_lock_thr) read_data[15:0] = shadow.lock_thr;
    if (select_vote) read_data[VOTE_W-1:0] = shadow.vote;
    if (select_status) read_data[STATUS_W-1:0] = status;
    if (select_irq_mask) read_data[STATUS_W-1:0] = irq_mask;
    if (select_var_ctrl) read_data[VAR_LOG2_W-1:0] = var_log2;
    if (select_freq) begin
      read_data[FREQ_W-1:0] = tracker_regs_freq_s2;
      read_data[FREQ_W]     = tracker_regs_lock_s2;
    end
    if (select_weight) read_data[WEIGHT_W-1:0] = shadow.weights[weight_index];
    if (select_pilot_seq) read_data[1:0] = shadow.pilot_seq[pilot_index];
    if (select_stats) begin
      case (stats_item)
        2'd0: read_data = slip_count[stats_pol];
        2'd1: read_data = pilot_count[stats_pol];
        2'd2: read_data = error_count[stats_pol];
        default: read_data = var_value[stats_pol];
      endcase
    end
    if (!aligned) read_data = '0;
  end

  // APB outputs
  // An access in reset is refused with an error and reads zero. Both are
  // gated with rst_n itself, so they hold from the edge of reset, not the next.
  assign pready  = 1'b1;
  assign prdata  = rst_n ? read_data : '0;
  assign pslverr = access & (~rst_n | error);

  /* verilator lint_off UNUSED */  // protection bits are ignored by this slave
  logic unused_pprot;
  assign unused_pprot = ^pprot;
  /* verilator lint_on UNUSED */

endmodule
