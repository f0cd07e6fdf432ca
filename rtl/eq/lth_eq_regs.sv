// Register file of Louth-EQ. Software writes the configuration shadows over
// APB4 and then requests a commit. We hand the commit to the next accepted beat
// once the previous marked beat has reached the tap engine, and copy the
// shadows into the active copy at the end of that cycle. The tap window reads
// and load-set writes go straight through to the tap engine.
module lth_eq_regs
  import lth_eq_pkg::*;
#(
    parameter int LANES = 128
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                in_valid,
    input  logic         [           11:0]                      paddr,
    input  logic                                                psel,
    input  logic                                                penable,
    input  logic                                                pwrite,
    input  logic         [           31:0]                      pwdata,
    input  logic         [            3:0]                      pstrb,
    input  logic         [            2:0]                      pprot,
    output logic         [           31:0]                      prdata,
    output logic                                                pready,
    output logic                                                pslverr,
    output logic                                                irq,
    output lth_eq_cfg_t                                         regs_all_cfg,
    output logic                                                regs_ingress_mark_s0,
    output logic                                                regs_adapt_load_write,
    output logic         [            1:0]                      regs_adapt_load_filter,
    output logic         [TAP_INDEX_W-1:0]                      regs_adapt_load_index,
    output logic                                                regs_adapt_load_imag,
    output logic signed  [       HT_W-1:0]                      regs_adapt_load_value,
    output logic                                                regs_adapt_tap_set,
    output logic         [            1:0]                      regs_adapt_tap_filter,
    output logic         [TAP_INDEX_W-1:0]                      regs_adapt_tap_index,
    input  lth_eq_ttap_t                                        adapt_regs_tap,
    input  logic                                                adapt_regs_init_pending,
    input  logic                                                adapt_regs_update,
    input  logic                                                adapt_regs_tap_sat,
    input  lth_eq_j_t                                           tracker_regs_j,
    input  logic                                                tracker_regs_valid,
    input  logic         [       POLS-1:0][$clog2(LANES+1)-1:0] tracker_regs_sat_count,
    input  logic                                                tracker_regs_out_sat,
    input  logic                                                tracker_regs_j_sat,
    input  logic                                                tracker_regs_mon_valid,
    input  logic         [       POLS-1:0][          CNT_W-1:0] tracker_regs_mon_pow,
    input  logic         [       POLS-1:0][          CNT_W-1:0] tracker_regs_mon_err,
    input  logic         [      CNT_W-1:0]                      tracker_regs_mon_xcorr,
    input  logic                                                tracker_regs_xcorr_high
);

  localparam int DATA_W = 32;
  localparam int WORD_W = 10;
  localparam int TAPS_MAX = taps_max(LANES);
  localparam int U = swap_delay(LANES);

  // A marked beat is inside from its acceptance through this many cycles later
  localparam int MARK_SPAN = t_error(LANES);
  localparam int MARK_COUNT_W = $clog2(MARK_SPAN + 1);

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_ID = 10'h000;
  localparam logic [WORD_W-1:0] WORD_BUILD = 10'h001;
  localparam logic [WORD_W-1:0] WORD_TIMING = 10'h002;
  localparam logic [WORD_W-1:0] WORD_CTRL = 10'h004;
  localparam logic [WORD_W-1:0] WORD_STATUS = 10'h005;
  localparam logic [WORD_W-1:0] WORD_STICKY = 10'h006;
  localparam logic [WORD_W-1:0] WORD_IRQ_MASK = 10'h007;
  localparam logic [WORD_W-1:0] WORD_ADAPT = 10'h008;
  localparam logic [WORD_W-1:0] WORD_STEP = 10'h009;
  localparam logic [WORD_W-1:0] WORD_NTAPS = 10'h00A;
  localparam logic [WORD_W-1:0] WORD_PERIOD = 10'h00B;
  localparam logic [WORD_W-1:0] WORD_MONITOR = 10'h00C;
  localparam logic [WORD_W-1:0] WORD_XCORR_THR = 10'h00D;
  localparam logic [WORD_W-1:0] WORD_TAP_SEL = 10'h010;
  localparam logic [WORD_W-1:0] WORD_TAP_RE = 10'h011;
  localparam logic [WORD_W-1:0] WORD_TAP_IM = 10'h012;
  localparam logic [WORD_W-1:0] WORD_J_A_RE = 10'h014;
  localparam logic [WORD_W-1:0] WORD_J_A_IM = 10'h015;
  localparam logic [WORD_W-1:0] WORD_J_B_RE = 10'h016;
  localparam logic [WORD_W-1:0] WORD_J_B_IM = 10'h017;
  localparam logic [WORD_W-1:0] WORD_MON_POW_X = 10'h018;
  localparam logic [WORD_W-1:0] WORD_MON_POW_Y = 10'h019;
  localparam logic [WORD_W-1:0] WORD_MON_ERR_X = 10'h01A;
  localparam logic [WORD_W-1:0] WORD_MON_ERR_Y = 10'h01B;
  localparam logic [WORD_W-1:0] WORD_MON_XCORR = 10'h01C;
  localparam logic [WORD_W-1:0] WORD_CNT_UPDATES = 10'h020;
  localparam logic [WORD_W-1:0] WORD_CNT_SAT_X = 10'h021;
  localparam logic [WORD_W-1:0] WORD_CNT_SAT_Y = 10'h022;
  localparam logic [3:0] WORD_RING_HIGH = 4'b0001;

  // Fixed values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4C54_4845;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {8'd0, 8'(TAPS_MAX), 16'(LANES)};
  localparam logic [DATA_W-1:0] TIMING_VALUE = {16'(U), 8'(D_J), 8'(latency(LANES))};

  // CTRL bits
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_INIT = 1;
  localparam int CTRL_CLEAR = 8;

  // STATUS bits
  localparam int STATUS_INIT_PENDING = 0;
  localparam int STATUS_COMMIT_PENDING = 1;

  // STICKY bits
  localparam int STICKY_W = 4;
  localparam int STICKY_TAP_SAT = 0;
  localparam int STICKY_XCORR = 1;
  localparam int STICKY_OUT_SAT = 2;
  localparam int STICKY_J_SAT = 3;

  // TAP_SEL fields
  localparam int TAP_FILTER_LOW = 8;
  localparam int TAP_SET_BIT = 12;

  // Configuration after reset
  localparam lth_eq_cfg_t CFG_RESET = '{
      adapt_h: 1'b0,
      adapt_j: 1'b0,
      phase_en: 1'b0,
      init: 1'b0,
      mu_h: MU_W'(MU_H_RESET),
      mu_j: MU_W'(MU_J_RESET),
      mu_p: MU_P_W'(MU_P_RESET),
      ring_shift: '0,
      ntaps: NTAPS_W'(TAPS_MAX),
      period: PERIOD_W'(PERIOD_RESET),
      mon_block: MON_BLOCK_W'(MON_BLOCK_RESET),
      xcorr_thr: '1,
      ring: '0
  };

  logic [WORD_W-1:0] word;
  logic access;
  logic aligned;
  logic full_word;

  logic select_id;
  logic select_build;
  logic select_timing;
  logic select_ctrl;
  logic select_status;
  logic select_sticky;
  logic select_irq_mask;
  logic select_adapt;
  logic select_step;
  logic select_ntaps;
  logic select_period;
  logic select_monitor;
  logic select_xcorr_thr;
  logic select_tap_sel;
  logic select_tap_re;
  logic select_tap_im;
  logic select_j;
  logic select_mon;
  logic select_cnt;
  logic select_ring;
  logic mapped;
  logic read_only;

  logic ntaps_legal;
  logic period_legal;
  logic tap_sel_legal;
  logic value_legal;
  logic error;
  logic write_ok;

  logic write_ctrl;
  logic write_sticky;
  logic write_irq_mask;
  logic write_adapt;
  logic write_step;
  logic write_ntaps;
  logic write_period;
  logic write_monitor;
  logic write_xcorr_thr;
  logic write_tap_sel;
  logic write_ring;
  logic [RING_IDX_W-1:0] ring_index;

  lth_eq_cfg_t shadow;
  lth_eq_cfg_t active;
  logic commit_pending;
  logic commit_request;
  logic commit_take;
  logic [MARK_COUNT_W-1:0] mark_count;
  logic mark_inside;
  logic init_travelling;
  logic init_pending;

  logic [STICKY_W-1:0] irq_mask;
  logic [STICKY_W-1:0] sticky;
  logic [STICKY_W-1:0] sticky_event;
  logic [STICKY_W-1:0] sticky_clear;
  logic clear_counters;
  logic [CNT_W-1:0] cnt_updates;
  logic [POLS-1:0][CNT_W-1:0] cnt_sat;

  logic [TAP_INDEX_W-1:0] tap_index;
  logic [1:0] tap_filter;
  logic tap_set;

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
  assign select_status = word == WORD_STATUS;
  assign select_sticky = word == WORD_STICKY;
  assign select_irq_mask = word == WORD_IRQ_MASK;
  assign select_adapt = word == WORD_ADAPT;
  assign select_step = word == WORD_STEP;
  assign select_ntaps = word == WORD_NTAPS;
  assign select_period = word == WORD_PERIOD;
  assign select_monitor = word == WORD_MONITOR;
  assign select_xcorr_thr = word == WORD_XCORR_THR;
  assign select_tap_sel = word == WORD_TAP_SEL;
  assign select_tap_re = word == WORD_TAP_RE;
  assign select_tap_im = word == WORD_TAP_IM;
  assign select_j = (word == WORD_J_A_RE) | (word == WORD_J_A_IM) | (word == WORD_J_B_RE) |
      (word == WORD_J_B_IM);
  assign select_mon = (word == WORD_MON_POW_X) | (word == WORD_MON_POW_Y) |
      (word == WORD_MON_ERR_X) | (word == WORD_MON_ERR_Y) | (word == WORD_MON_XCORR);
  assign select_cnt = (word == WORD_CNT_UPDATES) | (word == WORD_CNT_SAT_X) |
      (word == WORD_CNT_SAT_Y);
  assign select_ring = word[9:6] == WORD_RING_HIGH;
  assign ring_index = word[RING_IDX_W-1:0];

  assign mapped = select_id | select_build | select_timing | select_ctrl | select_status |
      select_sticky | select_irq_mask | select_adapt | select_step | select_ntaps |
      select_period | select_monitor | select_xcorr_thr | select_tap_sel | select_tap_re |
      select_tap_im | select_j | select_mon | select_cnt | select_ring;
  assign read_only = select_id | select_build | select_timing | select_status | select_j |
      select_mon | select_cnt;

  // Field legality
  assign ntaps_legal = pwdata[0] & (pwdata[NTAPS_W-1:0] <= NTAPS_W'(TAPS_MAX));
  assign period_legal = pwdata[PERIOD_W-1:0] >= PERIOD_W'(U);
  assign tap_sel_legal = pwdata[TAP_INDEX_W-1:0] <= TAP_INDEX_W'(TAPS_MAX - 1);

  // The load set is the only writable tap set, so a tap write needs SET
  assign value_legal = ~(select_ntaps & ~ntaps_legal) & ~(select_period & ~period_legal) &
      ~(select_tap_sel & ~tap_sel_legal) & ~((select_tap_re | select_tap_im) & ~tap_set);

  // Error response
  assign error = ~aligned | ~mapped | (pwrite & (~full_word | read_only | ~value_legal));
  assign write_ok = rst_n & access & pwrite & ~error;

  assign write_ctrl = write_ok & select_ctrl;
  assign write_sticky = write_ok & select_sticky;
  assign write_irq_mask = write_ok & select_irq_mask;
  assign write_adapt = write_ok & select_adapt;
  assign write_step = write_ok & select_step;
  assign write_ntaps = write_ok & select_ntaps;
  assign write_period = write_ok & select_period;
  assign write_monitor = write_ok & select_monitor;
  assign write_xcorr_thr = write_ok & select_xcorr_thr;
  assign write_tap_sel = write_ok & select_tap_sel;
  assign write_ring = write_ok & select_ring;

  // Commit handshake
  assign commit_request = write_ctrl & pwdata[CTRL_COMMIT];
  assign commit_take = in_valid & commit_pending & ~mark_inside;
  assign regs_ingress_mark_s0 = commit_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
    end else if (commit_request | commit_take) begin
      commit_pending <= commit_request;
    end
  end

  // Cycles left until the marked beat has handed its errors to the engine
  assign mark_inside = mark_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_count <= '0;
    end else if (commit_take | mark_inside) begin
      mark_count <= commit_take ? MARK_COUNT_W'(MARK_SPAN) : mark_count - 1'b1;
    end
  end

  // Shadow copy
  // Writes sit after the commit clear, so a CTRL write in the commit cycle
  // requests the next commit and its INIT travels with that one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= CFG_RESET;
    end else begin
      if (commit_take) begin
        shadow.init <= 1'b0;
      end
      if (write_ctrl) begin
        shadow.init <= pwdata[CTRL_INIT];
      end
      if (write_adapt) begin
        shadow.adapt_h  <= pwdata[0];
        shadow.adapt_j  <= pwdata[1];
        shadow.phase_en <= pwdata[2];
      end
      if (write_step) begin
        shadow.mu_h       <= pwdata[MU_W-1:0];
        shadow.mu_j       <= pwdata[8+:MU_W];
        shadow.mu_p       <= pwdata[16+:MU_P_W];
        shadow.ring_shift <= pwdata[24+:RING_SHIFT_W];
      end
      if (write_ntaps) begin
        shadow.ntaps <= pwdata[NTAPS_W-1:0];
      end
      if (write_period) begin
        shadow.period <= pwdata[PERIOD_W-1:0];
      end
      if (write_monitor) begin
        shadow.mon_block <= pwdata[MON_BLOCK_W-1:0];
      end
      if (write_xcorr_thr) begin
        shadow.xcorr_thr <= pwdata[CNT_W-1:0];
      end
      if (write_ring) begin
        shadow.ring[ring_index] <= pwdata[R2_W-1:0];
      end
    end
  end

  // Active copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= CFG_RESET;
    end else if (commit_take) begin
      active <= shadow;
    end
  end

  assign regs_all_cfg = active;

  // Initialization status
  // The engine raises its own flag once the marked beat reaches it, which is
  // the last cycle that counts as inside.
  assign init_travelling = mark_inside & active.init;
  assign init_pending = (commit_pending & shadow.init) | init_travelling | adapt_regs_init_pending;

  // Immediate controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask <= '0;
    end else if (write_irq_mask) begin
      irq_mask <= pwdata[STICKY_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_index  <= '0;
      tap_filter <= '0;
      tap_set    <= 1'b0;
    end else if (write_tap_sel) begin
      tap_index  <= pwdata[TAP_INDEX_W-1:0];
      tap_filter <= pwdata[TAP_FILTER_LOW+:2];
      tap_set    <= pwdata[TAP_SET_BIT];
    end
  end

  assign regs_adapt_tap_set = tap_set;
  assign regs_adapt_tap_filter = tap_filter;
  assign regs_adapt_tap_index = tap_index;

  // Load-set writes
  assign regs_adapt_load_write = write_ok & (select_tap_re | select_tap_im);
  assign regs_adapt_load_filter = tap_filter;
  assign regs_adapt_load_index = tap_index;
  assign regs_adapt_load_imag = select_tap_im;
  assign regs_adapt_load_value = pwdata[HT_W-1:0];

  // Counters and sticky bits
  assign clear_counters = write_ctrl & pwdata[CTRL_CLEAR];
  assign sticky_clear = write_sticky ? pwdata[STICKY_W-1:0] : '0;

  assign sticky_event[STICKY_TAP_SAT] = adapt_regs_tap_sat;
  assign sticky_event[STICKY_XCORR] = tracker_regs_xcorr_high;
  assign sticky_event[STICKY_OUT_SAT] = tracker_regs_out_sat;
  assign sticky_event[STICKY_J_SAT] = tracker_regs_j_sat;

  lth_eq_regs_stats #(
      .LANES   (LANES),
      .STICKY_W(STICKY_W)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_clear       (clear_counters),
      .in_update      (adapt_regs_update),
      .in_valid       (tracker_regs_valid),
      .in_sat_count   (tracker_regs_sat_count),
      .in_events      (sticky_event),
      .in_sticky_clear(sticky_clear),
      .in_irq_mask    (irq_mask),
      .out_cnt_updates(cnt_updates),
      .out_cnt_sat    (cnt_sat),
      .out_sticky     (sticky),
      .out_irq        (irq)
  );

  // Read data
  always_comb begin
    read_data = '0;
    case (word)
      WORD_ID:          read_data = ID_VALUE;
      WORD_BUILD:       read_data = BUILD_VALUE;
      WORD_TIMING:      read_data = TIMING_VALUE;
      WORD_CTRL: begin
        read_data[CTRL_COMMIT] = commit_pending;
        read_data[CTRL_INIT]   = shadow.init;
      end
      WORD_STATUS: begin
        read_data[STATUS_INIT_PENDING]   = init_pending;
        read_data[STATUS_COMMIT_PENDING] = commit_pending;
      end
      WORD_STICKY:      read_data[STICKY_W-1:0] = sticky;
      WORD_IRQ_MASK:    read_data[STICKY_W-1:0] = irq_mask;
      WORD_ADAPT:       read_data[2:0] = {shadow.phase_en, shadow.adapt_j, shadow.adapt_h};
      WORD_STEP: begin
        read_data[MU_W-1:0]         = shadow.mu_h;
        read_data[8+:MU_W]          = shadow.mu_j;
        read_data[16+:MU_P_W]       = shadow.mu_p;
        read_data[24+:RING_SHIFT_W] = shadow.ring_shift;
      end
      WORD_NTAPS:       read_data[NTAPS_W-1:0] = shadow.ntaps;
      WORD_PERIOD:      read_data[PERIOD_W-1:0] = shadow.period;
      WORD_MONITOR:     read_data[MON_BLOCK_W-1:0] = shadow.mon_block;
      WORD_XCORR_THR:   read_data = shadow.xcorr_thr;
      WORD_TAP_SEL: begin
        read_data[TAP_INDEX_W-1:0]   = tap_index;
        read_data[TAP_FILTER_LOW+:2] = tap_filter;
        read_data[TAP_SET_BIT]       = tap_set;
      end
      WORD_TAP_RE:      read_data = DATA_W'(adapt_regs_tap.re);
      WORD_TAP_IM:      read_data = DATA_W'(adapt_regs_tap.im);
      WORD_J_A_RE:      read_data = DATA_W'(tracker_regs_j.a.re);
      WORD_J_A_IM:      read_data = DATA_W'(tracker_regs_j.a.im);
      WORD_J_B_RE:      read_data = DATA_W'(tracker_regs_j.b.re);
      WORD_J_B_IM:      read_data = DATA_W'(tracker_regs_j.b.im);
      WORD_MON_POW_X:   read_data = tracker_regs_mon_pow[0];
      WORD_MON_POW_Y:   read_data = tracker_regs_mon_pow[1];
      WORD_MON_ERR_X:   read_data = tracker_regs_mon_err[0];
      WORD_MON_ERR_Y:   read_data = tracker_regs_mon_err[1];
      WORD_MON_XCORR:   read_data = tracker_regs_mon_xcorr;
      WORD_CNT_UPDATES: read_data = cnt_updates;
      WORD_CNT_SAT_X:   read_data = cnt_sat[0];
      WORD_CNT_SAT_Y:   read_data = cnt_sat[1];
      default: begin
        if (select_ring) read_data[R2_W-1:0] = shadow.ring[ring_index];
      end
    endcase
    if (!aligned) read_data = '0;
  end

  // APB outputs
  // An access in reset is refused with an error and reads zero. Both are
  // gated with rst_n itself, so they hold from the edge of reset, not the next.
  assign pready  = 1'b1;
  assign prdata  = rst_n ? read_data : '0;
  assign pslverr = access & (~rst_n | error);

  // The monitors are held by the tracker, so their strobe is not needed here
  logic unused_inputs;
  assign unused_inputs = ^{pprot, tracker_regs_mon_valid};

endmodule
