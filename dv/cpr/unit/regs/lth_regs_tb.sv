// Unit testbench of lth_regs, checked every cycle against a register model
module lth_regs_tb #(
    parameter int LANES = 128,
    parameter bit HAS_ML = 1'b1,
    parameter bit HAS_CROSS = 1'b1,
    parameter bit HAS_TRACKER = 1'b1,
    parameter int OUT_DELAY = 54
);

  import lth_pkg::*;

  import "DPI-C" function int hdr_count();
  import "DPI-C" function string hdr_name(input int i);
  import "DPI-C" function int hdr_index(input int i);
  import "DPI-C" function int hdr_offset(input int i);
  import "DPI-C" function int hdr_reset(input int i);
  import "DPI-C" function int hdr_mask(input int i);
  import "DPI-C" function int hdr_access(input int i);
  import "DPI-C" function int hdr_tracker_only(input int i);
  import "DPI-C" function int hdr_field(input string name);

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_W1C = 2;
  localparam longint FULL = 64'hFFFF_FFFF;
  localparam int LANES_LOG2 = $clog2(LANES);
  localparam int N1_LIMIT = (2 * LANES - 1 < 255) ? 2 * LANES - 1 : 255;
  localparam int N2_LIMIT = (2 * LANES - 1 < 63) ? 2 * LANES - 1 : 63;
  localparam int KI_LOW = LANES_LOG2 + 3;
  localparam int KP_LOW = (LANES_LOG2 - 2 > 1) ? LANES_LOG2 - 2 : 1;

  // Ports
  logic clk;
  logic rst_n;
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
  logic in_valid;
  logic in_frame_start;
  logic regs_ingress_mark_s0;
  lth_cfg_t regs_all_cfg;
  logic [FREQ_W-1:0] tracker_regs_freq_s2;
  logic tracker_regs_lock_s2;
  logic tracker_regs_sat_s2;
  logic tracker_regs_unlock_s2;
  logic slip_regs_valid_s52;
  logic slip_regs_mark_s52;
  lth_pol_stats_t [POLS-1:0] slip_regs_stats_s52;
  logic irq;

  lth_regs #(
      .LANES      (LANES),
      .HAS_ML     (HAS_ML),
      .HAS_CROSS  (HAS_CROSS),
      .HAS_TRACKER(HAS_TRACKER)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .in_valid              (in_valid),
      .in_frame_start        (in_frame_start),
      .regs_ingress_mark_s0  (regs_ingress_mark_s0),
      .regs_all_cfg          (regs_all_cfg),
      .tracker_regs_freq_s2  (tracker_regs_freq_s2),
      .tracker_regs_lock_s2  (tracker_regs_lock_s2),
      .tracker_regs_sat_s2   (tracker_regs_sat_s2),
      .tracker_regs_unlock_s2(tracker_regs_unlock_s2),
      .slip_regs_valid_s52   (slip_regs_valid_s52),
      .slip_regs_mark_s52    (slip_regs_mark_s52),
      .slip_regs_stats_s52   (slip_regs_stats_s52),
      .irq                   (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Header table
  int entries;
  string entry_name[];
  int entry_index[];
  int entry_offset[];
  int entry_reset[];
  int entry_mask[];
  int entry_access[];
  int entry_tracker[];

  // Drive state for the next cycle
  logic drive_rst_n;
  logic drive_psel;
  logic drive_penable;
  logic drive_pwrite;
  logic [11:0] drive_paddr;
  logic [31:0] drive_pwdata;
  logic [3:0] drive_pstrb;
  logic drive_valid;
  logic drive_frame_start;
  logic [FREQ_W-1:0] drive_freq;
  logic drive_lock;
  logic drive_sat;
  logic drive_unlock;
  bit stats_fixed;
  lth_pol_stats_t [POLS-1:0] stats_value;

  // Output presentation line
  bit pipe_valid[OUT_DELAY];
  bit pipe_mark[OUT_DELAY];

  // Observed in the last cycle
  logic [31:0] seen_prdata;
  logic seen_pslverr;
  logic seen_mark;
  longint cycle;

  // Results
  int errors;
  int checks;
  int passed;
  int failed;
  string test_name;

  // Register model
  lth_cfg_t m_shadow;
  lth_cfg_t m_active;
  bit m_pending;
  bit m_inside;
  bit [STATUS_W-1:0] m_status;
  bit [STATUS_W-1:0] m_irq_mask;
  bit [4:0] m_var_log2;
  longint m_count[POLS][3];
  longint m_var[POLS];
  longint m_acc[POLS];
  longint m_beats;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("  FAIL %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int field(string name);
    return hdr_field(name);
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

  // The entry at an address as this build maps it, or -1
  function automatic int decode(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return -1;
    for (int i = 0; i < entries; i++) begin
      if (12'(entry_offset[i]) == addr) begin
        if (entry_tracker[i] != 0 && !HAS_TRACKER) return -1;
        return i;
      end
    end
    return -1;
  endfunction

  // Reset value and readable bits as this build shows them
  function automatic logic [31:0] build_value();
    return (32'(LANES) << field("BUILD_LANES_SHIFT")) |
        (32'(HAS_TRACKER) << field("BUILD_HAS_TRACKER_SHIFT")) |
        (32'(HAS_CROSS) << field("BUILD_HAS_CROSS_SHIFT")) |
        (32'(HAS_ML) << field("BUILD_HAS_ML_SHIFT"));
  endfunction

  function automatic logic [31:0] readable_mask(int i);
    logic [31:0] mask = entry_mask[i];
    if (entry_name[i] == "CTRL" && !HAS_TRACKER) mask &= ~field("CTRL_PRELOAD_MASK");
    if (entry_name[i] == "MODE" && !HAS_TRACKER) mask &= ~field("MODE_TRK_EN_MASK");
    if (entry_name[i] == "WINDOW" && !HAS_ML) mask &= ~field("WINDOW_N2_MASK");
    return mask;
  endfunction

  // Reset configuration, with the window lengths clamped for small builds
  function automatic lth_cfg_t reset_config();
    lth_cfg_t c;
    c.mod = LTH_QAM16;
    c.joint = 1'b0;
    c.trk_en = 1'b0;
    c.preload_req = 1'b0;
    c.n1 = 8'd17;
    c.n2 = 6'd15;
    c.spacing = 14'd1024;
    c.rshift = 3'd4;
    c.ki = 5'd10;
    c.kp = 5'd0;
    c.preload = 16'sd0;
    c.lock_thr = 16'd30000;
    c.vote = 3'd2;
    c.weights = '0;
    c.pilot_seq = '0;
    if (c.n1 > 2 * LANES - 1) c.n1 = 8'(2 * LANES - 1);
    if (c.n2 > 2 * LANES - 1) c.n2 = 6'(2 * LANES - 1);
    return c;
  endfunction

  function automatic logic [31:0] reset_value(int i);
    if (entry_name[i] == "BUILD") return build_value();
    // Small builds clamp the window reset values to their limits
    if (entry_name[i] == "WINDOW") begin
      logic [31:0] value = entry_reset[i];
      int n1 = (value & field("WINDOW_N1_MASK")) >> field("WINDOW_N1_SHIFT");
      int n2 = (value & field("WINDOW_N2_MASK")) >> field("WINDOW_N2_SHIFT");
      if (n1 > N1_LIMIT) n1 = N1_LIMIT;
      if (n2 > N2_LIMIT) n2 = N2_LIMIT;
      value = (32'(n1) << field("WINDOW_N1_SHIFT")) | (32'(n2) << field("WINDOW_N2_SHIFT"));
      return value & readable_mask(i);
    end
    return entry_reset[i] & ((entry_access[i] == ACCESS_RO) ? '1 : readable_mask(i));
  endfunction

  // Legality of a write value, from the field ranges
  function automatic bit legal(string name, logic [31:0] data);
    int n1;
    int n2;
    int ki;
    int kp;
    int vote;
    n1   = (data & field("WINDOW_N1_MASK")) >> field("WINDOW_N1_SHIFT");
    n2   = (data & field("WINDOW_N2_MASK")) >> field("WINDOW_N2_SHIFT");
    ki   = (data & field("LOOP_KI_MASK")) >> field("LOOP_KI_SHIFT");
    kp   = (data & field("LOOP_KP_MASK")) >> field("LOOP_KP_SHIFT");
    vote = data & field("VOTE_VALUE_MASK");
    case (name)
      "MODE": begin
        int modulation = (data & field("MODE_MOD_MASK")) >> field("MODE_MOD_SHIFT");
        if (!HAS_CROSS && (modulation == 1 || modulation == 3)) return 0;
        if (!HAS_TRACKER && (data & field("MODE_TRK_EN_MASK")) != 0) return 0;
        return 1;
      end
      "WINDOW": begin
        if (n1 % 2 == 0 || n1 > N1_LIMIT) return 0;
        if (HAS_ML && (n2 % 2 == 0 || n2 > N2_LIMIT)) return 0;
        return 1;
      end
      "SLICER":
      return ((data & field(
          "SLICER_SPACING_MASK"
      )) >> field(
          "SLICER_SPACING_SHIFT"
      )) >= field(
          "SLICER_SPACING_MIN"
      );
      "LOOP":
      return ki >= KI_LOW && ki <= field(
          "LOOP_SHIFT_MAX"
      ) && (kp == 0 || (kp >= KP_LOW && kp <= field(
          "LOOP_SHIFT_MAX"
      )));
      "VOTE": return vote >= field("VOTE_MIN") && vote <= field("VOTE_MAX");
      "VAR_CTRL": return (data & field("VAR_CTRL_VAR_LOG2_MASK")) <= field("VAR_CTRL_VAR_LOG2_MAX");
      default: return 1;
    endcase
  endfunction

  // Model: register read
  function automatic logic [31:0] model_read(int i);
    string name = entry_name[i];
    int index = entry_index[i];
    logic [31:0] value = '0;
    case (name)
      "ID": value = field("ID_VALUE");
      "BUILD": value = build_value();
      "TIMING": value = entry_reset[i];
      "CTRL": begin
        if (m_pending) value |= field("CTRL_COMMIT_MASK");
        if (m_shadow.preload_req) value |= field("CTRL_PRELOAD_MASK");
      end
      "MODE": begin
        value = 32'(m_shadow.mod) << field("MODE_MOD_SHIFT");
        if (m_shadow.joint) value |= field("MODE_JOINT_MASK");
        if (m_shadow.trk_en) value |= field("MODE_TRK_EN_MASK");
      end
      "WINDOW": begin
        value = 32'(m_shadow.n1) << field("WINDOW_N1_SHIFT");
        if (HAS_ML) value |= 32'(m_shadow.n2) << field("WINDOW_N2_SHIFT");
      end
      "SLICER":
      value = (32'(m_shadow.spacing) << field("SLICER_SPACING_SHIFT")) |
          (32'(m_shadow.rshift) << field("SLICER_RSHIFT_SHIFT"));
      "LOOP":
      value = (32'(m_shadow.ki) << field("LOOP_KI_SHIFT")) |
          (32'(m_shadow.kp) << field("LOOP_KP_SHIFT"));
      "PRELOAD": value = 32'(unsigned'(m_shadow.preload));
      "LOCK_THR": value = 32'(m_shadow.lock_thr);
      "VOTE": value = 32'(m_shadow.vote);
      "STATUS": value = 32'(m_status);
      "IRQ_MASK": value = 32'(m_irq_mask);
      "VAR_CTRL": value = 32'(m_var_log2);
      "FREQ": begin
        value = 32'(tracker_regs_freq_s2);
        if (tracker_regs_lock_s2) value |= field("FREQ_LOCK_MASK");
      end
      "WEIGHT": value = 32'(m_shadow.weights[index]);
      "PILOT_SEQ": value = 32'(m_shadow.pilot_seq[index]);
      "SLIP_CNT": value = 32'(m_count[index][0]);
      "PILOT_CNT": value = 32'(m_count[index][1]);
      "PILOT_ERR": value = 32'(m_count[index][2]);
      "VAR": value = 32'(m_var[index]);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic void model_reset();
    m_shadow = reset_config();
    m_active = reset_config();
    m_pending = 0;
    m_inside = 0;
    m_status = '0;
    m_irq_mask = '0;
    m_var_log2 = 5'd10;
    m_beats = 0;
    for (int p = 0; p < POLS; p++) begin
      m_var[p] = 0;
      m_acc[p] = 0;
      for (int k = 0; k < 3; k++) m_count[p][k] = 0;
    end
  endfunction

  // Model: one cycle. Returns what the ports must show and moves the state to
  // the end of the cycle.
  task automatic model_cycle(output logic [31:0] rdata, output bit error, output bit mark,
                             output bit irq_out, output lth_cfg_t cfg);
    int i;
    bit access;
    bit write_ok;
    bit clear;
    bit leaving;
    logic [STATUS_W-1:0] events;
    logic [STATUS_W-1:0] cleared;
    lth_cfg_t shadow_next;
    string name;
    longint period;

    // An access phase in reset is refused and reads zero
    if (!rst_n) begin
      model_reset();
      rdata = '0;
      error = psel && penable;
      mark = 0;
      irq_out = 0;
      cfg = m_active;
      return;
    end

    irq_out = |(m_status & m_irq_mask);
    cfg = m_active;
    mark = in_valid && in_frame_start && m_pending && !m_inside;
    leaving = slip_regs_valid_s52 && slip_regs_mark_s52;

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
    write_ok = access && pwrite && !error;

    period = longint'(1) << m_var_log2;

    // Commit
    shadow_next = m_shadow;
    if (mark) begin
      m_active = m_shadow;
      shadow_next.preload_req = 0;
      m_pending = 0;
      m_inside = 1;
    end
    if (leaving) m_inside = 0;

    // Writes
    clear   = 0;
    cleared = '0;
    if (write_ok) begin
      case (name)
        "CTRL": begin
          if (pwdata & field("CTRL_COMMIT_MASK")) m_pending = 1;
          if (HAS_TRACKER) shadow_next.preload_req = (pwdata & field("CTRL_PRELOAD_MASK")) != 0;
          clear = (pwdata & field("CTRL_CLEAR_STATS_MASK")) != 0;
        end
        "MODE": begin
          shadow_next.mod =
              lth_mod_e'((pwdata & field("MODE_MOD_MASK")) >> field("MODE_MOD_SHIFT"));
          shadow_next.joint = (pwdata & field("MODE_JOINT_MASK")) != 0;
          if (HAS_TRACKER) shadow_next.trk_en = (pwdata & field("MODE_TRK_EN_MASK")) != 0;
        end
        "WINDOW": begin
          shadow_next.n1 = 8'((pwdata & field("WINDOW_N1_MASK")) >> field("WINDOW_N1_SHIFT"));
          if (HAS_ML)
            shadow_next.n2 = 6'((pwdata & field("WINDOW_N2_MASK")) >> field("WINDOW_N2_SHIFT"));
        end
        "SLICER": begin
          shadow_next.spacing =
              14'((pwdata & field("SLICER_SPACING_MASK")) >> field("SLICER_SPACING_SHIFT"));
          shadow_next.rshift =
              3'((pwdata & field("SLICER_RSHIFT_MASK")) >> field("SLICER_RSHIFT_SHIFT"));
        end
        "LOOP": begin
          shadow_next.ki = 5'((pwdata & field("LOOP_KI_MASK")) >> field("LOOP_KI_SHIFT"));
          shadow_next.kp = 5'((pwdata & field("LOOP_KP_MASK")) >> field("LOOP_KP_SHIFT"));
        end
        "PRELOAD": shadow_next.preload = 16'(pwdata & field("PRELOAD_VALUE_MASK"));
        "LOCK_THR": shadow_next.lock_thr = 16'(pwdata & field("LOCK_THR_VALUE_MASK"));
        "VOTE": shadow_next.vote = 3'(pwdata & field("VOTE_VALUE_MASK"));
        "STATUS": cleared = STATUS_W'(pwdata & field("STATUS_ALL_MASK"));
        "IRQ_MASK": m_irq_mask = STATUS_W'(pwdata & field("STATUS_ALL_MASK"));
        "VAR_CTRL": m_var_log2 = 5'(pwdata & field("VAR_CTRL_VAR_LOG2_MASK"));
        "WEIGHT": shadow_next.weights[entry_index[i]] = 8'(pwdata & field("WEIGHT_VALUE_MASK"));
        "PILOT_SEQ":
        shadow_next.pilot_seq[entry_index[i]] = 2'(pwdata & field("PILOT_SEQ_VALUE_MASK"));
        default: ;
      endcase
    end
    m_shadow = shadow_next;

    // Statistics, with the period length as it stood at the start of the cycle
    events   = '0;
    if (slip_regs_valid_s52) begin
      for (int p = 0; p < POLS; p++) begin
        if (slip_regs_stats_s52[p].slips != 0) events[ST_SLIP] = 1;
        if (slip_regs_stats_s52[p].dense) events[ST_PILOT_DENSE] = 1;
      end
    end
    if (HAS_TRACKER && tracker_regs_sat_s2) events[ST_TRK_SAT] = 1;
    if (HAS_TRACKER && tracker_regs_unlock_s2) events[ST_TRK_UNLOCK] = 1;
    if (clear) begin
      m_beats = 0;
      for (int p = 0; p < POLS; p++) begin
        m_var[p] = 0;
        m_acc[p] = 0;
        for (int k = 0; k < 3; k++) m_count[p][k] = 0;
      end
    end else if (slip_regs_valid_s52) begin
      m_beats++;
      for (int p = 0; p < POLS; p++) begin
        longint increment[3];
        increment[0] = slip_regs_stats_s52[p].slips;
        increment[1] = slip_regs_stats_s52[p].pilots;
        increment[2] = slip_regs_stats_s52[p].errors;
        for (int k = 0; k < 3; k++) begin
          longint total = m_count[p][k] + increment[k];
          if (total > FULL) events[ST_CNT_SAT] = 1;
          m_count[p][k] = (total > FULL) ? FULL : total;
        end
        m_acc[p] += slip_regs_stats_s52[p].var_term;
        if (m_acc[p] > FULL) m_acc[p] = FULL;
      end
      if (m_beats >= period) begin
        for (int p = 0; p < POLS; p++) begin
          m_var[p] = m_acc[p];
          m_acc[p] = 0;
        end
        m_beats = 0;
      end
    end
    m_status = (m_status & ~cleared) | events;
  endtask

  // Every cycle: drive, compare, step the model. This is the only process
  // that moves the model, so Verilator inlines it once.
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
    lth_cfg_t want_cfg;

    @(negedge clk);
    rst_n = drive_rst_n;
    psel = drive_psel;
    penable = drive_penable;
    pwrite = drive_pwrite;
    paddr = drive_paddr;
    pwdata = drive_pwdata;
    pstrb = drive_pstrb;
    pprot = 3'($urandom);
    in_valid = drive_valid;
    in_frame_start = drive_frame_start;
    tracker_regs_freq_s2 = drive_freq;
    tracker_regs_lock_s2 = drive_lock;
    tracker_regs_sat_s2 = drive_sat;
    tracker_regs_unlock_s2 = drive_unlock;
    slip_regs_valid_s52 = pipe_valid[OUT_DELAY-1] && drive_rst_n;
    slip_regs_mark_s52 = pipe_mark[OUT_DELAY-1] && drive_rst_n;
    for (int p = 0; p < POLS; p++) begin
      slip_regs_stats_s52[p] = stats_fixed ? stats_value[p] : random_stats();
    end
    #1;

    model_cycle(want_rdata, want_error, want_mark, want_irq, want_cfg);
    seen_prdata = prdata;
    seen_pslverr = pslverr;
    seen_mark = regs_ingress_mark_s0;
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

    // The bench's own output line, fed from the model's mark
    for (int k = OUT_DELAY - 1; k > 0; k--) begin
      pipe_valid[k] = pipe_valid[k-1] && drive_rst_n;
      pipe_mark[k]  = pipe_mark[k-1] && drive_rst_n;
    end
    pipe_valid[0] = drive_valid && drive_rst_n;
    pipe_mark[0]  = want_mark;
    cycle++;
    ->cycle_done;
  end

  task automatic tick();
    @(cycle_done);
  endtask

  function automatic lth_pol_stats_t random_stats();
    lth_pol_stats_t stats;
    stats.slips = ($urandom_range(0, 7) == 0) ? 4'($urandom_range(1, 8)) : 4'd0;
    stats.pilots = 4'($urandom_range(0, 8));
    stats.errors = 4'($urandom_range(0, 32'(stats.pilots)));
    stats.var_term = VAR_TERM_W'($urandom);
    stats.dense = $urandom_range(0, 15) == 0;
    return stats;
  endfunction

  task automatic idle_inputs();
    drive_psel = 0;
    drive_penable = 0;
    drive_pwrite = 0;
    drive_paddr = 12'($urandom);
    drive_pwdata = $urandom;
    drive_pstrb = 4'($urandom);
    drive_valid = 0;
    drive_frame_start = 0;
    drive_sat = 0;
    drive_unlock = 0;
  endtask

  task automatic cycles(int count);
    repeat (count) tick();
  endtask

  task automatic reset_block();
    idle_inputs();
    stats_fixed = 0;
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

  task automatic write_ok(string name, logic [31:0] data, int index = 0);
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

  // Legal random value of a writable register, reserved bits set at random
  function automatic logic [31:0] legal_value(string name);
    logic [31:0] data;
    int n1;
    int n2;
    int ki;
    int kp;
    data = $urandom;
    case (name)
      "CTRL":  data &= ~(field("CTRL_COMMIT_MASK") | field("CTRL_CLEAR_STATS_MASK"));
      "MODE": begin
        if (!HAS_CROSS) data &= ~(1 << field("MODE_MOD_SHIFT"));
        if (!HAS_TRACKER) data &= ~field("MODE_TRK_EN_MASK");
      end
      "WINDOW": begin
        n1 = 2 * $urandom_range(0, (N1_LIMIT - 1) / 2) + 1;
        n2 = 2 * $urandom_range(0, (N2_LIMIT - 1) / 2) + 1;
        data &= ~(field("WINDOW_N1_MASK") | field("WINDOW_N2_MASK"));
        data |= (n1 << field("WINDOW_N1_SHIFT"));
        data |= HAS_ML ? (n2 << field("WINDOW_N2_SHIFT")) : ($urandom & field("WINDOW_N2_MASK"));
      end
      "SLICER": begin
        data &= ~field("SLICER_SPACING_MASK");
        data |= $urandom_range(field("SLICER_SPACING_MIN"), 16383) << field("SLICER_SPACING_SHIFT");
      end
      "LOOP": begin
        ki = $urandom_range(KI_LOW, field("LOOP_SHIFT_MAX"));
        kp = $urandom_range(0, 1) ? 0 : $urandom_range(KP_LOW, field("LOOP_SHIFT_MAX"));
        data &= ~(field("LOOP_KI_MASK") | field("LOOP_KP_MASK"));
        data |= (ki << field("LOOP_KI_SHIFT")) | (kp << field("LOOP_KP_SHIFT"));
      end
      "VOTE": begin
        data &= ~field("VOTE_VALUE_MASK");
        data |= $urandom_range(field("VOTE_MIN"), field("VOTE_MAX"));
      end
      "VAR_CTRL": begin
        data &= ~field("VAR_CTRL_VAR_LOG2_MASK");
        data |= $urandom_range(0, field("VAR_CTRL_VAR_LOG2_MAX"));
      end
      default: ;
    endcase
    return data;
  endfunction

  // Tests
  task automatic t_reset_values();
    logic [31:0] data;
    bit error;
    logic [11:0] holes[10] = '{
        12'h00C,
        12'h03C,
        12'h044,
        12'h07C,
        12'h210,
        12'h21C,
        12'h230,
        12'h3FC,
        12'h400,
        12'hFFC
    };
    drive_freq = 16'hA5C3;
    drive_lock = 1;
    reset_block();
    for (int i = 0; i < entries; i++) begin
      logic [31:0] want = reset_value(i);
      if (entry_name[i] == "FREQ") want = 32'hA5C3 | field("FREQ_LOCK_MASK");
      apb_read(12'(entry_offset[i]), data, error);
      if (entry_tracker[i] != 0 && !HAS_TRACKER) begin
        check(error && data == 0, $sformatf("%s not refused without the tracker", entry_name[i]));
      end else begin
        check(!error && data === want, $sformatf(
              "%s[%0d] resets to 0x%08x, want 0x%08x", entry_name[i], entry_index[i], data, want));
      end
    end
    foreach (holes[k]) begin
      apb_read(holes[k], data, error);
      check(error && data == 0, $sformatf("hole 0x%03x reads 0x%08x err %b", holes[k], data, error
            ));
    end
    check((build_value() >> field("BUILD_LANES_SHIFT")) == LANES, "BUILD.LANES");
    check((reset_value(find_entry("TIMING", 0)) & field("TIMING_LATENCY_MASK")) == 54,
          "TIMING.LATENCY");
    check((reset_value(find_entry("TIMING", 0)) & field("TIMING_D_MASK")) >> field("TIMING_D_SHIFT"
          ) == 32, "TIMING.D");
  endtask

  task automatic t_round_trip();
    logic [31:0] data;
    bit error;
    reset_block();
    for (int pass = 0; pass < 4; pass++) begin
      for (int i = 0; i < entries; i++) begin
        logic [31:0] value;
        if (entry_access[i] != ACCESS_RW || decode(12'(entry_offset[i])) < 0) continue;
        value = legal_value(entry_name[i]);
        apb_write(12'(entry_offset[i]), value, error);
        check(!error, $sformatf("legal write 0x%08x to %s refused", value, entry_name[i]));
        apb_read(12'(entry_offset[i]), data, error);
        check(
            !error && data === (value & readable_mask(i)), $sformatf(
            "%s[%0d] reads 0x%08x after writing 0x%08x", entry_name[i], entry_index[i], data, value
            ));
      end
    end

    // Writing ones to STATUS with nothing pending leaves it clear
    write_ok("STATUS", '1);
    read_expect("STATUS", 0);
  endtask

  task automatic snapshot(output logic [31:0] values[]);
    bit error;
    values = new[entries];
    for (int i = 0; i < entries; i++) apb_read(12'(entry_offset[i]), values[i], error);
  endtask

  task automatic expect_refused(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                                string what);
    bit error;
    apb_write(addr, data, error, strobe);
    check(error, $sformatf("%s: write 0x%08x to 0x%03x strobe %b accepted", what, data, addr, strobe
          ));
  endtask

  task automatic t_errors();
    logic [31:0] old_values[];
    logic [31:0] new_values[];
    logic [31:0] data;
    bit error;
    string shadows[7] = '{"CTRL", "MODE", "WINDOW", "SLICER", "VOTE", "IRQ_MASK", "VAR_CTRL"};

    reset_block();
    // Something other than the reset value everywhere a write could land
    for (int i = 0; i < entries; i++) begin
      if (entry_access[i] == ACCESS_RW && decode(12'(entry_offset[i])) >= 0)
        apb_write(12'(entry_offset[i]), legal_value(entry_name[i]), error);
    end
    snapshot(old_values);

    // Unaligned
    for (int i = 0; i < entries; i += 7) begin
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
    expect_refused(offset_of("WEIGHT", 5), $urandom, 4'b0001, "strobe");
    expect_refused(offset_of("PILOT_SEQ", 63), $urandom, 4'b0111, "strobe");

    // Read-only
    for (int i = 0; i < entries; i++) begin
      if (entry_access[i] == ACCESS_RO)
        expect_refused(12'(entry_offset[i]), $urandom, 4'b1111, "read-only");
    end

    // Illegal values
    for (int n1 = 0; n1 < 256; n1++) begin
      if (n1 % 2 == 0 || n1 > N1_LIMIT)
        expect_refused(offset_of("WINDOW"), (n1 << field("WINDOW_N1_SHIFT")) | (1 << field(
                       "WINDOW_N2_SHIFT")), 4'b1111, "N1");
    end
    for (int n2 = 0; n2 < 64; n2++) begin
      logic [31:0] value = (n2 << field("WINDOW_N2_SHIFT")) | (1 << field("WINDOW_N1_SHIFT"));
      if (!HAS_ML) begin
        // Keep N1 as it was, so the snapshot comparison still holds
        value = (n2 << field("WINDOW_N2_SHIFT")) |
            (old_values[find_entry("WINDOW", 0)] & field("WINDOW_N1_MASK"));
        apb_write(offset_of("WINDOW"), value, error);
        check(!error, "N2 is ignored without the ML stage");
      end else if (n2 % 2 == 0 || n2 > N2_LIMIT) begin
        expect_refused(offset_of("WINDOW"), value, 4'b1111, "N2");
      end
    end
    for (int spacing = 0; spacing < field("SLICER_SPACING_MIN"); spacing++) begin
      expect_refused(offset_of("SLICER"), spacing | (3 << field("SLICER_RSHIFT_SHIFT")), 4'b1111,
                     "SPACING");
    end
    if (HAS_TRACKER) begin
      for (int shift = 0; shift < 32; shift++) begin
        if (shift < KI_LOW || shift > 24)
          expect_refused(offset_of("LOOP"), shift << field("LOOP_KI_SHIFT"), 4'b1111, "KI");
        if ((shift != 0 && shift < KP_LOW) || shift > 24)
          expect_refused(offset_of("LOOP"), (shift << field("LOOP_KP_SHIFT")) | (KI_LOW << field(
                         "LOOP_KI_SHIFT")), 4'b1111, "KP");
      end
    end
    expect_refused(offset_of("VOTE"), 0, 4'b1111, "VOTE");
    for (int vote = 5; vote < 8; vote++) expect_refused(offset_of("VOTE"), vote, 4'b1111, "VOTE");
    for (int log2 = 21; log2 < 32; log2++) begin
      expect_refused(offset_of("VAR_CTRL"), log2, 4'b1111, "VAR_LOG2");
    end
    if (!HAS_CROSS) begin
      expect_refused(offset_of("MODE"), 1, 4'b1111, "MOD 32QAM");
      expect_refused(offset_of("MODE"), 3 | field("MODE_JOINT_MASK"), 4'b1111, "MOD 128QAM");
    end
    if (!HAS_TRACKER) begin
      expect_refused(offset_of("MODE"), field("MODE_TRK_EN_MASK") | 2, 4'b1111, "TRK_EN");
      expect_refused(offset_of("LOOP"), KI_LOW, 4'b1111, "LOOP unmapped");
      expect_refused(offset_of("PRELOAD"), 5, 4'b1111, "PRELOAD unmapped");
      expect_refused(offset_of("LOCK_THR"), 5, 4'b1111, "LOCK_THR unmapped");
    end

    // Unmapped
    expect_refused(12'h00C, '1, 4'b1111, "unmapped");
    expect_refused(12'h03C, '1, 4'b1111, "unmapped");
    expect_refused(12'h210, '1, 4'b1111, "unmapped");
    expect_refused(12'hFFC, '1, 4'b1111, "unmapped");

    // A setup phase alone is no transfer
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("VOTE");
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
  endtask

  // A beat on the input port for one cycle
  task automatic beat(bit frame_start);
    drive_valid = 1;
    drive_frame_start = frame_start;
    tick();
    drive_valid = 0;
    drive_frame_start = 0;
  endtask

  task automatic t_commit_basic();
    lth_cfg_t want;
    bit error;
    reset_block();
    want = reset_config();
    write_ok("WINDOW", (N1_LIMIT << field("WINDOW_N1_SHIFT")) | (9 << field("WINDOW_N2_SHIFT")));
    want.n1 = N1_LIMIT;
    if (HAS_ML) want.n2 = 9;
    write_ok("VOTE", 3);
    want.vote = 3;
    write_ok("WEIGHT", 8'h81, 31);
    want.weights[31] = 8'h81;
    write_ok("PILOT_SEQ", 2, 17);
    want.pilot_seq[17] = 2;
    write_ok("SLICER", 200 | (6 << field("SLICER_RSHIFT_SHIFT")));
    want.spacing = 200;
    want.rshift  = 6;

    // Nothing moves before the commit
    beat(1);
    beat(0);
    check(regs_all_cfg === reset_config(), "active copy moved without a commit");
    read_expect("CTRL", 0);

    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    read_expect("CTRL", field("CTRL_COMMIT_MASK"));
    beat(0);
    check(!seen_mark, "beat without frame start took the commit");
    drive_frame_start = 1;
    tick();
    check(!seen_mark, "frame start without in_valid took the commit");
    drive_frame_start = 0;
    check(regs_all_cfg === reset_config(), "active copy moved early");
    beat(1);
    check(seen_mark, "frame start beat did not take the commit");
    check(regs_all_cfg === reset_config(), "active copy moved in the commit cycle");
    tick();
    check(regs_all_cfg === want, "active copy after the commit");
    read_expect("CTRL", 0);
    cycles(OUT_DELAY + 4);
    check(regs_all_cfg === want, "active copy drifted");
  endtask

  task automatic t_commit_inside();
    longint taken;
    reset_block();
    write_ok("VOTE", 1);
    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    beat(1);
    check(seen_mark, "first commit not taken");
    taken = cycle - 1;

    // A second commit waits while the marked beat is inside
    write_ok("VOTE", 4);
    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    while (cycle < taken + OUT_DELAY) begin
      beat(1);
      check(!seen_mark, "commit taken while a marked beat is inside");
    end

    // The presentation cycle still counts as inside
    check(cycle == taken + OUT_DELAY, "bench alignment");
    drive_valid = 1;
    drive_frame_start = 1;
    tick();
    check(slip_regs_mark_s52 === 1'b1, "marked beat not presented when expected");
    check(!seen_mark, "commit taken in the presentation cycle");
    tick();
    check(seen_mark, "commit not taken after the marked beat left");
    drive_valid = 0;
    drive_frame_start = 0;
    tick();
    check(regs_all_cfg.vote == 4, "second commit value");
  endtask

  task automatic t_commit_cycle_writes();
    bit error;
    reset_block();

    // COMMIT and a shadow written in the commit cycle itself
    write_ok("WINDOW", (5 << field("WINDOW_N1_SHIFT")) | (3 << field("WINDOW_N2_SHIFT")));
    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("CTRL");
    drive_pwdata = field("CTRL_COMMIT_MASK");
    drive_pstrb  = 4'b1111;
    tick();
    drive_penable = 1;
    drive_valid = 1;
    drive_frame_start = 1;
    tick();
    check(seen_mark && !seen_pslverr, "commit with a COMMIT write in the same cycle");
    drive_valid = 0;
    drive_frame_start = 0;
    drive_psel = 0;
    drive_penable = 0;
    tick();
    check(regs_all_cfg.n1 == 5, "first commit N1");
    read_expect("CTRL", field("CTRL_COMMIT_MASK"));
    write_ok("VOTE", 3);

    // The shadow write lands in the commit cycle of the second commit
    cycles(OUT_DELAY);
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_pstrb  = 4'b1111;
    drive_paddr  = offset_of("WINDOW");
    drive_pwdata = (9 << field("WINDOW_N1_SHIFT")) | (1 << field("WINDOW_N2_SHIFT"));
    tick();
    drive_penable = 1;
    drive_valid = 1;
    drive_frame_start = 1;
    tick();
    check(seen_mark, "second commit not taken");
    drive_psel = 0;
    drive_penable = 0;
    drive_valid = 0;
    drive_frame_start = 0;
    tick();
    check(regs_all_cfg.n1 == 5 && regs_all_cfg.vote == 3,
          "second commit took the write of its own cycle");
    read_expect("WINDOW", (9 << field("WINDOW_N1_SHIFT")) | (HAS_ML ? (1 << field("WINDOW_N2_SHIFT"
                )) : 0));
    read_expect("CTRL", 0);

    // Third commit carries the late write
    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    cycles(OUT_DELAY);
    beat(1);
    check(seen_mark, "third commit not taken");
    tick();
    check(regs_all_cfg.n1 == 9, "late write not carried by the next commit");

    // Preload request travels with one commit only
    if (HAS_TRACKER) begin
      write_ok("PRELOAD", 16'hFF80);
      write_ok("CTRL", field("CTRL_PRELOAD_MASK"));
      read_expect("CTRL", field("CTRL_PRELOAD_MASK"));
      write_ok("CTRL", field("CTRL_PRELOAD_MASK") | field("CTRL_COMMIT_MASK"));
      cycles(OUT_DELAY);
      drive_psel   = 1;
      drive_pwrite = 1;
      drive_pstrb  = 4'b1111;
      drive_paddr  = offset_of("CTRL");
      drive_pwdata = field("CTRL_PRELOAD_MASK");
      tick();
      drive_penable = 1;
      drive_valid = 1;
      drive_frame_start = 1;
      tick();
      check(seen_mark, "preload commit not taken");
      drive_psel = 0;
      drive_penable = 0;
      drive_valid = 0;
      drive_frame_start = 0;
      tick();
      check(regs_all_cfg.preload_req && regs_all_cfg.preload == 16'hFF80, "preload request");
      read_expect("CTRL", field("CTRL_PRELOAD_MASK"));
      write_ok("CTRL", 0);
      write_ok("CTRL", field("CTRL_COMMIT_MASK"));
      cycles(OUT_DELAY);
      beat(1);
      check(seen_mark, "commit after preload not taken");
      tick();
      check(!regs_all_cfg.preload_req, "preload request repeated");
    end else begin
      write_ok("CTRL", field("CTRL_PRELOAD_MASK"));
      read_expect("CTRL", 0);
    end
  endtask

  task automatic t_back_to_back();
    int frame_length;
    reset_block();
    frame_length = OUT_DELAY + 1;
    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    for (int k = 0; k < 6; k++) begin
      int vote = k % 4 + 1;
      // Short frames on continuous input
      for (int c = 0; c < frame_length; c++) begin
        bit first = c == 0;
        drive_valid = 1;
        drive_frame_start = first;
        if (c == 2) begin
          drive_psel   = 1;
          drive_pwrite = 1;
          drive_paddr  = offset_of("VOTE");
          drive_pwdata = vote;
          drive_pstrb  = 4'b1111;
        end
        if (c == 3) drive_penable = 1;
        if (c == 4) begin
          drive_paddr   = offset_of("CTRL");
          drive_pwdata  = field("CTRL_COMMIT_MASK");
          drive_penable = 0;
        end
        if (c == 5) drive_penable = 1;
        if (c == 6) begin
          drive_psel = 0;
          drive_penable = 0;
        end
        tick();
        if (first) check(seen_mark, $sformatf("back-to-back commit %0d not taken", k));
        else check(!seen_mark, "commit without frame start");
        if (c == 1 && k > 0) check(regs_all_cfg.vote == 3'((k - 1) % 4 + 1), "commit value");
      end
    end
    drive_valid = 0;
    tick();
  endtask

  function automatic lth_pol_stats_t make_stats(int slips, int pilots, int errors_,
                                                longint var_term, bit dense);
    lth_pol_stats_t stats;
    stats.slips = 4'(slips);
    stats.pilots = 4'(pilots);
    stats.errors = 4'(errors_);
    stats.var_term = VAR_TERM_W'(var_term);
    stats.dense = dense;
    return stats;
  endfunction

  // Output beats with fixed statistics, no inputs
  task automatic present(int count, lth_pol_stats_t pol0, lth_pol_stats_t pol1);
    stats_fixed = 1;
    stats_value[0] = pol0;
    stats_value[1] = pol1;
    for (int k = 0; k < count; k++) begin
      pipe_valid[OUT_DELAY-1] = 1;
      pipe_mark[OUT_DELAY-1]  = 0;
      tick();
    end
    stats_fixed = 0;
  endtask

  task automatic t_saturation();
    lth_pol_stats_t none;
    none = make_stats(0, 0, 0, 0, 0);
    reset_block();
    tick();

    // Counters set close to full scale, in a cycle without an output beat
    dut.g_pol[0].u_stats.slip_count  <= 32'hFFFF_FFF0;
    dut.g_pol[1].u_stats.pilot_count <= 32'hFFFF_FFFA;
    m_count[0][0] = 64'hFFFF_FFF0;
    m_count[1][1] = 64'hFFFF_FFFA;
    present(1, make_stats(8, 0, 0, 0, 0), none);
    read_expect("SLIP_CNT", 32'hFFFF_FFF8, 0);
    read_expect("STATUS", 32'(field("STATUS_SLIP_MASK")));
    write_ok("STATUS", '1);
    present(1, make_stats(7, 0, 0, 0, 0), make_stats(0, 5, 0, 0, 0));
    read_expect("SLIP_CNT", 32'hFFFF_FFFF, 0);
    read_expect("PILOT_CNT", 32'hFFFF_FFFF, 1);
    read_expect("STATUS", 32'(field("STATUS_SLIP_MASK")));
    write_ok("STATUS", '1);
    present(3, make_stats(0, 8, 8, 0, 0), make_stats(0, 8, 3, 0, 0));
    read_expect("SLIP_CNT", 32'hFFFF_FFFF, 0);
    read_expect("PILOT_CNT", 32'hFFFF_FFFF, 1);
    read_expect("PILOT_CNT", 24, 0);
    read_expect("PILOT_ERR", 9, 1);
    read_expect("STATUS", 32'(field("STATUS_CNT_SAT_MASK")));

    // VAR sum saturates at 32 bits over a long period
    write_ok("CTRL", field("CTRL_CLEAR_STATS_MASK"));
    write_ok("VAR_CTRL", 6);
    present(64, make_stats(0, 0, 0, (1 << VAR_TERM_W) - 1, 0), make_stats(0, 0, 0, 3, 0));
    read_expect("VAR", 32'hFFFF_FFFF, 0);
    read_expect("VAR", 192, 1);
  endtask

  task automatic t_clear_race();
    logic [31:0] data;
    bit error;
    reset_block();
    write_ok("VAR_CTRL", 2);
    present(3, make_stats(1, 4, 2, 100, 0), make_stats(0, 6, 1, 7, 0));
    read_expect("PILOT_CNT", 12, 0);
    read_expect("PILOT_ERR", 3, 1);

    // Clear in a cycle with an output beat
    stats_fixed = 1;
    stats_value[0] = make_stats(2, 8, 8, 1000, 1);
    stats_value[1] = make_stats(1, 8, 8, 1000, 0);
    drive_psel = 1;
    drive_pwrite = 1;
    drive_paddr = offset_of("CTRL");
    drive_pwdata = field("CTRL_CLEAR_STATS_MASK");
    drive_pstrb = 4'b1111;
    tick();
    drive_penable = 1;
    pipe_valid[OUT_DELAY-1] = 1;
    pipe_mark[OUT_DELAY-1] = 0;
    tick();
    drive_psel = 0;
    drive_penable = 0;
    stats_fixed = 0;
    for (int p = 0; p < POLS; p++) begin
      read_expect("SLIP_CNT", 0, p);
      read_expect("PILOT_CNT", 0, p);
      read_expect("PILOT_ERR", 0, p);
      read_expect("VAR", 0, p);
    end
    read_expect("CTRL", 0);

    // The period restarts with the clear
    present(3, make_stats(0, 1, 0, 5, 0), make_stats(0, 0, 0, 6, 0));
    read_expect("VAR", 0, 0);
    present(1, make_stats(0, 1, 0, 50, 0), make_stats(0, 0, 0, 60, 0));
    read_expect("VAR", 65, 0);
    read_expect("VAR", 78, 1);
    read_expect("PILOT_CNT", 4, 0);
  endtask

  task automatic t_w1c_race();
    reset_block();
    present(1, make_stats(1, 1, 1, 0, 1), make_stats(0, 0, 0, 0, 0));
    read_expect("STATUS", 32'(field("STATUS_SLIP_MASK") | field("STATUS_PILOT_DENSE_MASK")));

    // Clear both while a new slip arrives: slip stays, dense goes
    stats_fixed = 1;
    stats_value[0] = make_stats(0, 0, 0, 0, 0);
    stats_value[1] = make_stats(3, 0, 0, 0, 0);
    drive_psel = 1;
    drive_pwrite = 1;
    drive_paddr = offset_of("STATUS");
    drive_pwdata = field("STATUS_SLIP_MASK") | field("STATUS_PILOT_DENSE_MASK");
    drive_pstrb = 4'b1111;
    tick();
    drive_penable = 1;
    pipe_valid[OUT_DELAY-1] = 1;
    tick();
    drive_psel = 0;
    drive_penable = 0;
    stats_fixed = 0;
    read_expect("STATUS", 32'(field("STATUS_SLIP_MASK")));

    // Tracker events, also racing a clear
    drive_sat = 1;
    tick();
    drive_sat = 0;
    drive_unlock = 1;
    tick();
    drive_unlock = 0;
    read_expect("STATUS", 32'(field("STATUS_SLIP_MASK") | (HAS_TRACKER ? field("STATUS_TRK_SAT_MASK"
                ) | field("STATUS_TRK_UNLOCK_MASK") : 0)));
    drive_psel   = 1;
    drive_pwrite = 1;
    drive_paddr  = offset_of("STATUS");
    drive_pwdata = '1;
    drive_pstrb  = 4'b1111;
    tick();
    drive_penable = 1;
    drive_unlock  = 1;
    tick();
    drive_psel = 0;
    drive_penable = 0;
    drive_unlock = 0;
    read_expect("STATUS", 32'(HAS_TRACKER ? field("STATUS_TRK_UNLOCK_MASK") : 0));
    write_ok("STATUS", field("STATUS_TRK_UNLOCK_MASK"));
    read_expect("STATUS", 0);
  endtask

  task automatic t_var_periods();
    logic [31:0] data;
    bit error;
    reset_block();
    write_ok("VAR_CTRL", 2);
    present(3, make_stats(0, 0, 0, 10, 0), make_stats(0, 0, 0, 1, 0));
    read_expect("VAR", 0, 0);

    // A read in the update cycle returns the previous value
    stats_fixed = 1;
    stats_value[0] = make_stats(0, 0, 0, 20, 0);
    stats_value[1] = make_stats(0, 0, 0, 2, 0);
    drive_psel = 1;
    drive_pwrite = 0;
    drive_paddr = offset_of("VAR", 0);
    tick();
    drive_penable = 1;
    pipe_valid[OUT_DELAY-1] = 1;
    tick();
    check(!seen_pslverr && seen_prdata == 0, "VAR read in its update cycle");
    drive_psel = 0;
    drive_penable = 0;
    stats_fixed = 0;
    read_expect("VAR", 50, 0);
    read_expect("VAR", 5, 1);

    // Period of one beat
    write_ok("VAR_CTRL", 0);
    present(1, make_stats(0, 0, 0, 77, 0), make_stats(0, 0, 0, 88, 0));
    read_expect("VAR", 77, 0);
    read_expect("VAR", 88, 1);

    // Lowering VAR_LOG2 below the running count ends the period at the next beat
    write_ok("VAR_CTRL", 3);
    present(5, make_stats(0, 0, 0, 1, 0), make_stats(0, 0, 0, 2, 0));
    read_expect("VAR", 77, 0);
    write_ok("VAR_CTRL", 1);
    present(1, make_stats(0, 0, 0, 1, 0), make_stats(0, 0, 0, 2, 0));
    read_expect("VAR", 6, 0);
    read_expect("VAR", 12, 1);
    present(2, make_stats(0, 0, 0, 4, 0), make_stats(0, 0, 0, 4, 0));
    read_expect("VAR", 8, 0);

    // Bubbles do not count
    cycles(5);
    present(1, make_stats(0, 0, 0, 3, 0), make_stats(0, 0, 0, 3, 0));
    read_expect("VAR", 8, 0);
    present(1, make_stats(0, 0, 0, 3, 0), make_stats(0, 0, 0, 3, 0));
    read_expect("VAR", 6, 0);
    apb_read(offset_of("VAR_CTRL"), data, error);
    check(data == 1, "VAR_CTRL");
  endtask

  task automatic t_irq();
    reset_block();
    present(1, make_stats(1, 1, 0, 0, 1), make_stats(0, 0, 0, 0, 0));
    tick();
    check(!irq, "irq with everything masked");
    write_ok("IRQ_MASK", field("STATUS_PILOT_DENSE_MASK"));
    tick();
    check(irq, "irq from PILOT_DENSE");
    write_ok("IRQ_MASK", field("STATUS_TRK_SAT_MASK"));
    tick();
    check(!irq, "irq from a clear bit");
    write_ok("STATUS", field("STATUS_PILOT_DENSE_MASK"));
    write_ok("IRQ_MASK", field("STATUS_ALL_MASK"));
    tick();
    check(irq, "irq from SLIP");
    write_ok("STATUS", field("STATUS_SLIP_MASK"));
    tick();
    check(!irq, "irq after clearing");
    for (int bit_index = 0; bit_index < STATUS_W; bit_index++) begin
      write_ok("IRQ_MASK", 1 << bit_index);
      drive_sat = 1;
      tick();
      drive_sat = 0;
      tick();
      check(irq == (HAS_TRACKER && bit_index == ST_TRK_SAT), "irq of TRK_SAT under a mask");
      write_ok("STATUS", '1);
    end
  endtask

  task automatic t_reset_mid_traffic();
    logic [31:0] data;
    bit error;
    reset_block();
    write_ok("IRQ_MASK", field("STATUS_ALL_MASK"));
    write_ok("VOTE", 4);
    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    for (int k = 0; k < 20; k++) begin
      drive_valid = 1;
      drive_frame_start = k % 5 == 0;
      tick();
    end
    write_ok("MODE", 2);
    write_ok("CTRL", field("CTRL_COMMIT_MASK"));
    present(1, make_stats(1, 0, 0, 0, 0), make_stats(0, 0, 0, 0, 0));
    tick();
    check(irq, "no status before reset");

    // Reset with a read of ID and a write of VOTE under way
    drive_rst_n = 0;
    drive_psel = 1;
    drive_penable = 1;
    drive_pwrite = 0;
    drive_paddr = offset_of("ID");
    tick();
    check(seen_prdata == 0 && seen_pslverr && !irq, "outputs during reset");
    drive_pwrite = 1;
    drive_pstrb  = 4'b1111;
    drive_paddr  = offset_of("VOTE");
    drive_pwdata = 3;
    tick();
    check(seen_pslverr, "error during reset");

    // Setup in the last reset cycle, access and a frame start right after release
    drive_paddr   = offset_of("MODE");
    drive_pwdata  = 32'(field("MODE_JOINT_MASK"));
    drive_penable = 0;
    tick();
    drive_rst_n = 1;
    drive_penable = 1;
    drive_valid = 1;
    drive_frame_start = 1;
    tick();
    check(!seen_pslverr && !seen_mark, "first cycle after reset");
    drive_valid = 0;
    drive_frame_start = 0;
    drive_paddr = offset_of("CTRL");
    drive_pwdata = field("CTRL_COMMIT_MASK");
    drive_penable = 0;
    tick();
    drive_penable = 1;
    tick();
    drive_psel = 0;
    drive_penable = 0;
    check(regs_all_cfg === reset_config(), "configuration after reset");
    read_expect("MODE", field("MODE_JOINT_MASK"));
    read_expect("VOTE", 2);
    beat(1);
    check(seen_mark, "commit after reset not taken");
    tick();
    check(regs_all_cfg.joint && regs_all_cfg.vote == 2, "commit after reset");
  endtask

  task automatic t_reset_access();
    logic [31:0] data;
    bit error;
    string names[6] = '{"MODE", "WINDOW", "WEIGHT", "IRQ_MASK", "VAR_CTRL", "CTRL"};
    int indices[6] = '{0, 0, 7, 0, 0, 0};
    logic [31:0] values[6];
    logic [31:0] resets[6];
    logic [31:0] window_reset;

    // Written values and reset values
    window_reset = 32'(N1_LIMIT < 17 ? N1_LIMIT : 17);
    if (HAS_ML) window_reset |= 32'(N2_LIMIT < 15 ? N2_LIMIT : 15) << 16;
    values = '{32'h0000_0012, 32'h0003_0003, 32'h0000_005A, 32'h0000_001F, 32'h0000_0003,
               32'h0000_0003};
    resets = '{32'h0, window_reset, 32'h0, 32'h0, 32'd10, 32'h0};

    reset_block();
    drive_rst_n = 0;
    tick();

    // Writes in reset
    foreach (names[k]) begin
      apb_write(offset_of(names[k], indices[k]), values[k], error);
      check(error, $sformatf("write of %s[%0d] in reset not refused", names[k], indices[k]));
    end

    // Reads in reset, including registers that are never zero outside it
    foreach (names[k]) begin
      apb_read(offset_of(names[k], indices[k]), data, error);
      check(error && data === 0, $sformatf(
            "%s[%0d] in reset reads 0x%08x err %b", names[k], indices[k], data, error));
    end
    apb_read(offset_of("ID"), data, error);
    check(error && data === 0, $sformatf("ID in reset reads 0x%08x err %b", data, error));
    apb_read(offset_of("TIMING"), data, error);
    check(error && data === 0, $sformatf("TIMING in reset reads 0x%08x err %b", data, error));

    // Setup in the last reset cycle, access in the first cycle after release
    drive_psel = 1;
    drive_penable = 0;
    drive_pwrite = 0;
    drive_paddr = offset_of("WINDOW");
    drive_pstrb = 4'b0000;
    tick();
    check(!seen_pslverr && seen_prdata === 0, "setup phase in reset");
    drive_rst_n = 1;
    drive_penable = 1;
    tick();
    check(!seen_pslverr && seen_prdata === window_reset, $sformatf(
          "WINDOW in the first cycle after reset reads 0x%08x err %b", seen_prdata, seen_pslverr));
    drive_psel = 0;
    drive_penable = 0;

    // Nothing written in reset was stored
    foreach (names[k]) read_expect(names[k], resets[k], indices[k]);
    beat(1);
    check(!seen_mark, "commit written in reset was taken");
    tick();
    check(regs_all_cfg === reset_config(), "configuration after writes in reset");
  endtask

  task automatic t_random();
    bit error;
    logic [31:0] data;
    reset_block();
    for (int step = 0; step < 3000; step++) begin
      int choice = $urandom_range(0, 99);
      drive_valid = $urandom_range(0, 3) != 0;
      drive_frame_start = $urandom_range(0, 9) == 0;
      drive_freq = 16'($urandom);
      drive_lock = $urandom_range(0, 1);
      drive_sat = $urandom_range(0, 30) == 0;
      drive_unlock = $urandom_range(0, 30) == 0;
      if (choice < 30) begin
        int i = $urandom_range(0, entries - 1);
        apb_read(12'(entry_offset[i]), data, error);
      end else if (choice < 70) begin
        int i = $urandom_range(0, entries - 1);
        logic [31:0] value = ($urandom_range(0, 3) == 0) ? $urandom : legal_value(entry_name[i]);
        if (entry_name[i] == "CTRL") value = $urandom & 32'h0000_0103;
        if (entry_name[i] == "VAR_CTRL") value = $urandom_range(0, 4);
        apb_write(12'(entry_offset[i]), value, error, ($urandom_range(0, 9
                  ) == 0) ? 4'($urandom) : 4'b1111);
      end else if (choice < 75) begin
        apb_write(12'($urandom), $urandom, error, 4'($urandom));
      end else if (choice < 80) begin
        apb_read(12'($urandom), data, error);
      end else begin
        tick();
      end
    end
    idle_inputs();
    cycles(OUT_DELAY + 2);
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
      "back_to_back": t_back_to_back();
      "saturation": t_saturation();
      "clear_race": t_clear_race();
      "w1c_race": t_w1c_race();
      "var_periods": t_var_periods();
      "irq": t_irq();
      "reset_mid_traffic": t_reset_mid_traffic();
      "reset_access": t_reset_access();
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
    string tests[15] = '{
        "reset_values",
        "round_trip",
        "errors",
        "commit_basic",
        "commit_inside",
        "commit_cycle_writes",
        "back_to_back",
        "saturation",
        "clear_race",
        "w1c_race",
        "var_periods",
        "irq",
        "reset_mid_traffic",
        "reset_access",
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
    entry_tracker = new[entries];
    for (int i = 0; i < entries; i++) begin
      entry_name[i] = hdr_name(i);
      entry_index[i] = hdr_index(i);
      entry_offset[i] = hdr_offset(i);
      entry_reset[i] = hdr_reset(i);
      entry_mask[i] = hdr_mask(i);
      entry_access[i] = hdr_access(i);
      entry_tracker[i] = hdr_tracker_only(i);
    end

    for (int k = 0; k < OUT_DELAY; k++) begin
      pipe_valid[k] = 0;
      pipe_mark[k]  = 0;
    end
    drive_freq  = '0;
    drive_lock  = 0;
    drive_rst_n = 0;
    idle_inputs();
    model_reset();

    $display("build LANES=%0d HAS_ML=%0d HAS_CROSS=%0d HAS_TRACKER=%0d seed %0d", LANES, HAS_ML,
             HAS_CROSS, HAS_TRACKER, seed);
    foreach (tests[k]) run(tests[k]);
    $display("RESULT %0d passed %0d failed", passed, failed);
    $finish;
  end

endmodule
