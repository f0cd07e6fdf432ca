// Top-level testbench of lth_eq
`timescale 1ns / 1ps
`include "lth_eq_tb_cover.sv"

module lth_eq_tb_top #(
    parameter int LANES = 16
);
  import lth_eq_model_dpi_pkg::*;

  localparam int N = 4 * LANES;
  localparam int S = $clog2(N);
  localparam int TAPS_MAX = (LANES >= 16) ? 33 : 2 * LANES + 1;
  localparam int C = (TAPS_MAX - 1) / 2;
  localparam int LATENCY = 1 + (2 * S - 2) + 3 + (2 * (S - 1) - 2) + 3;
  localparam int U = N + 64;
  localparam int D_J = 16;
  localparam int SMP_WORDS = 8 * LANES;
  localparam int SYM_WORDS = 4 * LANES;
  localparam int CFG_WORDS = 70;

  // A period end changes the working taps, the counters and the sticky bits
  // within a few cycles of its beat's errors, and the tap transform runs for
  // N more cycles, so register state is compared only this long after the
  // last accepted beat
  localparam int QUIET_CYCLES = LATENCY + 4 + U + 32;

  // Register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_TIMING = 12'h008;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_STATUS = 12'h014;
  localparam logic [11:0] ADDR_STICKY = 12'h018;
  localparam logic [11:0] ADDR_IRQ_MASK = 12'h01C;
  localparam logic [11:0] ADDR_ADAPT = 12'h020;
  localparam logic [11:0] ADDR_STEP = 12'h024;
  localparam logic [11:0] ADDR_NTAPS = 12'h028;
  localparam logic [11:0] ADDR_PERIOD = 12'h02C;
  localparam logic [11:0] ADDR_MONITOR = 12'h030;
  localparam logic [11:0] ADDR_XCORR_THR = 12'h034;
  localparam logic [11:0] ADDR_TAP_SEL = 12'h040;
  localparam logic [11:0] ADDR_TAP_RE = 12'h044;
  localparam logic [11:0] ADDR_TAP_IM = 12'h048;
  localparam logic [11:0] ADDR_J_A_RE = 12'h050;
  localparam logic [11:0] ADDR_J_B_IM = 12'h05C;
  localparam logic [11:0] ADDR_MON_POW_X = 12'h060;
  localparam logic [11:0] ADDR_MON_XCORR = 12'h070;
  localparam logic [11:0] ADDR_CNT_UPDATES = 12'h080;
  localparam logic [11:0] ADDR_CNT_SAT_Y = 12'h088;
  localparam logic [11:0] ADDR_RING = 12'h100;

  // DUT ports
  logic clk;
  logic rst_n;
  logic in_valid;
  lth_eq_pkg::lth_eq_smp_t [1:0][2*LANES-1:0] in_smp;
  logic out_valid;
  lth_eq_pkg::lth_eq_smp_t [1:0][LANES-1:0] out_sym;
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

  lth_eq #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_smp(in_smp),
      .out_valid(out_valid),
      .out_sym(out_sym),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  lth_eq_tb_cover #(
      .LANES(LANES)
  ) cover_points (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .out_valid(out_valid),
      .out_sym(out_sym),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Run options
  string test_name;
  int unsigned seed;
  bit verbose;

  // Configuration as the register fields hold it
  typedef struct {
    int adapt;
    int mu_h;
    int mu_j;
    int mu_p;
    int ring_shift;
    int ntaps;
    int period;
    int mon_block;
    int unsigned xcorr_thr;
    int ring[64];
  } cfg_t;

  function automatic cfg_t cfg_reset();
    cfg_t c;
    c.adapt = 0;
    c.mu_h = 24;
    c.mu_j = 32;
    c.mu_p = 14;
    c.ring_shift = 0;
    c.ntaps = TAPS_MAX;
    c.period = 1024;
    c.mon_block = 8;
    c.xcorr_thr = 32'hFFFF_FFFF;
    for (int i = 0; i < 64; i++) begin
      c.ring[i] = 0;
    end
    return c;
  endfunction

  function automatic logic [31:0] step_word(cfg_t c);
    return {4'd0, 4'(c.ring_shift), 3'd0, 5'(c.mu_p), 2'd0, 6'(c.mu_j), 2'd0, 6'(c.mu_h)};
  endfunction

  // Beat of input samples, smp[((p*2*LANES)+i)*2 + 0/1]
  class eq_beat;
    int smp[SMP_WORDS];
  endclass

  // Register model of the testbench
  cfg_t shadow;
  bit ctrl_commit;
  bit ctrl_init;
  int irq_mask;
  int tap_index;
  int tap_filter;
  int tap_set;

  // Scoreboard state
  typedef struct {
    int beat;
    longint due;
    int sym[SYM_WORDS];
    int ident[SYM_WORDS];
  } expect_t;

  longint cycle;
  longint last_accept_cycle;
  bit in_reset;
  int accepted;
  int presented;
  longint marked_cycle;
  longint init_served_cycle;
  int commits_taken;
  int commit_beats[$];
  expect_t expect_q[$];
  int prev_smp[SMP_WORDS];
  bit identity_check;
  int unsigned out_hash[$];
  bit snr_feed;
  lth_eq_pkg::lth_eq_smp_t [1:0][LANES-1:0] out_last;
  bit out_seen;

  // Stimulus state
  eq_beat stim_q[$];
  int gap_left;
  int gap_percent;
  int gap_max;
  int unsigned gap_state;
  int gap_count;
  int gap_cycles;
  int reset_left;

  // Default gaps for the tests that set none. About 3% of beats are followed
  // by 1 to 3 idle cycles, which adds about 6% to the cycle count.
  localparam int GAP_DEFAULT_PERCENT = 3;
  localparam int GAP_DEFAULT_MAX = 3;

  // APB request queue
  typedef struct {
    int id;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } apb_req_t;

  apb_req_t apb_q[$];
  int apb_next_id;
  int apb_done_id;
  logic [31:0] apb_rdata[int];
  bit apb_err[int];
  bit apb_reset_access[int];
  int apb_phase;
  apb_req_t apb_cur;
  int apb_active_id;
  bit apb_queued;
  bit apb_serve_in_reset;

  // Failure report
  // A wrong output beat ends the test at once. A wrong register value or
  // response is reported and counted, and the test goes on so that the
  // datapath is still compared.
  int register_failures;

  function automatic string case_text(string field, int beat, int pol, int lane, longint expected,
                                      longint got);
    return $sformatf("FAIL test=%s seed=%0d beat=%s pol=%s lane=%s field=%s expected=%0d got=%0d",
                     test_name, seed, (beat < 0) ? "-" : $sformatf("%0d", beat),
                     (pol < 0) ? "-" : $sformatf("%0d", pol),
                     (lane < 0) ? "-" : $sformatf("%0d", lane), field, expected, got);
  endfunction

  function automatic void report_fail(string field, int beat, int pol, int lane, longint expected,
                                      longint got);
    $display("%s", case_text(field, beat, pol, lane, expected, got));
    $display("TEST %s seed %0d: FAIL (cycle %0d)", test_name, seed, cycle);
    $fatal(1, "mismatch");
  endfunction

  function automatic void report_register_fail(string field, longint expected, longint got);
    register_failures++;
    if (register_failures <= 12) $display("%s", case_text(field, accepted, -1, -1, expected, got));
  endfunction

  function automatic void report_fail_text(string what);
    $display("FAIL test=%s seed=%0d beat=- pol=- lane=- field=%s", test_name, seed, what);
    $display("TEST %s seed %0d: FAIL (cycle %0d)", test_name, seed, cycle);
    $fatal(1, "check failed");
  endfunction

  // Register map rules
  function automatic bit reg_mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr inside {ADDR_ID, ADDR_BUILD, ADDR_TIMING, ADDR_CTRL, ADDR_STATUS, ADDR_STICKY,
                     ADDR_IRQ_MASK, ADDR_ADAPT, ADDR_STEP, ADDR_NTAPS, ADDR_PERIOD,
                     ADDR_MONITOR, ADDR_XCORR_THR, ADDR_TAP_SEL, ADDR_TAP_RE, ADDR_TAP_IM})
      return 1;
    if (addr >= ADDR_J_A_RE && addr <= ADDR_J_B_IM) return 1;
    if (addr >= ADDR_MON_POW_X && addr <= ADDR_MON_XCORR) return 1;
    if (addr >= ADDR_CNT_UPDATES && addr <= ADDR_CNT_SAT_Y) return 1;
    if (addr >= ADDR_RING && addr < ADDR_RING + 12'h100) return 1;
    return 0;
  endfunction

  function automatic bit reg_read_only(logic [11:0] addr);
    if (addr inside {ADDR_ID, ADDR_BUILD, ADDR_TIMING, ADDR_STATUS}) return 1;
    return (addr >= ADDR_J_A_RE && addr < ADDR_RING);
  endfunction

  function automatic bit write_legal(logic [11:0] addr, logic [31:0] data);
    case (addr)
      ADDR_NTAPS: return data[0] == 1'b1 && int'(data[5:0]) <= TAPS_MAX;
      ADDR_PERIOD: return int'(data[15:0]) >= U;
      ADDR_TAP_SEL: return int'(data[5:0]) < TAPS_MAX;
      ADDR_TAP_RE, ADDR_TAP_IM: return tap_set == 1;
      default: return 1;
    endcase
  endfunction

  function automatic bit access_error(bit write, logic [11:0] addr, logic [31:0] data,
                                      logic [3:0] strb);
    if (!reg_mapped(addr)) return 1;
    if (!write) return 0;
    if (strb != 4'b1111) return 1;
    if (reg_read_only(addr)) return 1;
    return !write_legal(addr, data);
  endfunction

  function automatic bit quiet();
    return expect_q.size() == 0 && cycle > last_accept_cycle + QUIET_CYCLES;
  endfunction

  // Monitors, counters and J settle within LATENCY + 16 cycles of a beat
  localparam int SETTLE_CYCLES = LATENCY + 16;

  function automatic bit settled();
    return cycle > last_accept_cycle + SETTLE_CYCLES;
  endfunction

  // Read value and the mask of the bits the testbench knows in this cycle
  function automatic void read_predict(logic [11:0] addr, output logic [31:0] value,
                                       output logic [31:0] mask);
    int regs[15];
    int re;
    int im;
    value = '0;
    mask = '1;
    if (!reg_mapped(addr)) return;
    lth_eq_model_regs(regs);
    case (addr)
      ADDR_ID: value = 32'h4C544845;
      ADDR_BUILD: value = {8'd0, 8'(TAPS_MAX), 16'(LANES)};
      ADDR_TIMING: value = {16'(U), 8'(D_J), 8'(LATENCY)};
      ADDR_CTRL: value = {30'd0, ctrl_init, ctrl_commit};
      ADDR_STATUS: begin
        value = {30'd0, ctrl_commit, (ctrl_commit && ctrl_init) || regs[13] != 0};
        if (value[0] == 1'b0 && cycle <= init_served_cycle + SETTLE_CYCLES) mask = 32'h2;
      end
      ADDR_STICKY: begin
        value = 32'(regs[12]);
        if (!quiet()) mask = '0;
      end
      ADDR_IRQ_MASK: value = {28'd0, 4'(irq_mask)};
      ADDR_ADAPT: value = {29'd0, 3'(shadow.adapt)};
      ADDR_STEP: value = step_word(shadow);
      ADDR_NTAPS: value = {26'd0, 6'(shadow.ntaps)};
      ADDR_PERIOD: value = {16'd0, 16'(shadow.period)};
      ADDR_MONITOR: value = {28'd0, 4'(shadow.mon_block)};
      ADDR_XCORR_THR: value = shadow.xcorr_thr;
      ADDR_TAP_SEL: value = {19'd0, 1'(tap_set), 2'd0, 2'(tap_filter), 2'd0, 6'(tap_index)};
      ADDR_TAP_RE, ADDR_TAP_IM: begin
        lth_eq_model_tap(tap_set, tap_filter, tap_index, re, im);
        value = (addr == ADDR_TAP_RE) ? re : im;
        if (tap_set == 0 && !quiet()) mask = '0;
      end
      default: begin
        if (addr >= ADDR_RING) begin
          value = {12'd0, 20'(shadow.ring[(addr-ADDR_RING)>>2])};
        end else begin
          if (addr >= ADDR_CNT_UPDATES) value = 32'(regs[9+((addr-ADDR_CNT_UPDATES)>>2)]);
          else if (addr >= ADDR_MON_POW_X) value = 32'(regs[4+((addr-ADDR_MON_POW_X)>>2)]);
          else value = 32'(regs[(addr-ADDR_J_A_RE)>>2]);
          if (!settled()) mask = '0;
        end
      end
    endcase
  endfunction

  // Effect of a completed write without error
  function automatic void apply_write(logic [11:0] addr, logic [31:0] data);
    int re;
    int im;
    case (addr)
      ADDR_CTRL: begin
        if (data[0]) ctrl_commit = 1;
        ctrl_init = data[1];
        if (data[8]) lth_eq_model_clear_counters();
      end
      ADDR_STICKY: lth_eq_model_clear_sticky(int'(data[3:0]));
      ADDR_IRQ_MASK: irq_mask = int'(data[3:0]);
      ADDR_ADAPT: shadow.adapt = int'(data[2:0]);
      ADDR_STEP: begin
        shadow.mu_h = int'(data[5:0]);
        shadow.mu_j = int'(data[13:8]);
        shadow.mu_p = int'(data[20:16]);
        shadow.ring_shift = int'(data[27:24]);
      end
      ADDR_NTAPS: shadow.ntaps = int'(data[5:0]);
      ADDR_PERIOD: shadow.period = int'(data[15:0]);
      ADDR_MONITOR: shadow.mon_block = int'(data[3:0]);
      ADDR_XCORR_THR: shadow.xcorr_thr = data;
      ADDR_TAP_SEL: begin
        tap_index = int'(data[5:0]);
        tap_filter = int'(data[9:8]);
        tap_set = int'(data[12]);
      end
      ADDR_TAP_RE, ADDR_TAP_IM: begin
        lth_eq_model_tap(1, tap_filter, tap_index, re, im);
        if (addr == ADDR_TAP_RE) re = int'($signed(data[23:0]));
        else im = int'($signed(data[23:0]));
        lth_eq_model_load_tap(tap_filter, tap_index, re, im);
      end
      default: if (addr >= ADDR_RING) shadow.ring[(addr-ADDR_RING)>>2] = int'(data[19:0]);
    endcase
  endfunction

  function automatic void cfg_words(cfg_t c, output int words[CFG_WORDS]);
    words[0] = c.adapt;
    words[1] = int'(step_word(c));
    words[2] = c.ntaps;
    words[3] = c.period;
    words[4] = c.mon_block;
    words[5] = int'(c.xcorr_thr);
    for (int i = 0; i < 64; i++) begin
      words[6+i] = c.ring[i];
    end
  endfunction

  function automatic void scoreboard_reset();
    lth_eq_model_init(LANES);
    shadow = cfg_reset();
    ctrl_commit = 0;
    ctrl_init = 0;
    irq_mask = 0;
    tap_index = 0;
    tap_filter = 0;
    tap_set = 0;
    accepted = 0;
    presented = 0;
    marked_cycle = -1000000;
    init_served_cycle = -1000000;
    last_accept_cycle = -1000000;
    expect_q.delete();
    commit_beats.delete();
    out_seen = 0;
    for (int i = 0; i < SMP_WORDS; i++) begin
      prev_smp[i] = 0;
    end
  endfunction

  // A marked beat is inside the block up to LATENCY + 4 cycles after it entered
  function automatic bit marked_inside();
    return cycle <= marked_cycle + LATENCY + 4;
  endfunction

  function automatic void accept_beat();
    int smp[SMP_WORDS];
    int words[CFG_WORDS];
    int sym[SYM_WORDS];
    int regs[15];
    bit pending;
    bit took_init;
    expect_t entry;

    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 2 * LANES; i++) begin
        smp[(p*2*LANES+i)*2+0] = int'(in_smp[p][i].re);
        smp[(p*2*LANES+i)*2+1] = int'(in_smp[p][i].im);
      end
    end

    took_init = 0;
    if (ctrl_commit && !marked_inside()) begin
      cfg_words(shadow, words);
      lth_eq_model_commit(words, int'(ctrl_init));
      took_init = ctrl_init;
      ctrl_commit = 0;
      ctrl_init = 0;
      marked_cycle = cycle;
      commits_taken++;
      commit_beats.push_back(accepted);
      if (verbose) $display("[%0d] commit taken by beat %0d", cycle, accepted);
    end

    // A marked beat that ends a period serves its own initialization, and
    // STATUS shows it pending until that beat reaches the engine
    lth_eq_model_regs(regs);
    pending = regs[13] != 0 || took_init;
    lth_eq_model_push(smp, sym);
    lth_eq_model_regs(regs);
    if (pending && regs[13] == 0) init_served_cycle = cycle;
    entry.beat = accepted;
    entry.due = cycle + LATENCY;
    entry.sym = sym;

    // Identity filter: symbol L is block sample N/2 + 2L - C, from the driven input
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        int i;
        i = N / 2 + 2 * l - C;
        for (int c = 0; c < 2; c++) begin
          entry.ident[(p*LANES+l)*2+c] = (i < N / 2) ? prev_smp[(p*2*LANES+i)*2+c] :
              smp[(p*2*LANES+i-N/2)*2+c];
        end
      end
    end
    prev_smp = smp;
    expect_q.push_back(entry);
    accepted++;
    last_accept_cycle = cycle;
  endfunction

  function automatic int unsigned hash_outputs();
    int unsigned h;
    h = 32'h811C9DC5;
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        h = (h ^ 32'(out_sym[p][l])) * 32'h01000193;
      end
    end
    return h;
  endfunction

  function automatic void check_outputs();
    expect_t e;
    int got[SYM_WORDS];
    if (expect_q.size() > 0 && expect_q[0].due < cycle)
      report_fail("out_valid", expect_q[0].beat, -1, -1, 1, 0);
    if (!out_valid) begin
      if (expect_q.size() > 0 && expect_q[0].due == cycle)
        report_fail("out_valid", expect_q[0].beat, -1, -1, 1, 0);
      if (out_seen && out_sym !== out_last) report_fail("out_sym_hold", presented - 1, -1, -1, 0, 1);
      return;
    end
    if (expect_q.size() == 0 || expect_q[0].due != cycle)
      report_fail("out_valid", (expect_q.size() > 0) ? expect_q[0].beat : presented, -1, -1, 0, 1);

    e = expect_q.pop_front();
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        got[(p*LANES+l)*2+0] = int'(out_sym[p][l].re);
        got[(p*LANES+l)*2+1] = int'(out_sym[p][l].im);
        if ($isunknown(out_sym[p][l])) report_fail("sym.x", e.beat, p, l, 0, 1);
        if (got[(p*LANES+l)*2+0] != e.sym[(p*LANES+l)*2+0])
          report_fail("sym.re", e.beat, p, l, e.sym[(p*LANES+l)*2+0], got[(p*LANES+l)*2+0]);
        if (got[(p*LANES+l)*2+1] != e.sym[(p*LANES+l)*2+1])
          report_fail("sym.im", e.beat, p, l, e.sym[(p*LANES+l)*2+1], got[(p*LANES+l)*2+1]);
        if (identity_check && got[(p*LANES+l)*2+0] != e.ident[(p*LANES+l)*2+0])
          report_fail("identity.re", e.beat, p, l, e.ident[(p*LANES+l)*2+0], got[(p*LANES+l)*2+0]);
        if (identity_check && got[(p*LANES+l)*2+1] != e.ident[(p*LANES+l)*2+1])
          report_fail("identity.im", e.beat, p, l, e.ident[(p*LANES+l)*2+1], got[(p*LANES+l)*2+1]);
      end
    end
    if (snr_feed) lth_eq_snr_received(got);
    out_last = out_sym;
    out_seen = 1;
    out_hash.push_back(hash_outputs());
    presented++;
  endfunction

  // Monitor
  // Every rule is evaluated against the state at the start of the cycle: first
  // reads, then outputs, then the accepted beat (which may take a commit), and
  // the write effects last.
  always @(posedge clk) begin
    logic [31:0] predicted;
    logic [31:0] mask;
    bit expected_error;
    bit access;
    int regs[15];
    cycle++;

    if (!rst_n) begin
      access = psel && penable;
      if (out_valid !== 1'b0) report_fail_text("out_valid in reset");
      if (irq !== 1'b0) report_fail_text("irq in reset");
      if (pready !== 1'b1) report_fail_text("pready in reset");

      // Access phases in reset are refused
      if (pslverr !== access)
        report_register_fail($sformatf("pslverr in reset[0x%03h]%s", paddr,
                                       !access ? "-" : pwrite ? "w" : "r"), access, pslverr);
      if (prdata !== 32'd0) report_fail_text("prdata in reset");
      if (access && apb_queued) begin
        apb_rdata[apb_active_id] = prdata;
        apb_err[apb_active_id] = pslverr;
        apb_reset_access[apb_active_id] = 1;
        apb_done_id = apb_active_id;
        if (verbose)
          $display("[%0d] apb %0s 0x%03h in reset, err %0d", cycle, pwrite ? "write" : "read",
                   paddr, pslverr);
      end

      if (!in_reset) begin
        in_reset = 1;
        scoreboard_reset();
      end
    end else begin
      in_reset = 0;
      if (pready !== 1'b1) report_fail_text("pready low");
      if ($isunknown(out_valid)) report_fail_text("out_valid unknown");

      access = psel && penable;
      if (access) begin
        expected_error = access_error(pwrite, paddr, pwdata, pstrb);
        read_predict(paddr, predicted, mask);
        if (pslverr !== expected_error)
          report_register_fail($sformatf("pslverr[0x%03h]%s", paddr, pwrite ? "w" : "r"),
                               expected_error, pslverr);
        else if (!pwrite && expected_error && prdata !== 32'd0)
          report_register_fail($sformatf("prdata[0x%03h]", paddr), 0, prdata);
        else if (!pwrite && (prdata & mask) !== (predicted & mask))
          report_register_fail($sformatf("prdata[0x%03h]", paddr), predicted & mask,
                               prdata & mask);
        apb_rdata[apb_active_id] = prdata;
        apb_err[apb_active_id] = pslverr;
        if (verbose)
          $display("[%0d] apb %0s 0x%03h %h err %0d", cycle, pwrite ? "write" : "read", paddr,
                   pwrite ? pwdata : prdata, pslverr);
      end

      if (quiet()) begin
        lth_eq_model_regs(regs);
        if (irq !== |(4'(regs[12]) & 4'(irq_mask))) report_register_fail("irq", |(4'(regs[12]) & 4'(irq_mask)), irq);
      end

      check_outputs();
      if (in_valid) accept_beat();

      if (access) begin
        if (pwrite && !expected_error) apply_write(paddr, pwdata);
        apb_done_id = apb_active_id;
      end
    end
  end

  // Input driver
  // All inputs change on the falling edge. During reset and in gaps the
  // samples carry junk, and in reset in_valid and the APB signals toggle too.
  always @(negedge clk) begin
    eq_beat beat;
    bit reset_cycle;
    reset_cycle = reset_left > 0;
    if (reset_cycle) begin
      rst_n <= 1'b0;
      reset_left--;
      drive_junk(1'($urandom));
      gap_left = 0;
    end else begin
      rst_n <= 1'b1;
      if (gap_left > 0 || stim_q.size() == 0) begin
        if (gap_left > 0) gap_left--;
        drive_junk(1'b0);
      end else begin
        beat = stim_q.pop_front();
        in_valid <= 1'b1;
        for (int p = 0; p < 2; p++) begin
          for (int i = 0; i < 2 * LANES; i++) begin
            in_smp[p][i].re <= 10'(beat.smp[(p*2*LANES+i)*2+0]);
            in_smp[p][i].im <= 10'(beat.smp[(p*2*LANES+i)*2+1]);
          end
        end
        gap_left = 0;
        if (gap_percent > 0 && gap_draw(100) < gap_percent) gap_left = gap_start();
      end
    end
    drive_apb(reset_cycle, reset_cycle && reset_left == 0);
  end

  // Gaps come from a generator of their own, seeded by the test's seed, so that
  // the pattern does not depend on how many values the tests and drivers draw
  function automatic void gap_seed(int unsigned value);
    gap_state = (value ^ 32'h5851_F42D) * 32'h9E37_79B9;
    if (gap_state == 0) gap_state = 32'h2545_F491;
  endfunction

  function automatic int gap_draw(int range);
    gap_state ^= gap_state << 13;
    gap_state ^= gap_state >> 17;
    gap_state ^= gap_state << 5;
    return int'(gap_state % 32'(range));
  endfunction

  function automatic int gap_start();
    int length;
    length = 1 + gap_draw(gap_max);
    gap_count++;
    gap_cycles += length;
    return length;
  endfunction

  function automatic void drive_junk(bit valid);
    in_valid <= valid;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 2 * LANES; i++) begin
        in_smp[p][i] <= 20'($urandom);
      end
    end
  endfunction

  // APB driver, back-to-back transfers without idle cycles
  // A queued transfer may start its setup phase in the last reset cycle, so
  // that its access phase is the first cycle after release. With
  // apb_serve_in_reset the queue is served through the whole reset.
  function automatic void drive_apb(bit reset_cycle, bit last_reset_cycle);
    if (apb_phase == 1) begin
      penable <= 1'b1;
      apb_phase = 2;
      return;
    end

    apb_queued = 0;
    if (reset_cycle && !last_reset_cycle && !apb_serve_in_reset) begin
      psel <= 1'($urandom);
      penable <= apb_phase == 3;
      apb_phase = (apb_phase == 3) ? 0 : 3;
      pwrite <= 1'($urandom);
      paddr <= 12'($urandom) & 12'h07C;
      pwdata <= $urandom;
      pstrb <= 4'hF;
      pprot <= 3'($urandom);
      return;
    end

    if (apb_q.size() > 0) begin
      apb_cur = apb_q.pop_front();
      apb_active_id = apb_cur.id;
      apb_queued = 1;
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= apb_cur.write;
      paddr <= apb_cur.addr;
      pwdata <= apb_cur.write ? apb_cur.data : $urandom;
      pstrb <= apb_cur.write ? apb_cur.strb : 4'h0;
      pprot <= 3'($urandom);
      apb_phase = 1;
    end else begin
      psel <= 1'b0;
      penable <= 1'b0;
      apb_phase = 0;
    end
  endfunction

  // Tests live in a class so that Verilator keeps their tasks as functions
  `include "lth_eq_tests.sv"

  lth_eq_tests tests;

  // Run
  initial begin
    int timeout;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "identity";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TIMEOUT=%d", timeout)) timeout = 4000000;
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    rst_n = 1'b1;
    in_valid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    in_smp = '0;
    reset_left = 4;
    apb_phase = 0;
    apb_queued = 0;
    apb_serve_in_reset = 0;
    gap_seed(seed);
    gap_count = 0;
    gap_cycles = 0;
    if (!$value$plusargs("GAP_PERCENT=%d", gap_percent)) gap_percent = GAP_DEFAULT_PERCENT;
    if (!$value$plusargs("GAP_MAX=%d", gap_max)) gap_max = GAP_DEFAULT_MAX;
    scoreboard_reset();
    register_failures = 0;

    // Assert reset before the first edge so that it acts asynchronously
    #0.5 rst_n = 1'b0;
    tests = new();
    fork
      begin
        // Gaps may be changed by a plusarg, but never turned off
        if (gap_percent < 1 || gap_percent > 100 || gap_max < 1)
          report_fail_text($sformatf("gap setting %0d%% of beats, up to %0d cycles", gap_percent,
                                     gap_max));
        tests.run_test();
        if (register_failures > 0)
          report_fail_text($sformatf("%0d register checks failed", register_failures));
        $display("TEST %s seed %0d: PASS (%0d beats out, %0d commits)", test_name, seed,
                 presented, commits_taken);
        $finish;
      end
      begin
        repeat (timeout) @(posedge clk);
        report_fail_text("timeout");
      end
    join_any
  end

endmodule
