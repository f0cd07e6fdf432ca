// Unit testbench of lth_eq_regs, checked every cycle against a register model
module lth_eq_regs_tb #(
    parameter int LANES = 16
);

  import lth_eq_pkg::*;

  import "DPI-C" function int hdr_count();
  import "DPI-C" function string hdr_name(input int i);
  import "DPI-C" function int hdr_index(input int i);
  import "DPI-C" function int hdr_offset(input int i);
  import "DPI-C" function int hdr_reset(input int i);
  import "DPI-C" function int hdr_mask(input int i);
  import "DPI-C" function int hdr_access(input int i);
  import "DPI-C" function int hdr_field(input string name);

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_W1C = 2;
  localparam longint FULL = 64'hFFFF_FFFF;

  // Build figures, from the tables of the specification
  function automatic int spec_latency(int lanes);
    case (lanes)
      4: return 17;
      8: return 21;
      16: return 25;
      32: return 29;
      64: return 33;
      default: return 37;
    endcase
  endfunction

  localparam int LATENCY_SPEC = spec_latency(LANES);
  localparam int INSIDE = LATENCY_SPEC + 4;
  localparam int TAPS = (LANES >= 16) ? 33 : 2 * LANES + 1;
  localparam int CENTRE = (TAPS - 1) / 2;
  localparam int U_SPEC = 4 * LANES + 64;
  localparam int D_J_SPEC = 16;
  localparam int TAP_ONE = 1 << 20;
  localparam int SAT_COUNT_W = $clog2(LANES + 1);

  // Ports
  logic clk;
  logic rst_n;
  logic in_valid;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  lth_eq_cfg_t regs_all_cfg;
  logic regs_ingress_mark_s0;
  logic regs_adapt_load_write;
  logic [1:0] regs_adapt_load_filter;
  logic [TAP_INDEX_W-1:0] regs_adapt_load_index;
  logic regs_adapt_load_imag;
  logic signed [HT_W-1:0] regs_adapt_load_value;
  logic regs_adapt_tap_set;
  logic [1:0] regs_adapt_tap_filter;
  logic [TAP_INDEX_W-1:0] regs_adapt_tap_index;
  lth_eq_ttap_t adapt_regs_tap;
  logic adapt_regs_init_pending;
  logic adapt_regs_update;
  logic adapt_regs_tap_sat;
  lth_eq_j_t tracker_regs_j;
  logic tracker_regs_valid;
  logic [POLS-1:0][SAT_COUNT_W-1:0] tracker_regs_sat_count;
  logic tracker_regs_out_sat;
  logic tracker_regs_j_sat;
  logic tracker_regs_mon_valid;
  logic [POLS-1:0][CNT_W-1:0] tracker_regs_mon_pow;
  logic [POLS-1:0][CNT_W-1:0] tracker_regs_mon_err;
  logic [CNT_W-1:0] tracker_regs_mon_xcorr;
  logic tracker_regs_xcorr_high;

  lth_eq_regs #(
      .LANES(LANES)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .in_valid               (in_valid),
      .paddr                  (paddr),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .irq                    (irq),
      .regs_all_cfg           (regs_all_cfg),
      .regs_ingress_mark_s0   (regs_ingress_mark_s0),
      .regs_adapt_load_write  (regs_adapt_load_write),
      .regs_adapt_load_filter (regs_adapt_load_filter),
      .regs_adapt_load_index  (regs_adapt_load_index),
      .regs_adapt_load_imag   (regs_adapt_load_imag),
      .regs_adapt_load_value  (regs_adapt_load_value),
      .regs_adapt_tap_set     (regs_adapt_tap_set),
      .regs_adapt_tap_filter  (regs_adapt_tap_filter),
      .regs_adapt_tap_index   (regs_adapt_tap_index),
      .adapt_regs_tap         (adapt_regs_tap),
      .adapt_regs_init_pending(adapt_regs_init_pending),
      .adapt_regs_update      (adapt_regs_update),
      .adapt_regs_tap_sat     (adapt_regs_tap_sat),
      .tracker_regs_j         (tracker_regs_j),
      .tracker_regs_valid     (tracker_regs_valid),
      .tracker_regs_sat_count (tracker_regs_sat_count),
      .tracker_regs_out_sat   (tracker_regs_out_sat),
      .tracker_regs_j_sat     (tracker_regs_j_sat),
      .tracker_regs_mon_valid (tracker_regs_mon_valid),
      .tracker_regs_mon_pow   (tracker_regs_mon_pow),
      .tracker_regs_mon_err   (tracker_regs_mon_err),
      .tracker_regs_mon_xcorr (tracker_regs_mon_xcorr),
      .tracker_regs_xcorr_high(tracker_regs_xcorr_high)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct {
    string name;
    int index;
    logic [31:0] data;
    logic [31:0] reset;
  } reg_write_t;

  // Header table
  int entries;
  string entry_name[];
  int entry_index[];
  int entry_offset[];
  int entry_reset[];
  int entry_mask[];
  int entry_access[];

  // Drive state for the next cycle
  logic drive_rst_n;
  logic drive_psel;
  logic drive_penable;
  logic drive_pwrite;
  logic [11:0] drive_paddr;
  logic [31:0] drive_pwdata;
  logic [3:0] drive_pstrb;
  logic drive_valid;
  logic drive_update;
  logic drive_tap_sat;
  logic drive_out_sat;
  logic drive_j_sat;
  logic drive_xcorr_high;
  logic drive_out_valid;
  logic [POLS-1:0][SAT_COUNT_W-1:0] drive_sat_count;
  lth_eq_j_t drive_j;
  logic [POLS-1:0][CNT_W-1:0] drive_mon_pow;
  logic [POLS-1:0][CNT_W-1:0] drive_mon_err;
  logic [CNT_W-1:0] drive_mon_xcorr;
  bit beat_at[int];

  // Observed in the last cycle
  logic [31:0] seen_prdata;
  logic seen_pslverr;
  logic seen_mark;
  int cycle;
  int marks;
  int reset_marks;

  // Results
  int errors;
  int checks;
  int passed;
  int failed;
  string test_name;

  // Stand-in for the tap engine: working taps, load set, and the
  // initialization served a set number of cycles after the marked beat
  // reaches the engine (0: at that beat itself)
  int eng_work_re[FILTERS][TAPS];
  int eng_work_im[FILTERS][TAPS];
  int eng_load_re[FILTERS][TAPS];
  int eng_load_im[FILTERS][TAPS];
  bit eng_pending;
  int eng_serve_at;
  int eng_serve_delay;
  int eng_arrivals[$];
  bit eng_change_due;
  logic [1:0] eng_change_filter;
  logic [TAP_INDEX_W-1:0] eng_change_index;
  int eng_change_re;

  // Register model
  lth_eq_cfg_t m_shadow;
  lth_eq_cfg_t m_active;
  bit m_pending;
  int m_inside;
  bit [3:0] m_sticky;
  bit [3:0] m_irq_mask;
  longint m_updates;
  longint m_sat[POLS];
  int m_tap_index;
  int m_tap_filter;
  bit m_tap_set;
  int m_load_re[FILTERS][TAPS];
  int m_load_im[FILTERS][TAPS];

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("  FAIL %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int field(string name);
    return hdr_field(name);
  endfunction

  function automatic int field_of(logic [31:0] data, string mask_name, string shift_name);
    return int'((data & field(mask_name)) >> field(shift_name));
  endfunction

  function automatic int find_entry(string name, int index);
    for (int i = 0; i < entries; i++) begin
      if (entry_name[i] == name && entry_index[i] == index) return i;
    end
    $display("  FAIL no header entry %s[%0d]", name, index);
    $fatal(1);
    return -1;
  endfunction

  function automatic logic [11:0] offset_of(string name, int index = 0);
    return 12'(entry_offset[find_entry(name, index)]);
  endfunction

  function automatic int decode(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return -1;
    for (int i = 0; i < entries; i++) begin
      if (12'(entry_offset[i]) == addr) return i;
    end
    return -1;
  endfunction

  function automatic logic [31:0] sign_extend(longint value, int width);
    longint mask = (longint'(1) << width) - 1;
    longint v = value & mask;
    if (v >= (longint'(1) << (width - 1))) v -= longint'(1) << width;
    return 32'(v);
  endfunction

  // Values defined by the build
  function automatic logic [31:0] build_value();
    return (LANES << field("BUILD_LANES_SHIFT")) | (TAPS << field("BUILD_TAPS_MAX_SHIFT"));
  endfunction

  function automatic logic [31:0] timing_value();
    return (LATENCY_SPEC << field("TIMING_LATENCY_SHIFT")) |
        (D_J_SPEC << field("TIMING_D_J_SHIFT")) | (U_SPEC << field("TIMING_U_SHIFT"));
  endfunction

  function automatic lth_eq_cfg_t reset_config();
    lth_eq_cfg_t c;
    c.adapt_h = 0;
    c.adapt_j = 0;
    c.phase_en = 0;
    c.init = 0;
    c.mu_h = 24;
    c.mu_j = 32;
    c.mu_p = 14;
    c.ring_shift = 0;
    c.ntaps = NTAPS_W'(TAPS);
    c.period = 1024;
    c.mon_block = 8;
    c.xcorr_thr = 32'hFFFF_FFFF;
    c.ring = '0;
    return c;
  endfunction

  function automatic int identity_tap(int filter, int index);
    return ((filter == 0 || filter == 3) && index == CENTRE) ? TAP_ONE : 0;
  endfunction

  // Legality of a write value, from the field ranges
  function automatic bit legal(string name, logic [31:0] data);
    int value;
    case (name)
      "NTAPS": begin
        value = int'(data & field("NTAPS_NTAPS_MASK"));
        return value % 2 == 1 && value <= TAPS;
      end
      "PERIOD": return int'(data & field("PERIOD_UPDATE_PERIOD_MASK")) >= U_SPEC;
      "TAP_SEL": return field_of(data, "TAP_SEL_INDEX_MASK", "TAP_SEL_INDEX_SHIFT") <= TAPS - 1;
      "TAP_RE", "TAP_IM": return m_tap_set;
      default: return 1;
    endcase
  endfunction

  function automatic bit init_pending_now();
    return (m_pending && m_shadow.init) || (m_inside > 0 && m_active.init) || eng_pending;
  endfunction

  // Model: register read
  function automatic logic [31:0] model_read(int i);
    string name = entry_name[i];
    int index = entry_index[i];
    logic [31:0] value = '0;
    case (name)
      "ID": value = field("ID_VALUE");
      "BUILD": value = build_value();
      "TIMING": value = timing_value();
      "CTRL": begin
        if (m_pending) value |= field("CTRL_COMMIT_MASK");
        if (m_shadow.init) value |= field("CTRL_INIT_MASK");
      end
      "STATUS": begin
        if (init_pending_now()) value |= field("STATUS_INIT_PENDING_MASK");
        if (m_pending) value |= field("STATUS_COMMIT_PENDING_MASK");
      end
      "STICKY": value = 32'(m_sticky);
      "IRQ_MASK": value = 32'(m_irq_mask);
      "ADAPT": begin
        if (m_shadow.adapt_h) value |= field("ADAPT_ADAPT_H_MASK");
        if (m_shadow.adapt_j) value |= field("ADAPT_ADAPT_J_MASK");
        if (m_shadow.phase_en) value |= field("ADAPT_PHASE_EN_MASK");
      end
      "STEP":
      value = (32'(m_shadow.mu_h) << field("STEP_MU_H_SHIFT")) |
          (32'(m_shadow.mu_j) << field("STEP_MU_J_SHIFT")) |
          (32'(m_shadow.mu_p) << field("STEP_MU_P_SHIFT")) |
          (32'(m_shadow.ring_shift) << field("STEP_RING_SHIFT_SHIFT"));
      "NTAPS": value = 32'(m_shadow.ntaps);
      "PERIOD": value = 32'(m_shadow.period);
      "MONITOR": value = 32'(m_shadow.mon_block);
      "XCORR_THR": value = m_shadow.xcorr_thr;
      "TAP_SEL":
      value = (m_tap_index << field("TAP_SEL_INDEX_SHIFT")) |
          (m_tap_filter << field("TAP_SEL_FILTER_SHIFT")) |
          (m_tap_set ? field("TAP_SEL_SET_MASK") : 0);
      "TAP_RE": begin
        if (m_tap_set) value = sign_extend(longint'(m_load_re[m_tap_filter][m_tap_index]), 24);
        else value = sign_extend(longint'(eng_work_re[m_tap_filter][m_tap_index]), 24);
      end
      "TAP_IM": begin
        if (m_tap_set) value = sign_extend(longint'(m_load_im[m_tap_filter][m_tap_index]), 24);
        else value = sign_extend(longint'(eng_work_im[m_tap_filter][m_tap_index]), 24);
      end
      "J_A_RE": value = sign_extend(longint'(tracker_regs_j.a.re), 18);
      "J_A_IM": value = sign_extend(longint'(tracker_regs_j.a.im), 18);
      "J_B_RE": value = sign_extend(longint'(tracker_regs_j.b.re), 18);
      "J_B_IM": value = sign_extend(longint'(tracker_regs_j.b.im), 18);
      "MON_POW_X": value = tracker_regs_mon_pow[0];
      "MON_POW_Y": value = tracker_regs_mon_pow[1];
      "MON_ERR_X": value = tracker_regs_mon_err[0];
      "MON_ERR_Y": value = tracker_regs_mon_err[1];
      "MON_XCORR": value = tracker_regs_mon_xcorr;
      "CNT_UPDATES": value = 32'(m_updates);
      "CNT_SAT_X": value = 32'(m_sat[0]);
      "CNT_SAT_Y": value = 32'(m_sat[1]);
      "RING": value = 32'(m_shadow.ring[index]);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic void model_reset();
    m_shadow = reset_config();
    m_active = reset_config();
    m_pending = 0;
    m_inside = 0;
    m_sticky = '0;
    m_irq_mask = '0;
    m_updates = 0;
    m_tap_index = 0;
    m_tap_filter = 0;
    m_tap_set = 0;
    for (int p = 0; p < POLS; p++) m_sat[p] = 0;
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        m_load_re[f][t] = identity_tap(f, t);
        m_load_im[f][t] = 0;
      end
    end
  endfunction

  function automatic void engine_reset();
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        eng_work_re[f][t] = identity_tap(f, t);
        eng_work_im[f][t] = 0;
        eng_load_re[f][t] = identity_tap(f, t);
        eng_load_im[f][t] = 0;
      end
    end
    eng_pending  = 0;
    eng_serve_at = -1;
    eng_arrivals.delete();
    eng_change_due = 0;
  endfunction

  // Model: one cycle. Gives what the ports must show and moves the state to
  // the end of the cycle.
  task automatic model_cycle(output logic [31:0] rdata, output bit error, output bit mark,
                             output bit irq_out, output lth_eq_cfg_t cfg, output bit load_write,
                             output int load_value);
    int i;
    bit access;
    bit write_ok;
    bit clear;
    logic [3:0] events;
    logic [3:0] cleared;
    lth_eq_cfg_t shadow_next;
    string name;

    load_write = 0;
    load_value = 0;
    if (!rst_n) begin
      model_reset();
      rdata = '0;
      error = psel && penable;
      mark = 0;
      irq_out = 0;
      cfg = m_active;
      return;
    end

    irq_out = |(m_sticky & m_irq_mask);
    cfg = m_active;
    mark = in_valid && m_pending && m_inside == 0;

    // APB
    access = psel && penable;
    i = decode(paddr);
    name = (i >= 0) ? entry_name[i] : "";
    error = 0;
    rdata = '0;
    if (i < 0) error = 1;
    else rdata = model_read(i);
    if (pwrite && i >= 0) begin
      if (pstrb != 4'b1111 || entry_access[i] == ACCESS_RO || !legal(name, pwdata)) error = 1;
    end
    error = error && access;
    if (error) rdata = '0;
    write_ok = access && pwrite && !error;

    // Commit, with the inside window counted down
    shadow_next = m_shadow;
    if (m_inside > 0) m_inside--;
    if (mark) begin
      m_active = m_shadow;
      m_pending = 0;
      shadow_next.init = 0;
      m_inside = INSIDE;
    end

    // Writes
    clear   = 0;
    cleared = '0;
    if (write_ok) begin
      case (name)
        "CTRL": begin
          if ((pwdata & field("CTRL_COMMIT_MASK")) != 0) m_pending = 1;
          shadow_next.init = (pwdata & field("CTRL_INIT_MASK")) != 0;
          clear = (pwdata & field("CTRL_CLEAR_MASK")) != 0;
        end
        "STICKY": cleared = 4'(pwdata & field("STICKY_ALL_MASK"));
        "IRQ_MASK": m_irq_mask = 4'(pwdata & field("STICKY_ALL_MASK"));
        "ADAPT": begin
          shadow_next.adapt_h  = (pwdata & field("ADAPT_ADAPT_H_MASK")) != 0;
          shadow_next.adapt_j  = (pwdata & field("ADAPT_ADAPT_J_MASK")) != 0;
          shadow_next.phase_en = (pwdata & field("ADAPT_PHASE_EN_MASK")) != 0;
        end
        "STEP": begin
          shadow_next.mu_h = MU_W'(field_of(pwdata, "STEP_MU_H_MASK", "STEP_MU_H_SHIFT"));
          shadow_next.mu_j = MU_W'(field_of(pwdata, "STEP_MU_J_MASK", "STEP_MU_J_SHIFT"));
          shadow_next.mu_p = MU_P_W'(field_of(pwdata, "STEP_MU_P_MASK", "STEP_MU_P_SHIFT"));
          shadow_next.ring_shift =
              RING_SHIFT_W'(field_of(pwdata, "STEP_RING_SHIFT_MASK", "STEP_RING_SHIFT_SHIFT"));
        end
        "NTAPS": shadow_next.ntaps = NTAPS_W'(pwdata & field("NTAPS_NTAPS_MASK"));
        "PERIOD": shadow_next.period = PERIOD_W'(pwdata & field("PERIOD_UPDATE_PERIOD_MASK"));
        "MONITOR": shadow_next.mon_block = MON_BLOCK_W'(pwdata & field("MONITOR_MON_BLOCK_MASK"));
        "XCORR_THR": shadow_next.xcorr_thr = pwdata;
        "RING": shadow_next.ring[entry_index[i]] = R2_W'(pwdata & field("RING_R2_MASK"));
        "TAP_SEL": begin
          m_tap_index = field_of(pwdata, "TAP_SEL_INDEX_MASK", "TAP_SEL_INDEX_SHIFT");
          m_tap_filter = field_of(pwdata, "TAP_SEL_FILTER_MASK", "TAP_SEL_FILTER_SHIFT");
          m_tap_set = (pwdata & field("TAP_SEL_SET_MASK")) != 0;
        end
        "TAP_RE", "TAP_IM": begin
          load_write = 1;
          load_value = int'(sign_extend(longint'(pwdata), 24));
          if (name == "TAP_RE") m_load_re[m_tap_filter][m_tap_index] = load_value;
          else m_load_im[m_tap_filter][m_tap_index] = load_value;
        end
        default: ;
      endcase
    end
    m_shadow = shadow_next;

    // Counters and sticky bits
    events = '0;
    events[0] = adapt_regs_tap_sat;
    events[1] = tracker_regs_xcorr_high;
    events[2] = tracker_regs_out_sat;
    events[3] = tracker_regs_j_sat;
    if (clear) begin
      m_updates = 0;
      for (int p = 0; p < POLS; p++) m_sat[p] = 0;
    end else begin
      if (adapt_regs_update) m_updates = (m_updates + 1 > FULL) ? FULL : m_updates + 1;
      if (tracker_regs_valid) begin
        for (int p = 0; p < POLS; p++) begin
          longint total = m_sat[p] + longint'(tracker_regs_sat_count[p]);
          m_sat[p] = (total > FULL) ? FULL : total;
        end
      end
    end
    m_sticky = (m_sticky & ~cleared) | events;
  endtask

  // Stand-in engine: one cycle, from what the ports show
  function automatic void engine_cycle();
    if (!rst_n) begin
      engine_reset();
      return;
    end
    if (regs_adapt_load_write) begin
      if (regs_adapt_load_imag)
        eng_load_im[regs_adapt_load_filter][int'(regs_adapt_load_index)] = int'(regs_adapt_load_value);
      else
        eng_load_re[regs_adapt_load_filter][int'(regs_adapt_load_index)] = int'(regs_adapt_load_value);
    end
    if (eng_pending && cycle == eng_serve_at) eng_pending = 0;
    if (eng_arrivals.size() > 0 && eng_arrivals[0] == cycle) begin
      void'(eng_arrivals.pop_front());
      // The engine keeps its own copy of the init bit from the marked beat
      if (regs_all_cfg.init) begin
        if (eng_serve_delay > 0) begin
          eng_pending  = 1;
          eng_serve_at = cycle + eng_serve_delay;
        end
      end
    end
    if (regs_ingress_mark_s0) eng_arrivals.push_back(cycle + INSIDE);
    if (eng_change_due) begin
      eng_work_re[eng_change_filter][int'(eng_change_index)] = eng_change_re;
      eng_change_due = 0;
    end
  endfunction

  // Every cycle: drive, compare, step the model and the stand-in
  event cycle_done;

  // A falling edge before the first clock edge, so that every flop is reset
  // whatever start-up value the simulator gives rst_n
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always begin : drive_and_compare
    logic [31:0] want_rdata;
    bit want_error;
    bit want_mark;
    bit want_irq;
    bit want_load;
    int want_value;
    lth_eq_cfg_t want_cfg;

    @(negedge clk);
    rst_n = drive_rst_n;
    psel = drive_psel;
    penable = drive_penable;
    pwrite = drive_pwrite;
    paddr = drive_paddr;
    pwdata = drive_pwdata;
    pstrb = drive_pstrb;
    pprot = 3'($urandom);
    in_valid = drive_valid || beat_at.exists(cycle);
    adapt_regs_update = drive_update;
    adapt_regs_tap_sat = drive_tap_sat;
    tracker_regs_out_sat = drive_out_sat;
    tracker_regs_j_sat = drive_j_sat;
    tracker_regs_xcorr_high = drive_xcorr_high;
    tracker_regs_valid = drive_out_valid;
    tracker_regs_sat_count = drive_sat_count;
    tracker_regs_j = drive_j;
    tracker_regs_mon_valid = 1'($urandom);
    tracker_regs_mon_pow = drive_mon_pow;
    tracker_regs_mon_err = drive_mon_err;
    tracker_regs_mon_xcorr = drive_mon_xcorr;
    adapt_regs_init_pending = eng_pending;
    #1;
    if (int'(regs_adapt_tap_index) < TAPS) begin
      adapt_regs_tap.re = regs_adapt_tap_set ?
          HT_W'(eng_load_re[regs_adapt_tap_filter][int'(regs_adapt_tap_index)]) :
          HT_W'(eng_work_re[regs_adapt_tap_filter][int'(regs_adapt_tap_index)]);
      adapt_regs_tap.im = regs_adapt_tap_set ?
          HT_W'(eng_load_im[regs_adapt_tap_filter][int'(regs_adapt_tap_index)]) :
          HT_W'(eng_work_im[regs_adapt_tap_filter][int'(regs_adapt_tap_index)]);
    end else begin
      adapt_regs_tap = 'x;
      fail("tap index out of range on the engine port");
    end
    #1;

    if (rst_n) begin
      check(
          regs_adapt_tap_index == TAP_INDEX_W'(m_tap_index) &&
            regs_adapt_tap_filter == 2'(m_tap_filter) && regs_adapt_tap_set == m_tap_set,
          "tap select port differs from TAP_SEL");
    end else begin
      check(regs_adapt_tap_index == '0 && regs_adapt_tap_filter == '0 && !regs_adapt_tap_set,
            "tap select port not cleared in reset");
    end
    model_cycle(want_rdata, want_error, want_mark, want_irq, want_cfg, want_load, want_value);
    seen_prdata = prdata;
    seen_pslverr = pslverr;
    seen_mark = regs_ingress_mark_s0;
    if (rst_n && regs_ingress_mark_s0) marks++;
    if (!rst_n && regs_ingress_mark_s0) reset_marks++;
    check(pready === 1'b1, "pready low");
    check(pslverr === want_error, $sformatf(
          "pslverr %b, want %b at 0x%03x", pslverr, want_error, paddr));
    if (!rst_n || (psel && penable && !pwrite)) begin
      check(prdata === want_rdata, $sformatf(
            "prdata 0x%08x, want 0x%08x at 0x%03x", prdata, want_rdata, paddr));
    end
    check(regs_ingress_mark_s0 === want_mark, $sformatf(
          "mark %b, want %b", regs_ingress_mark_s0, want_mark));
    check(irq === want_irq, $sformatf("irq %b, want %b", irq, want_irq));
    check(regs_all_cfg === want_cfg, "active configuration differs");
    check(regs_adapt_load_write === want_load, $sformatf(
          "load write %b, want %b", regs_adapt_load_write, want_load));
    if (want_load) begin
      check(
          regs_adapt_load_filter == 2'(m_tap_filter) &&
            regs_adapt_load_index == TAP_INDEX_W'(m_tap_index) &&
            int'(regs_adapt_load_value) == want_value &&
            regs_adapt_load_imag == (paddr == offset_of(
          "TAP_IM")), "load write fields");
    end
    engine_cycle();
    if (beat_at.exists(cycle)) beat_at.delete(cycle);
    cycle++;
    ->cycle_done;
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic cycles(int count);
    repeat (count) tick();
  endtask

  task automatic idle_inputs();
    drive_psel = 0;
    drive_penable = 0;
    drive_pwrite = 0;
    drive_paddr = 12'($urandom);
    drive_pwdata = $urandom;
    drive_pstrb = 4'($urandom);
    drive_valid = 0;
    drive_update = 0;
    drive_tap_sat = 0;
    drive_out_sat = 0;
    drive_j_sat = 0;
    drive_xcorr_high = 0;
    drive_out_valid = 0;
    drive_sat_count = '0;
  endtask

  task automatic reset_block();
    idle_inputs();
    beat_at.delete();
    eng_serve_delay = 3;
    drive_rst_n = 0;
    cycles(3);
    drive_rst_n = 1;
  endtask

  // APB master: setup then access
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, output bit error,
                           input logic [3:0] strobe = 4'b1111);
    drive_psel = 1;
    drive_penable = 0;
    drive_pwrite = 1;
    drive_paddr = addr;
    drive_pwdata = data;
    drive_pstrb = strobe;
    tick();
    drive_penable = 1;
    tick();
    error = seen_pslverr;
    drive_psel = 0;
    drive_penable = 0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output bit error);
    drive_psel = 1;
    drive_penable = 0;
    drive_pwrite = 0;
    drive_paddr = addr;
    drive_pstrb = 4'b0000;
    tick();
    drive_penable = 1;
    tick();
    data = seen_prdata;
    error = seen_pslverr;
    drive_psel = 0;
    drive_penable = 0;
  endtask

  task automatic write_reg(string name, logic [31:0] data, int index = 0);
    bit error;
    apb_write(offset_of(name, index), data, error);
    check(!error, $sformatf("write of %s refused", name));
  endtask

  task automatic read_expect(string name, logic [31:0] want, int index = 0);
    logic [31:0] data;
    bit error;
    apb_read(offset_of(name, index), data, error);
    check(!error && data === want, $sformatf(
          "%s[%0d] reads 0x%08x, want 0x%08x", name, index, data, want));
  endtask

  task automatic expect_refused(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                                string what);
    bit error;
    apb_write(addr, data, error, strobe);
    check(error, $sformatf("%s: write 0x%08x to 0x%03x strobe %b accepted", what, data, addr, strobe
          ));
  endtask

  task automatic beat();
    drive_valid = 1;
    tick();
    drive_valid = 0;
  endtask

  // Legal random value of a writable register, reserved bits set at random
  function automatic logic [31:0] legal_value(string name);
    logic [31:0] data;
    data = $urandom;
    case (name)
      "CTRL":  data &= ~(field("CTRL_COMMIT_MASK") | field("CTRL_CLEAR_MASK"));
      "NTAPS": begin
        data &= ~field("NTAPS_NTAPS_MASK");
        data |= 2 * $urandom_range(0, (TAPS - 1) / 2) + 1;
      end
      "PERIOD": begin
        data &= ~field("PERIOD_UPDATE_PERIOD_MASK");
        data |= $urandom_range(U_SPEC, 65535);
      end
      "TAP_SEL": begin
        data &= ~field("TAP_SEL_INDEX_MASK");
        data |= $urandom_range(0, TAPS - 1) << field("TAP_SEL_INDEX_SHIFT");
      end
      default: ;
    endcase
    return data;
  endfunction

  // Registers a plain write and read-back covers
  function automatic bit round_trip_register(int i);
    return entry_access[i] == ACCESS_RW && entry_name[i] != "TAP_RE" && entry_name[i] != "TAP_IM";
  endfunction

  // Tests
  task automatic t_reset_values();
    logic [31:0] data;
    bit error;
    logic [11:0] holes[12] = '{
        12'h00C,
        12'h038,
        12'h03C,
        12'h04C,
        12'h074,
        12'h07C,
        12'h08C,
        12'h0FC,
        12'h200,
        12'h400,
        12'h800,
        12'hFFC
    };
    reset_block();
    drive_j.a.re = 18'sd65536;
    drive_j.a.im = '0;
    drive_j.b.re = '0;
    drive_j.b.im = '0;
    drive_mon_pow = '0;
    drive_mon_err = '0;
    drive_mon_xcorr = '0;
    for (int i = 0; i < entries; i++) begin
      logic [31:0] want = entry_reset[i];
      case (entry_name[i])
        "BUILD": want = build_value();
        "TIMING": want = timing_value();
        "NTAPS": want = TAPS;
        "TAP_RE": want = (TAPS == 1) ? TAP_ONE : 0;
        "TAP_IM": want = 0;
        "J_A_RE": want = 65536;
        "J_A_IM", "J_B_RE", "J_B_IM": want = 0;
        default: ;
      endcase
      apb_read(12'(entry_offset[i]), data, error);
      check(!error && data === want, $sformatf(
            "%s[%0d] resets to 0x%08x, want 0x%08x", entry_name[i], entry_index[i], data, want));
    end
    foreach (holes[k]) begin
      apb_read(holes[k], data, error);
      check(error && data == 0, $sformatf("hole 0x%03x reads 0x%08x err %b", holes[k], data, error
            ));
    end

    // Spot checks straight from the specification
    read_expect("ID", 32'h4C54_4845);
    read_expect("STEP", (24 << 0) | (32 << 8) | (14 << 16));
    read_expect("PERIOD", 1024);
    read_expect("MONITOR", 8);
    read_expect("XCORR_THR", 32'hFFFF_FFFF);
    read_expect("BUILD", LANES | (TAPS << 16));
    read_expect("TIMING", LATENCY_SPEC | (D_J_SPEC << 8) | (U_SPEC << 16));
    check(regs_all_cfg === reset_config(), "active configuration after reset");

    // Both tap sets start as the identity filter
    for (int set = 0; set < 2; set++) begin
      for (int f = 0; f < FILTERS; f++) begin
        for (int t = 0; t < TAPS; t++) begin
          write_reg("TAP_SEL", (t << field("TAP_SEL_INDEX_SHIFT")) | (f << field(
                    "TAP_SEL_FILTER_SHIFT")) | (set != 0 ? field("TAP_SEL_SET_MASK") : 0));
          read_expect("TAP_RE", identity_tap(f, t));
          read_expect("TAP_IM", 0);
        end
      end
    end
  endtask

  task automatic t_round_trip();
    logic [31:0] data;
    bit error;
    reset_block();
    for (int pass = 0; pass < 4; pass++) begin
      for (int i = 0; i < entries; i++) begin
        logic [31:0] value;
        if (!round_trip_register(i)) continue;
        value = legal_value(entry_name[i]);
        apb_write(12'(entry_offset[i]), value, error);
        check(!error, $sformatf("legal write 0x%08x to %s refused", value, entry_name[i]));
        apb_read(12'(entry_offset[i]), data, error);
        check(
            !error && data === (value & entry_mask[i]), $sformatf(
            "%s[%0d] reads 0x%08x after writing 0x%08x", entry_name[i], entry_index[i], data, value
            ));
      end
    end

    // Field edges
    write_reg("NTAPS", 1);
    read_expect("NTAPS", 1);
    write_reg("NTAPS", TAPS);
    read_expect("NTAPS", TAPS);
    write_reg("PERIOD", U_SPEC);
    read_expect("PERIOD", U_SPEC);
    write_reg("PERIOD", 65535);
    read_expect("PERIOD", 65535);
    write_reg("TAP_SEL", TAPS - 1);
    read_expect("TAP_SEL", TAPS - 1);

    // The write-only and self-clearing bits of CTRL
    write_reg("CTRL", field("CTRL_CLEAR_MASK"));
    read_expect("CTRL", 0);

    // Ones written to a write-one-to-clear register with nothing set leave it clear
    for (int i = 0; i < entries; i++) begin
      if (entry_access[i] != ACCESS_W1C) continue;
      apb_write(12'(entry_offset[i]), '1, error);
      check(!error, $sformatf("W1C write to %s refused", entry_name[i]));
      apb_read(12'(entry_offset[i]), data, error);
      check(!error && data == 0, $sformatf("%s reads 0x%08x", entry_name[i], data));
    end
    check(regs_all_cfg === reset_config(), "shadow writes reached the active copy");
  endtask

  task automatic snapshot(output logic [31:0] values[]);
    bit error;
    values = new[entries];
    for (int i = 0; i < entries; i++) begin
      apb_read(12'(entry_offset[i]), values[i], error);
      check(!error, $sformatf("%s[%0d] read refused", entry_name[i], entry_index[i]));
    end
  endtask

  task automatic t_errors();
    logic [31:0] old_values[];
    logic [31:0] new_values[];
    logic [31:0] data;
    bit error;
    int load_before[FILTERS][TAPS];
    string shadows[10] = '{
        "CTRL",
        "STICKY",
        "IRQ_MASK",
        "ADAPT",
        "STEP",
        "NTAPS",
        "PERIOD",
        "MONITOR",
        "XCORR_THR",
        "TAP_SEL"
    };

    reset_block();
    for (int i = 0; i < entries; i++) begin
      if (round_trip_register(i))
        apb_write(12'(entry_offset[i]), legal_value(entry_name[i]), error);
    end
    // Working set selected, with a tap that is not zero
    write_reg("TAP_SEL", (CENTRE << field("TAP_SEL_INDEX_SHIFT")));
    snapshot(old_values);
    load_before = eng_load_re;

    // Unaligned
    for (int i = 0; i < entries; i += 5) begin
      for (int low = 1; low < 4; low++) begin
        logic [11:0] addr = 12'(entry_offset[i] + low);
        expect_refused(addr, legal_value(entry_name[i]), 4'b1111, "unaligned");
        apb_read(addr, data, error);
        check(error && data == 0, $sformatf("unaligned read 0x%03x", addr));
      end
    end

    // Partial strobes
    foreach (shadows[k]) begin
      for (int strobe = 0; strobe < 15; strobe++) begin
        expect_refused(offset_of(shadows[k]), legal_value(shadows[k]) | field("CTRL_COMMIT_MASK"),
                       4'(strobe), "strobe");
      end
    end
    expect_refused(offset_of("RING", 5), $urandom, 4'b0001, "strobe");
    expect_refused(offset_of("RING", 63), $urandom, 4'b0111, "strobe");

    // Read-only
    for (int i = 0; i < entries; i++) begin
      if (entry_access[i] == ACCESS_RO)
        expect_refused(12'(entry_offset[i]), $urandom, 4'b1111, "read-only");
    end

    // Illegal values
    for (int value = 0; value < 64; value++) begin
      if (value % 2 == 0 || value > TAPS)
        expect_refused(offset_of("NTAPS"), value | ($urandom & 32'hFFFF_FFC0), 4'b1111, "NTAPS");
      if (value >= TAPS)
        expect_refused(offset_of("TAP_SEL"), value | field("TAP_SEL_SET_MASK"), 4'b1111, "INDEX");
    end
    for (int k = 0; k < 40; k++) begin
      int value = (k < 8) ? U_SPEC - 1 - k : $urandom_range(0, U_SPEC - 1);
      expect_refused(offset_of("PERIOD"), value | ($urandom & 32'hFFFF_0000), 4'b1111,
                     "UPDATE_PERIOD");
    end
    expect_refused(offset_of("PERIOD"), 0, 4'b1111, "UPDATE_PERIOD");
    expect_refused(offset_of("TAP_RE"), 32'h0012_3456, 4'b1111, "TAP_RE with SET = 0");
    expect_refused(offset_of("TAP_IM"), 32'h00FF_FFFF, 4'b1111, "TAP_IM with SET = 0");

    // Unmapped
    expect_refused(12'h00C, '1, 4'b1111, "unmapped");
    expect_refused(12'h038, '1, 4'b1111, "unmapped");
    expect_refused(12'h04C, '1, 4'b1111, "unmapped");
    expect_refused(12'h074, '1, 4'b1111, "unmapped");
    expect_refused(12'h08C, '1, 4'b1111, "unmapped");
    expect_refused(12'h200, '1, 4'b1111, "unmapped");
    expect_refused(12'hFFC, '1, 4'b1111, "unmapped");

    // A setup phase alone is no transfer
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("NTAPS");
    drive_pwdata = 0;
    drive_pstrb  = 4'b1111;
    tick();
    check(!seen_pslverr, "error in a setup phase");
    drive_psel   = 0;
    drive_pwrite = 0;

    snapshot(new_values);
    for (int i = 0; i < entries; i++) begin
      check(new_values[i] === old_values[i], $sformatf(
            "%s[%0d] changed by refused writes", entry_name[i], entry_index[i]));
    end
    check((new_values[find_entry("CTRL", 0)] & field("CTRL_COMMIT_MASK")) == 0,
          "a refused write requested a commit");
    check(eng_load_re == load_before, "a refused write reached the load set");
    check(regs_all_cfg === reset_config(), "refused writes reached the active copy");
  endtask

  task automatic t_commit_basic();
    lth_eq_cfg_t want;
    reset_block();
    want = reset_config();
    write_reg("ADAPT", 32'h7);
    want.adapt_h  = 1;
    want.adapt_j  = 1;
    want.phase_en = 1;
    write_reg("STEP", 5 | (7 << 8) | (9 << 16) | (11 << 24));
    want.mu_h = 5;
    want.mu_j = 7;
    want.mu_p = 9;
    want.ring_shift = 11;
    write_reg("NTAPS", 3);
    want.ntaps = 3;
    write_reg("PERIOD", 40000);
    want.period = 40000;
    write_reg("MONITOR", 2);
    want.mon_block = 2;
    write_reg("XCORR_THR", 32'h1234_5678);
    want.xcorr_thr = 32'h1234_5678;
    write_reg("RING", 32'hABCDE, 63);
    want.ring[63] = 20'hABCDE;
    write_reg("RING", 32'h00001, 0);
    want.ring[0] = 20'h00001;

    // Nothing moves before the commit
    beat();
    beat();
    check(regs_all_cfg === reset_config(), "active copy moved without a commit");
    read_expect("CTRL", 0);
    read_expect("STATUS", 0);

    // A beat in the access cycle of the COMMIT write does not take it
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("CTRL");
    drive_pwdata = field("CTRL_COMMIT_MASK");
    drive_pstrb  = 4'b1111;
    tick();
    drive_penable = 1;
    drive_valid   = 1;
    tick();
    check(!seen_mark, "beat in the COMMIT write cycle took the commit");
    drive_psel = 0;
    drive_penable = 0;
    drive_valid = 0;
    cycles(3);
    check(regs_all_cfg === reset_config(), "active copy moved early");
    read_expect("CTRL", field("CTRL_COMMIT_MASK"));
    read_expect("STATUS", field("STATUS_COMMIT_PENDING_MASK"));

    // The next beat takes it, visible from the next cycle
    beat();
    check(seen_mark, "beat did not take the pending commit");
    check(regs_all_cfg === reset_config(), "active copy moved in the commit cycle");
    tick();
    check(regs_all_cfg === want, "active copy after the commit");
    read_expect("CTRL", 0);
    read_expect("STATUS", 0);
    cycles(INSIDE + 4);
    check(regs_all_cfg === want, "active copy drifted");

    // A second COMMIT while one is pending changes nothing
    write_reg("NTAPS", 5);
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    beat();
    check(seen_mark, "commit not taken");
    cycles(INSIDE + 4);
    beat();
    check(!seen_mark, "a repeated COMMIT gave a second commit");
    check(regs_all_cfg.ntaps == 5, "NTAPS after the commit");
  endtask

  task automatic t_commit_inside();
    int taken;
    int last;
    reset_block();
    write_reg("MONITOR", 1);
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    beat();
    check(seen_mark, "first commit not taken");
    taken = cycle - 1;

    // A second commit waits while the marked beat is inside, on continuous beats
    write_reg("MONITOR", 2);
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    drive_valid = 1;
    while (cycle <= taken + INSIDE + 2) begin
      int now = cycle;
      tick();
      check(seen_mark == (now == taken + INSIDE + 1), $sformatf(
            "mark %b in cycle %0d after the first mark", seen_mark, now - taken));
      check(regs_all_cfg.mon_block == ((now <= taken + INSIDE + 1) ? 1 : 2), $sformatf(
            "MON_BLOCK %0d in cycle %0d after the first mark", regs_all_cfg.mon_block, now - taken
            ));
    end
    drive_valid = 0;
    last = taken + INSIDE + 1;

    // With a gap: the first beat after the window takes it
    write_reg("MONITOR", 3);
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    while (cycle < last + INSIDE + 9) tick();
    beat();
    check(seen_mark, "commit after a gap not taken");
    taken = cycle - 1;
    tick();
    check(regs_all_cfg.mon_block == 3, "third commit value");

    // Beats only inside the window, then exactly one cycle past it
    write_reg("MONITOR", 4);
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    while (cycle < taken + INSIDE) tick();
    beat();
    check(!seen_mark, "commit taken on the last cycle inside");
    beat();
    check(seen_mark, "commit not taken on the first cycle outside");
    tick();
    check(regs_all_cfg.mon_block == 4, "fourth commit value");
  endtask

  task automatic t_commit_cycle_writes();
    reset_block();

    // COMMIT written in the cycle a pending commit is taken requests another
    write_reg("NTAPS", 5);
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    write_reg("NTAPS", 7);
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("CTRL");
    drive_pwdata = field("CTRL_COMMIT_MASK") | field("CTRL_INIT_MASK");
    drive_pstrb  = 4'b1111;
    tick();
    drive_penable = 1;
    drive_valid   = 1;
    tick();
    check(seen_mark && !seen_pslverr, "commit with a CTRL write in the same cycle");
    drive_valid = 0;
    drive_psel = 0;
    drive_penable = 0;
    tick();
    check(regs_all_cfg.ntaps == 7 && !regs_all_cfg.init, "first commit took the shadows before it");
    read_expect("CTRL", field("CTRL_COMMIT_MASK") | field("CTRL_INIT_MASK"));

    // A shadow write in the cycle of the commit waits for the next one
    cycles(INSIDE + 1);
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_pstrb  = 4'b1111;
    drive_paddr  = offset_of("NTAPS");
    drive_pwdata = 9;
    tick();
    drive_penable = 1;
    drive_valid   = 1;
    tick();
    check(seen_mark, "second commit not taken");
    drive_psel = 0;
    drive_penable = 0;
    drive_valid = 0;
    tick();
    check(regs_all_cfg.ntaps == 7 && regs_all_cfg.init,
          "second commit took the write of its cycle");
    read_expect("NTAPS", 9);
    read_expect("CTRL", 0);

    // Third commit carries the late write, without INIT
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    cycles(INSIDE);
    beat();
    check(seen_mark, "third commit not taken");
    tick();
    check(regs_all_cfg.ntaps == 9 && !regs_all_cfg.init,
          "late write not carried by the next commit");

    // INIT written without COMMIT waits in the shadow
    write_reg("CTRL", field("CTRL_INIT_MASK"));
    read_expect("CTRL", field("CTRL_INIT_MASK"));
    cycles(INSIDE);
    beat();
    check(!seen_mark, "INIT alone requested a commit");
    write_reg("CTRL", field("CTRL_INIT_MASK") | field("CTRL_COMMIT_MASK"));
    beat();
    check(seen_mark, "INIT commit not taken");
    tick();
    check(regs_all_cfg.init, "INIT not carried");
    read_expect("CTRL", 0);
  endtask

  // STATUS.INIT_PENDING and COMMIT_PENDING read in every cycle from the
  // request to past the serving period end. Two passes shift the reads by
  // one cycle, so every cycle is read once.
  task automatic init_timeline(int serve_delay, int beat_offset, bit init_first);
    bit seen_init[int];
    bit seen_commit[int];
    int request;
    int taken;
    int served;
    int stop;
    logic [31:0] data;
    bit error;

    for (int phase = 0; phase < 2; phase++) begin
      reset_block();
      eng_serve_delay = serve_delay;
      if (init_first) begin
        write_reg("CTRL", field("CTRL_INIT_MASK"));
        write_reg("CTRL", field("CTRL_INIT_MASK") | field("CTRL_COMMIT_MASK"));
      end else begin
        write_reg("CTRL", field("CTRL_COMMIT_MASK"));
        write_reg("CTRL", field("CTRL_INIT_MASK"));
      end
      request = cycle - 1;
      beat_at[request+beat_offset] = 1;
      stop = request + beat_offset + INSIDE + serve_delay + 6;
      if (phase == 1) tick();
      while (cycle < stop) begin
        apb_read(offset_of("STATUS"), data, error);
        check(!error, "STATUS read refused");
        seen_init[cycle-1-request]   = (data & field("STATUS_INIT_PENDING_MASK")) != 0;
        seen_commit[cycle-1-request] = (data & field("STATUS_COMMIT_PENDING_MASK")) != 0;
      end
    end
    // Relative to the request: taken at the beat, served INSIDE + delay later
    taken  = beat_offset;
    served = taken + INSIDE + serve_delay;
    // The bus is busy with the request itself until cycle 1, so reads start at 2
    for (int c = 2; c < served + 6; c++) begin
      bit want_init = c <= served;
      bit want_commit = c <= taken;
      check(seen_init.exists(c), $sformatf("STATUS not read in cycle %0d", c));
      if (!seen_init.exists(c)) continue;
      check(seen_init[c] == want_init, $sformatf(
            "INIT_PENDING %b, want %b, %0d cycles after the request (beat +%0d, serve +%0d)",
            seen_init[c],
            want_init,
            c,
            beat_offset,
            serve_delay
            ));
      check(
          seen_commit[c] == want_commit, $sformatf(
          "COMMIT_PENDING %b, want %b, %0d cycles after the request", seen_commit[c], want_commit, c
          ));
    end
  endtask

  task automatic t_init_flow();
    init_timeline(3, 1, 0);
    init_timeline(0, 1, 0);
    init_timeline(1, 6, 1);
    init_timeline(20, 2, 0);

    // INIT written alone reads 0 in INIT_PENDING
    reset_block();
    write_reg("CTRL", field("CTRL_INIT_MASK"));
    read_expect("STATUS", 0);
    read_expect("CTRL", field("CTRL_INIT_MASK"));
    cycles(2);
    read_expect("STATUS", 0);

    // A commit without INIT does not set INIT_PENDING
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    read_expect("STATUS", field("STATUS_COMMIT_PENDING_MASK"));
    beat();
    check(seen_mark, "commit not taken");
    read_expect("STATUS", 0);

    // A CTRL write with INIT = 0 while the commit is pending withdraws it
    cycles(INSIDE);
    write_reg("CTRL", field("CTRL_INIT_MASK") | field("CTRL_COMMIT_MASK"));
    read_expect("STATUS", field("STATUS_INIT_PENDING_MASK") | field("STATUS_COMMIT_PENDING_MASK"));
    write_reg("CTRL", 0);
    read_expect("STATUS", field("STATUS_COMMIT_PENDING_MASK"));
    read_expect("CTRL", field("CTRL_COMMIT_MASK"));
    beat();
    check(seen_mark, "commit after the withdrawal not taken");
    tick();
    check(!regs_all_cfg.init, "withdrawn INIT carried by the commit");
    read_expect("STATUS", 0);

    // The engine's own pending flag shows through
    eng_pending  = 1;
    eng_serve_at = cycle + 10;
    read_expect("STATUS", field("STATUS_INIT_PENDING_MASK"));
    cycles(10);
    read_expect("STATUS", 0);
  endtask

  task automatic select_tap(int filter, int index, bit set);
    write_reg("TAP_SEL", (index << field("TAP_SEL_INDEX_SHIFT")) | (filter << field(
              "TAP_SEL_FILTER_SHIFT")) | (set ? field("TAP_SEL_SET_MASK") : 0));
  endtask

  task automatic t_taps();
    int value;
    reset_block();

    // Working taps with both signs, read through the window
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        eng_work_re[f][t] = int'(sign_extend(longint'($urandom), 24));
        eng_work_im[f][t] = int'(sign_extend(longint'($urandom), 24));
      end
    end
    eng_work_re[1][0] = -(1 << 23);
    eng_work_im[2][TAPS-1] = (1 << 23) - 1;
    for (int f = 0; f < FILTERS; f++) begin
      for (int t = 0; t < TAPS; t++) begin
        select_tap(f, t, 0);
        read_expect("TAP_RE", eng_work_re[f][t]);
        read_expect("TAP_IM", eng_work_im[f][t]);
      end
    end

    // Load-set writes take bits 23:0 and read back sign-extended
    for (int k = 0; k < 3 * TAPS; k++) begin
      int f = $urandom_range(0, FILTERS - 1);
      int t = $urandom_range(0, TAPS - 1);
      logic [31:0] re = $urandom;
      logic [31:0] im = $urandom;
      select_tap(f, t, 1);
      write_reg("TAP_RE", re);
      write_reg("TAP_IM", im);
      read_expect("TAP_RE", sign_extend(longint'(re), 24));
      read_expect("TAP_IM", sign_extend(longint'(im), 24));
      check(eng_load_re[f][t] == int'(sign_extend(longint'(re), 24
            )) && eng_load_im[f][t] == int'(sign_extend(longint'(im), 24)), $sformatf(
            "load set %0d/%0d not written", f, t));
    end
    select_tap(3, CENTRE, 1);
    write_reg("TAP_RE", 32'h0080_0000);
    read_expect("TAP_RE", 32'hFF80_0000);
    write_reg("TAP_IM", 32'hFF7F_FFFF);
    read_expect("TAP_IM", 32'h007F_FFFF);

    // The working taps stay as they were
    for (int f = 0; f < FILTERS; f++) begin
      select_tap(f, CENTRE, 0);
      read_expect("TAP_RE", eng_work_re[f][CENTRE]);
    end

    // Writes with SET = 0 are refused and reach nothing
    select_tap(0, 0, 0);
    value = eng_load_re[0][0];
    expect_refused(offset_of("TAP_RE"), 32'h0000_1234, 4'b1111, "TAP_RE with SET = 0");
    check(eng_load_re[0][0] == value, "refused tap write landed");

    // An out-of-range INDEX leaves TAP_SEL as it was
    select_tap(2, 1, 1);
    expect_refused(offset_of("TAP_SEL"), TAPS, 4'b1111, "INDEX = TAPS_MAX");
    read_expect("TAP_SEL", 1 | (2 << field("TAP_SEL_FILTER_SHIFT")) | field("TAP_SEL_SET_MASK"));

    // A read in the cycle the working tap changes returns the old value
    select_tap(1, 2, 0);
    value = eng_work_re[1][2];
    drive_psel = 1;
    drive_pwrite = 0;
    drive_paddr = offset_of("TAP_RE");
    tick();
    drive_penable = 1;
    eng_change_due = 1;
    eng_change_filter = 2'd1;
    eng_change_index = TAP_INDEX_W'(2);
    eng_change_re = value ^ 32'h0055_5555;
    tick();
    check(seen_prdata == value, "tap read in its change cycle");
    drive_psel = 0;
    drive_penable = 0;
    read_expect("TAP_RE", value ^ 32'h0055_5555);
    check(regs_all_cfg === reset_config(), "tap accesses reached the active copy");
  endtask

  task automatic t_counters();
    longint updates;
    longint sat[POLS];
    reset_block();
    updates = 0;
    sat[0]  = 0;
    sat[1]  = 0;
    for (int k = 0; k < 300; k++) begin
      drive_update = $urandom_range(0, 2) == 0;
      drive_out_valid = $urandom_range(0, 3) != 0;
      for (int p = 0; p < POLS; p++) begin
        drive_sat_count[p] = SAT_COUNT_W'($urandom_range(0, LANES));
      end
      tick();
      if (drive_update) updates++;
      if (drive_out_valid) begin
        for (int p = 0; p < POLS; p++) sat[p] += longint'(drive_sat_count[p]);
      end
    end
    idle_inputs();
    read_expect("CNT_UPDATES", 32'(updates));
    read_expect("CNT_SAT_X", 32'(sat[0]));
    read_expect("CNT_SAT_Y", 32'(sat[1]));

    // Counts without a valid output beat are ignored
    drive_sat_count = {SAT_COUNT_W'(LANES), SAT_COUNT_W'(LANES)};
    cycles(5);
    drive_sat_count = '0;
    read_expect("CNT_SAT_X", 32'(sat[0]));

    // A read in the cycle a counter counts returns the previous value
    drive_psel   = 1;
    drive_pwrite = 0;
    drive_paddr  = offset_of("CNT_SAT_Y");
    tick();
    drive_penable   = 1;
    drive_out_valid = 1;
    drive_sat_count = {SAT_COUNT_W'(1), SAT_COUNT_W'(0)};
    tick();
    check(seen_prdata == 32'(sat[1]), "counter read in its counting cycle");
    drive_out_valid = 0;
    drive_psel = 0;
    drive_penable = 0;
    read_expect("CNT_SAT_Y", 32'(sat[1] + 1));

    // CLEAR in the cycle the counters count
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("CTRL");
    drive_pwdata = field("CTRL_CLEAR_MASK");
    drive_pstrb  = 4'b1111;
    tick();
    drive_penable = 1;
    drive_out_valid = 1;
    drive_update = 1;
    drive_sat_count = {SAT_COUNT_W'(LANES), SAT_COUNT_W'(LANES)};
    tick();
    idle_inputs();
    read_expect("CNT_UPDATES", 0);
    read_expect("CNT_SAT_X", 0);
    read_expect("CNT_SAT_Y", 0);
    read_expect("CTRL", 0);
    drive_update = 1;
    tick();
    drive_update = 0;
    read_expect("CNT_UPDATES", 1);
  endtask

  // Counters are preset close to full scale in a quiet cycle, then driven
  // over the top with the largest counts the inputs take
  task automatic t_saturation();
    reset_block();
    tick();
    dut.u_stats.updates <= 32'hFFFF_FFFD;
    dut.u_stats.saturated[0] <= 32'hFFFF_FFFF - LANES - LANES / 2;
    dut.u_stats.saturated[1] <= 32'hFFFF_FFF0;
    m_updates = 64'hFFFF_FFFD;
    m_sat[0]  = 64'hFFFF_FFFF - longint'(LANES) - longint'(LANES) / 2;
    m_sat[1]  = 64'hFFFF_FFF0;
    read_expect("CNT_UPDATES", 32'hFFFF_FFFD);

    drive_update = 1;
    drive_out_valid = 1;
    drive_sat_count = {SAT_COUNT_W'(LANES), SAT_COUNT_W'(LANES)};
    tick();
    drive_update = 0;
    drive_out_valid = 0;
    read_expect("CNT_UPDATES", 32'hFFFF_FFFE);
    read_expect("CNT_SAT_X", 32'hFFFF_FFFF - LANES / 2);

    drive_update = 1;
    drive_out_valid = 1;
    cycles(4);
    idle_inputs();
    read_expect("CNT_UPDATES", 32'hFFFF_FFFF);
    read_expect("CNT_SAT_X", 32'hFFFF_FFFF);
    read_expect("CNT_SAT_Y", 32'hFFFF_FFFF);
    read_expect("STICKY", 0);

    // They stay full and clear to zero
    drive_update = 1;
    drive_out_valid = 1;
    drive_sat_count = {SAT_COUNT_W'(1), SAT_COUNT_W'(LANES)};
    cycles(3);
    idle_inputs();
    read_expect("CNT_UPDATES", 32'hFFFF_FFFF);
    read_expect("CNT_SAT_X", 32'hFFFF_FFFF);
    read_expect("CNT_SAT_Y", 32'hFFFF_FFFF);
    write_reg("CTRL", field("CTRL_CLEAR_MASK"));
    read_expect("CNT_UPDATES", 0);
    read_expect("CNT_SAT_X", 0);
    read_expect("CNT_SAT_Y", 0);
  endtask

  task automatic t_sticky_irq();
    string bit_names[4] = '{
        "STICKY_TAP_SAT_MASK",
        "STICKY_XCORR_MASK",
        "STICKY_OUT_SAT_MASK",
        "STICKY_J_SAT_MASK"
    };
    reset_block();
    for (int b = 0; b < 4; b++) begin
      drive_tap_sat = b == 0;
      drive_xcorr_high = b == 1;
      drive_out_sat = b == 2;
      drive_j_sat = b == 3;
      tick();
      idle_inputs();
      read_expect("STICKY", field(bit_names[b]));
      check(!irq, "irq with everything masked");
      write_reg("IRQ_MASK", ~field(bit_names[b]));
      tick();
      check(!irq, "irq from a masked bit");
      write_reg("IRQ_MASK", field(bit_names[b]));
      tick();
      check(irq, $sformatf("irq from %s", bit_names[b]));
      write_reg("STICKY", ~field(bit_names[b]));
      read_expect("STICKY", field(bit_names[b]));
      write_reg("STICKY", field(bit_names[b]));
      read_expect("STICKY", 0);
      check(!irq, "irq after clearing");
      write_reg("IRQ_MASK", 0);
    end

    // A clear racing a new event keeps the new one
    drive_out_sat = 1;
    drive_j_sat   = 1;
    tick();
    idle_inputs();
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("STICKY");
    drive_pwdata = '1;
    drive_pstrb  = 4'b1111;
    tick();
    drive_penable = 1;
    drive_j_sat   = 1;
    tick();
    idle_inputs();
    read_expect("STICKY", field("STICKY_J_SAT_MASK"));
    write_reg("IRQ_MASK", field("STICKY_ALL_MASK"));
    tick();
    check(irq, "irq with J_SAT set and unmasked");
    write_reg("STICKY", field("STICKY_J_SAT_MASK"));
    tick();
    check(!irq, "irq after the last clear");
  endtask

  task automatic t_tracker_values();
    reset_block();
    for (int k = 0; k < 20; k++) begin
      drive_j = 72'({$urandom, $urandom, $urandom});
      drive_mon_pow = {$urandom, $urandom};
      drive_mon_err = {$urandom, $urandom};
      drive_mon_xcorr = $urandom;
      if (k == 0) drive_j = {18'sh20000, 18'sh1FFFF, 18'sh3FFFF, 18'sh00001};
      read_expect("J_A_RE", sign_extend(longint'(drive_j.a.re), 18));
      read_expect("J_A_IM", sign_extend(longint'(drive_j.a.im), 18));
      read_expect("J_B_RE", sign_extend(longint'(drive_j.b.re), 18));
      read_expect("J_B_IM", sign_extend(longint'(drive_j.b.im), 18));
      read_expect("MON_POW_X", drive_mon_pow[0]);
      read_expect("MON_POW_Y", drive_mon_pow[1]);
      read_expect("MON_ERR_X", drive_mon_err[0]);
      read_expect("MON_ERR_Y", drive_mon_err[1]);
      read_expect("MON_XCORR", drive_mon_xcorr);
    end
    drive_j = {18'sh20000, 18'sh00000, 18'sh00000, 18'sh3FFFF};
    read_expect("J_A_RE", 32'hFFFE_0000);
    read_expect("J_B_IM", 32'hFFFF_FFFF);
  endtask

  task automatic t_reset_mid_traffic();
    reset_block();
    write_reg("IRQ_MASK", field("STICKY_ALL_MASK"));
    write_reg("NTAPS", 1);
    write_reg("CTRL", field("CTRL_COMMIT_MASK") | field("CTRL_INIT_MASK"));
    beat();
    check(seen_mark, "commit before reset not taken");
    write_reg("ADAPT", 1);
    write_reg("CTRL", field("CTRL_COMMIT_MASK"));
    drive_tap_sat = 1;
    drive_update  = 1;
    tick();
    idle_inputs();
    tick();
    check(irq, "no sticky before reset");

    // Reset with a read, beats and a write under way
    drive_rst_n = 0;
    drive_valid = 1;
    drive_psel = 1;
    drive_penable = 1;
    drive_pwrite = 0;
    drive_paddr = offset_of("ID");
    tick();
    check(seen_prdata == 0 && seen_pslverr && !irq && !seen_mark, "read in reset not refused");
    drive_pwrite = 1;
    drive_pstrb  = 4'b1111;
    drive_paddr  = offset_of("TIMING");
    tick();
    check(seen_pslverr && !seen_mark, "write in reset not refused");

    // Setup in the last reset cycle, access and a beat right after release
    drive_paddr   = offset_of("MONITOR");
    drive_pwdata  = 5;
    drive_penable = 0;
    tick();
    check(seen_prdata == 0 && !seen_pslverr && !seen_mark, "setup phase in reset");
    drive_rst_n   = 1;
    drive_penable = 1;
    tick();
    check(!seen_pslverr && !seen_mark, "first cycle after reset");
    drive_valid   = 0;
    drive_paddr   = offset_of("CTRL");
    drive_pwdata  = field("CTRL_COMMIT_MASK");
    drive_penable = 0;
    tick();
    drive_penable = 1;
    tick();
    drive_psel = 0;
    drive_penable = 0;
    check(regs_all_cfg === reset_config(), "configuration after reset");
    read_expect("MONITOR", 5);
    read_expect("NTAPS", TAPS);
    read_expect("CNT_UPDATES", 0);
    read_expect("STICKY", 0);
    read_expect("STATUS", field("STATUS_COMMIT_PENDING_MASK"));
    beat();
    check(seen_mark, "commit after reset not taken");
    tick();
    check(regs_all_cfg.mon_block == 5 && regs_all_cfg.ntaps == NTAPS_W'(TAPS),
          "commit after reset");
  endtask

  task automatic t_access_in_reset();
    logic [31:0] data;
    bit error;
    int marks_before;
    reg_write_t writes[$];
    logic [11:0] reads[$];

    // Legal values away from reset, reset values from the specification
    writes.push_back('{"ADAPT", 0, 32'h7, 32'h0});
    writes.push_back('{"CTRL", 0, 32'h103, 32'h0});
    writes.push_back('{"IRQ_MASK", 0, 32'hF, 32'h0});
    writes.push_back('{"STEP", 0, 32'h030B_1405, (24 << 0) | (32 << 8) | (14 << 16)});
    writes.push_back('{"NTAPS", 0, 32'h1, TAPS});
    writes.push_back('{"PERIOD", 0, U_SPEC, 32'd1024});
    writes.push_back('{"MONITOR", 0, 32'h3, 32'h8});
    writes.push_back('{"XCORR_THR", 0, 32'h1234_5678, 32'hFFFF_FFFF});
    writes.push_back('{"STICKY", 0, 32'hF, 32'h0});
    writes.push_back('{"RING", 0, 32'hF_FFFF, 32'h0});
    writes.push_back('{"RING", 31, 32'h5_A5A5, 32'h0});
    writes.push_back('{"RING", 63, 32'h1, 32'h0});
    writes.push_back('{"TAP_SEL", 0, 32'h1000 | (1 << 8) | CENTRE, 32'h0});
    writes.push_back('{"TAP_RE", 0, 32'h00A_BCDE, 32'h0});
    writes.push_back('{"TAP_IM", 0, 32'h0F_EDCB, 32'h0});

    reset_block();
    foreach (writes[k]) write_reg(writes[k].name, writes[k].data, writes[k].index);
    read_expect("STATUS", 32'h3);

    // Reset with a commit pending and beats arriving
    drive_rst_n = 0;
    drive_valid = 1;
    marks_before = reset_marks;
    tick();
    foreach (writes[k]) begin
      apb_write(offset_of(writes[k].name, writes[k].index), writes[k].data, error);
      check(error, $sformatf("write of %s[%0d] in reset not refused", writes[k].name,
                             writes[k].index));
    end
    apb_write(offset_of("ID"), 32'h0, error);
    check(error, "write of ID in reset not refused");
    apb_write(offset_of("ADAPT"), 32'h7, error, 4'b0011);
    check(error, "partial write in reset not refused");

    foreach (writes[k]) reads.push_back(offset_of(writes[k].name, writes[k].index));
    foreach (entry_name[i]) if (entry_access[i] == ACCESS_RO) reads.push_back(12'(entry_offset[i]));
    reads.push_back(12'h00C);
    reads.push_back(12'h022);
    foreach (reads[k]) begin
      apb_read(reads[k], data, error);
      check(error && data == 0, $sformatf("read of 0x%03x in reset: 0x%08x err %b", reads[k],
                                          data, error));
    end
    check(reset_marks == marks_before, "mark in reset");

    // Read set up in the last reset cycle, access right after release
    drive_psel = 1;
    drive_penable = 0;
    drive_pwrite = 0;
    drive_paddr = offset_of("XCORR_THR");
    tick();
    drive_rst_n = 1;
    drive_valid = 0;
    drive_penable = 1;
    tick();
    check(!seen_pslverr && seen_prdata == 32'hFFFF_FFFF, $sformatf(
          "read in the first cycle after reset: 0x%08x err %b", seen_prdata, seen_pslverr));
    drive_psel = 0;
    drive_penable = 0;

    // Nothing written in reset stayed
    foreach (writes[k]) read_expect(writes[k].name, writes[k].reset, writes[k].index);
    read_expect("STATUS", 0);
    check(regs_all_cfg === reset_config(), "configuration after reset");

    // Load set back to the identity filter
    write_reg("TAP_SEL", 32'h1000 | (1 << 8) | CENTRE);
    read_expect("TAP_RE", 0);
    read_expect("TAP_IM", 0);
    write_reg("TAP_SEL", 32'h1000 | CENTRE);
    read_expect("TAP_RE", TAP_ONE);
    read_expect("TAP_IM", 0);
  endtask

  task automatic t_random();
    bit error;
    logic [31:0] data;
    int refused;
    int read_ones;
    int marks_before;
    marks_before = marks;
    refused = 0;
    read_ones = 0;
    reset_block();
    for (int step = 0; step < 4000; step++) begin
      int choice = $urandom_range(0, 99);
      drive_valid = $urandom_range(0, 3) != 0;
      drive_update = $urandom_range(0, 20) == 0;
      drive_tap_sat = $urandom_range(0, 40) == 0;
      drive_out_sat = $urandom_range(0, 40) == 0;
      drive_j_sat = $urandom_range(0, 40) == 0;
      drive_xcorr_high = $urandom_range(0, 40) == 0;
      drive_out_valid = 1'($urandom_range(0, 1));
      drive_sat_count = {
        SAT_COUNT_W'($urandom_range(0, LANES)), SAT_COUNT_W'($urandom_range(0, LANES))
      };
      drive_j = 72'({$urandom, $urandom, $urandom});
      drive_mon_pow = {$urandom, $urandom};
      if ($urandom_range(0, 200) == 0) eng_serve_delay = $urandom_range(0, 40);
      if (choice < 30) begin
        int i = $urandom_range(0, entries - 1);
        apb_read(12'(entry_offset[i]), data, error);
      end else if (choice < 70) begin
        int i = $urandom_range(0, entries - 1);
        logic [31:0] value = ($urandom_range(0, 3) == 0) ? $urandom : legal_value(entry_name[i]);
        if (entry_name[i] == "CTRL") value = $urandom & 32'h0000_0103;
        apb_write(12'(entry_offset[i]), value, error, ($urandom_range(0, 9
                  ) == 0) ? 4'($urandom) : 4'b1111);
      end else if (choice < 75) begin
        apb_write(12'($urandom), $urandom, error, 4'($urandom));
      end else if (choice < 80) begin
        apb_read(12'($urandom), data, error);
      end else begin
        tick();
      end
      if (choice < 80 && error) refused++;
      if (choice < 30 && data != 0) read_ones++;
    end
    idle_inputs();
    cycles(INSIDE + 2);

    // The run must have met errors, data and commits
    check(refused > 0 && read_ones > 0 && marks > marks_before, $sformatf(
          "random run too thin: %0d refused, %0d reads with ones, %0d marks",
          refused,
          read_ones,
          marks - marks_before
          ));
  endtask

  task automatic run(string name);
    int errors_before = errors;
    int checks_before = checks;
    test_name = name;
    case (name)
      "reset_values": t_reset_values();
      "round_trip": t_round_trip();
      "errors": t_errors();
      "commit_basic": t_commit_basic();
      "commit_inside": t_commit_inside();
      "commit_cycle_writes": t_commit_cycle_writes();
      "init_flow": t_init_flow();
      "taps": t_taps();
      "counters": t_counters();
      "saturation": t_saturation();
      "sticky_irq": t_sticky_irq();
      "tracker_values": t_tracker_values();
      "reset_mid_traffic": t_reset_mid_traffic();
      "access_in_reset": t_access_in_reset();
      "random": t_random();
      default: fail("unknown test");
    endcase
    if (checks == checks_before) fail("no checks ran");
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  initial begin
    static
    string
    tests[15] = '{
        "reset_values",
        "round_trip",
        "errors",
        "commit_basic",
        "commit_inside",
        "commit_cycle_writes",
        "init_flow",
        "taps",
        "counters",
        "saturation",
        "sticky_irq",
        "tracker_values",
        "reset_mid_traffic",
        "access_in_reset",
        "random"
    };
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    entries = hdr_count();
    entry_name = new[entries];
    entry_index = new[entries];
    entry_offset = new[entries];
    entry_reset = new[entries];
    entry_mask = new[entries];
    entry_access = new[entries];
    for (int i = 0; i < entries; i++) begin
      entry_name[i]   = hdr_name(i);
      entry_index[i]  = hdr_index(i);
      entry_offset[i] = hdr_offset(i);
      entry_reset[i]  = hdr_reset(i);
      entry_mask[i]   = hdr_mask(i);
      entry_access[i] = hdr_access(i);
    end

    drive_rst_n = 0;
    drive_j = '0;
    drive_mon_pow = '0;
    drive_mon_err = '0;
    drive_mon_xcorr = '0;
    eng_serve_delay = 3;
    idle_inputs();
    model_reset();
    engine_reset();

    $display("build LANES=%0d seed %0d", LANES, seed);
    foreach (tests[k]) run(tests[k]);
    $display("RESULT %0d passed %0d failed", passed, failed);
    $finish;
  end

endmodule
