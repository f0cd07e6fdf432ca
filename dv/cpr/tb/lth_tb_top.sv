// Top-level testbench of lth_cpr
`timescale 1ns / 1ps

module lth_tb_top #(
    parameter int LANES = 128,
    parameter bit HAS_ML = 1'b1,
    parameter bit HAS_CROSS = 1'b1,
    parameter bit HAS_TRACKER = 1'b1
);
  import lth_tb_pkg::*;
  import lth_model_dpi_pkg::*;

  localparam int LATENCY = 54;
  localparam int DELAY_D = 32;
  localparam int LANES_LOG2 = $clog2(LANES);
  localparam int NMAX1 = (2 * LANES - 1 < 255) ? 2 * LANES - 1 : 255;
  localparam int NMAX2 = (2 * LANES - 1 < 63) ? 2 * LANES - 1 : 63;
  localparam int KI_MIN = LANES_LOG2 + 3;
  localparam int KP_MIN = (LANES_LOG2 - 2 > 1) ? LANES_LOG2 - 2 : 1;
  localparam int CFG_WORDS = 109;
  localparam int SYM_WORDS = 4 * LANES;
  localparam int LANE_WORDS = 2 * LANES;

  // Register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_TIMING = 12'h008;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_MODE = 12'h014;
  localparam logic [11:0] ADDR_WINDOW = 12'h018;
  localparam logic [11:0] ADDR_SLICER = 12'h01C;
  localparam logic [11:0] ADDR_LOOP = 12'h020;
  localparam logic [11:0] ADDR_PRELOAD = 12'h024;
  localparam logic [11:0] ADDR_LOCK_THR = 12'h028;
  localparam logic [11:0] ADDR_VOTE = 12'h02C;
  localparam logic [11:0] ADDR_STATUS = 12'h030;
  localparam logic [11:0] ADDR_IRQ_MASK = 12'h034;
  localparam logic [11:0] ADDR_VAR_CTRL = 12'h038;
  localparam logic [11:0] ADDR_FREQ = 12'h040;
  localparam logic [11:0] ADDR_WEIGHT = 12'h080;
  localparam logic [11:0] ADDR_PILOT_SEQ = 12'h100;
  localparam logic [11:0] ADDR_STATS0 = 12'h200;
  localparam logic [11:0] ADDR_STATS1 = 12'h220;

  // DUT ports
  logic clk;
  logic rst_n;
  logic in_valid;
  lth_pkg::lth_sym_t [1:0][LANES-1:0] in_sym;
  logic [1:0][LANES-1:0] in_pilot;
  logic in_frame_start;
  logic out_valid;
  lth_pkg::lth_sym_t [1:0][LANES-1:0] out_sym;
  lth_pkg::lth_dec_t [1:0][LANES-1:0] out_dec;
  logic [1:0][LANES-1:0][13:0] out_phase;
  logic [1:0][LANES-1:0] out_pilot;
  logic out_frame_start;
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

  lth_cpr #(
      .LANES(LANES),
      .HAS_ML(HAS_ML),
      .HAS_CROSS(HAS_CROSS),
      .HAS_TRACKER(HAS_TRACKER)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_sym(in_sym),
      .in_pilot(in_pilot),
      .in_frame_start(in_frame_start),
      .out_valid(out_valid),
      .out_sym(out_sym),
      .out_dec(out_dec),
      .out_phase(out_phase),
      .out_pilot(out_pilot),
      .out_frame_start(out_frame_start),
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
    int modulation;
    int joint;
    int trk_en;
    int n1;
    int n2;
    int spacing;
    int rshift;
    int ki;
    int kp;
    int preload;
    int lock_thr;
    int vote;
    int weight[32];
    int pilot_seq[64];
  } cfg_t;

  function automatic cfg_t cfg_reset();
    cfg_t c;
    c.modulation = 0;
    c.joint = 0;
    c.trk_en = 0;
    c.n1 = (NMAX1 < 17) ? NMAX1 : 17;
    c.n2 = (NMAX2 < 15) ? NMAX2 : 15;
    c.spacing = 1024;
    c.rshift = 4;
    c.ki = 10;
    c.kp = 0;
    c.preload = 0;
    c.lock_thr = 30000;
    c.vote = 2;
    for (int i = 0; i < 32; i++) begin
      c.weight[i] = 0;
    end
    for (int i = 0; i < 64; i++) begin
      c.pilot_seq[i] = 0;
    end
    return c;
  endfunction

  // Register model of the testbench
  cfg_t shadow;
  cfg_t active;
  bit ctrl_commit;
  bit ctrl_preload;
  int irq_mask;
  int var_log2;

  // Scoreboard state
  typedef struct {
    int beat;
    longint due;
    int sym[SYM_WORDS];
    int dec[SYM_WORDS];
    int phase[LANE_WORDS];
    int pilot[LANE_WORDS];
    int frame_start;
  } expect_t;

  longint cycle;
  longint release_cycle;
  longint first_accept_cycle;
  longint first_access_cycle;
  bit in_reset;
  int accepted;
  int presented;
  int marked_beat;
  longint marked_leave;
  int commits_taken;
  int commit_races;
  int commit_beats[$];
  expect_t expect_q[$];
  int unsigned output_hash[$];
  lth_beat driven_q[$];
  lth_beat accepted_q[$];
  int accepted_mod_q[$];
  lth_ber ber;
  bit ber_enable;

  // Stimulus state
  lth_beat stim_q[$];
  int gap_left;
  int reset_left;
  bit junk_in_reset;
  bit apb_in_reset;
  lth_rng gap_rng;
  lth_gaps gaps;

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
  int apb_phase;
  apb_req_t apb_cur;
  int apb_active_id;
  bit apb_expect_err;
  bit apb_predictable;
  logic [31:0] apb_predicted;

  // Failure report
  // A wrong output beat ends the test at once. A wrong register value or
  // response is reported and counted, and the test goes on so that the
  // datapath is still compared; the test fails at the end.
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

  function automatic void report_register_fail(string field, int beat, int pol, longint expected,
                                               longint got);
    register_failures++;
    if (register_failures <= 8) $display("%s", case_text(field, beat, pol, -1, expected, got));
  endfunction

  function automatic void report_fail_text(string what);
    $display("FAIL test=%s seed=%0d beat=- pol=- lane=- field=%s", test_name, seed, what);
    $display("TEST %s seed %0d: FAIL (cycle %0d)", test_name, seed, cycle);
    $fatal(1, "check failed");
  endfunction

  // Model configuration words
  function automatic void cfg_to_model(cfg_t c, bit preload_request, output int words[CFG_WORDS]);
    words[0] = c.modulation;
    words[1] = c.joint;
    words[2] = HAS_TRACKER ? c.trk_en : 0;
    words[3] = (HAS_TRACKER && preload_request) ? 1 : 0;
    words[4] = c.n1;
    words[5] = c.n2;
    words[6] = c.spacing;
    words[7] = c.rshift;
    words[8] = c.ki;
    words[9] = c.kp;
    words[10] = c.preload;
    words[11] = c.lock_thr;
    words[12] = c.vote;
    for (int i = 0; i < 32; i++) begin
      words[13+i] = c.weight[i];
    end
    for (int i = 0; i < 64; i++) begin
      words[45+i] = c.pilot_seq[i];
    end
  endfunction

  // Register map rules
  function automatic bit reg_mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr inside {ADDR_ID, ADDR_BUILD, ADDR_TIMING, ADDR_CTRL, ADDR_MODE, ADDR_WINDOW,
                     ADDR_SLICER, ADDR_VOTE, ADDR_STATUS, ADDR_IRQ_MASK, ADDR_VAR_CTRL})
      return 1;
    if (addr inside {ADDR_LOOP, ADDR_PRELOAD, ADDR_LOCK_THR, ADDR_FREQ}) return HAS_TRACKER;
    if (addr >= ADDR_WEIGHT && addr < ADDR_WEIGHT + 12'h080) return 1;
    if (addr >= ADDR_PILOT_SEQ && addr < ADDR_PILOT_SEQ + 12'h100) return 1;
    if (addr >= ADDR_STATS0 && addr <= ADDR_STATS0 + 12'h00C) return 1;
    if (addr >= ADDR_STATS1 && addr <= ADDR_STATS1 + 12'h00C) return 1;
    return 0;
  endfunction

  function automatic bit reg_read_only(logic [11:0] addr);
    return addr inside {ADDR_ID, ADDR_BUILD, ADDR_TIMING, ADDR_FREQ} || addr >= ADDR_STATS0;
  endfunction

  function automatic bit write_legal(logic [11:0] addr, logic [31:0] data);
    int n1;
    int n2;
    int ki;
    int kp;
    case (addr)
      ADDR_MODE: begin
        if (!HAS_CROSS && data[0] == 1'b1) return 0;
        if (!HAS_TRACKER && data[8] == 1'b1) return 0;
        return 1;
      end
      ADDR_WINDOW: begin
        n1 = int'(data[7:0]);
        n2 = int'(data[21:16]);
        if (n1 % 2 == 0 || n1 > NMAX1) return 0;
        if (HAS_ML && (n2 % 2 == 0 || n2 > NMAX2)) return 0;
        return 1;
      end
      ADDR_SLICER: return data[13:0] >= 14'd16;
      ADDR_LOOP: begin
        ki = int'(data[4:0]);
        kp = int'(data[12:8]);
        if (ki < KI_MIN || ki > 24) return 0;
        if (kp != 0 && (kp < KP_MIN || kp > 24)) return 0;
        return 1;
      end
      ADDR_VOTE: return data[2:0] >= 3'd1 && data[2:0] <= 3'd4;
      ADDR_VAR_CTRL: return data[4:0] <= 5'd20;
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

  // Read value where the testbench can know it in every cycle
  function automatic bit read_predict(logic [11:0] addr, output logic [31:0] value);
    value = '0;
    if (!reg_mapped(addr)) return 1;
    case (addr)
      ADDR_ID: value = 32'h4C544843;
      ADDR_BUILD: value = {16'(LANES), 13'd0, HAS_TRACKER, HAS_CROSS, HAS_ML};
      ADDR_TIMING: value = {16'd0, 8'(DELAY_D), 8'(LATENCY)};
      ADDR_CTRL: value = {30'd0, HAS_TRACKER ? ctrl_preload : 1'b0, ctrl_commit};
      ADDR_MODE:
      value = {23'd0, HAS_TRACKER ? shadow.trk_en[0] : 1'b0, 3'd0, shadow.joint[0], 2'd0,
               shadow.modulation[1:0]};
      ADDR_WINDOW: value = {10'd0, HAS_ML ? shadow.n2[5:0] : 6'd0, 8'd0, shadow.n1[7:0]};
      ADDR_SLICER: value = {13'd0, shadow.rshift[2:0], 2'd0, shadow.spacing[13:0]};
      ADDR_LOOP: value = {19'd0, shadow.kp[4:0], 3'd0, shadow.ki[4:0]};
      ADDR_PRELOAD: value = {16'd0, shadow.preload[15:0]};
      ADDR_LOCK_THR: value = {16'd0, shadow.lock_thr[15:0]};
      ADDR_VOTE: value = {29'd0, shadow.vote[2:0]};
      ADDR_IRQ_MASK: value = {27'd0, irq_mask[4:0]};
      ADDR_VAR_CTRL: value = {27'd0, var_log2[4:0]};
      ADDR_STATUS, ADDR_FREQ: return 0;
      default: begin
        if (addr >= ADDR_STATS0) return 0;
        if (addr >= ADDR_PILOT_SEQ)
          value = {30'd0, shadow.pilot_seq[(addr-ADDR_PILOT_SEQ)>>2][1:0]};
        else value = {24'd0, shadow.weight[(addr-ADDR_WEIGHT)>>2][7:0]};
      end
    endcase
    return 1;
  endfunction

  // Effect of a completed write without error
  function automatic void apply_write(logic [11:0] addr, logic [31:0] data);
    case (addr)
      ADDR_CTRL: begin
        if (data[0]) ctrl_commit = 1;
        if (HAS_TRACKER) ctrl_preload = data[1];
        if (data[8]) lth_model_clear_stats();
      end
      ADDR_MODE: begin
        shadow.modulation = int'(data[1:0]);
        shadow.joint = int'(data[4]);
        shadow.trk_en = HAS_TRACKER ? int'(data[8]) : 0;
      end
      ADDR_WINDOW: begin
        shadow.n1 = int'(data[7:0]);
        shadow.n2 = int'(data[21:16]);
      end
      ADDR_SLICER: begin
        shadow.spacing = int'(data[13:0]);
        shadow.rshift = int'(data[18:16]);
      end
      ADDR_LOOP: begin
        shadow.ki = int'(data[4:0]);
        shadow.kp = int'(data[12:8]);
      end
      ADDR_PRELOAD: shadow.preload = int'($signed(data[15:0]));
      ADDR_LOCK_THR: shadow.lock_thr = int'(data[15:0]);
      ADDR_VOTE: shadow.vote = int'(data[2:0]);
      ADDR_STATUS: lth_model_clear_status(int'(data[4:0]));
      ADDR_IRQ_MASK: irq_mask = int'(data[4:0]);
      ADDR_VAR_CTRL: begin
        var_log2 = int'(data[4:0]);
        lth_model_set_var_log2(var_log2);
      end
      default: begin
        if (addr >= ADDR_PILOT_SEQ && addr < ADDR_STATS0)
          shadow.pilot_seq[(addr-ADDR_PILOT_SEQ)>>2] = int'(data[1:0]);
        else if (addr >= ADDR_WEIGHT && addr < ADDR_PILOT_SEQ)
          shadow.weight[(addr-ADDR_WEIGHT)>>2] = int'($signed(data[7:0]));
      end
    endcase
  endfunction

  function automatic void scoreboard_reset();
    lth_model_init(LANES, int'(HAS_ML), int'(HAS_CROSS), int'(HAS_TRACKER));
    shadow = cfg_reset();
    active = shadow;
    ctrl_commit = 0;
    ctrl_preload = 0;
    irq_mask = 0;
    var_log2 = 10;
    accepted = 0;
    presented = 0;
    marked_beat = -1;
    marked_leave = 0;
    expect_q.delete();
    accepted_q.delete();
    accepted_mod_q.delete();
    commit_beats.delete();
  endfunction

  // A commit may be taken only once the last marked beat has left
  function automatic bit marked_inside();
    if (marked_beat < 0) return 0;
    if (accepted < marked_beat + 3) return 1;
    return cycle <= marked_leave;
  endfunction

  function automatic void accept_beat();
    int sym[SYM_WORDS];
    int pilot[LANE_WORDS];
    int cfg_words[CFG_WORDS];
    int out_sym_model[SYM_WORDS];
    int out_dec_model[SYM_WORDS];
    int out_phase_model[LANE_WORDS];
    int out_pilot_model[LANE_WORDS];
    expect_t entry;
    int beat;
    beat = accepted;

    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LANES; i++) begin
        sym[(p*LANES+i)*2+0] = int'(in_sym[p][i].re);
        sym[(p*LANES+i)*2+1] = int'(in_sym[p][i].im);
        pilot[p*LANES+i] = int'(in_pilot[p][i]);
      end
    end

    if (in_frame_start && ctrl_commit && !marked_inside()) begin
      cfg_to_model(shadow, ctrl_preload, cfg_words);
      lth_model_config(cfg_words);
      active = shadow;
      ctrl_commit = 0;
      ctrl_preload = 0;
      marked_beat = beat;
      commits_taken++;
      commit_beats.push_back(beat);
      if (verbose) $display("[%0d] commit taken by beat %0d", cycle, beat);
    end

    lth_model_push(sym, pilot, int'(in_frame_start));
    if (marked_beat >= 0 && beat == marked_beat + 2) marked_leave = cycle + LATENCY - 2;
    accepted_mod_q.push_back(active.modulation);
    if (driven_q.size() > 0) accepted_q.push_back(driven_q.pop_front());
    accepted++;

    if (beat >= 2) begin
      if (lth_model_pop(out_sym_model, out_dec_model, out_phase_model, out_pilot_model,
                        entry.frame_start) == 0)
        report_fail("model_ready", beat - 2, -1, -1, 1, 0);
      entry.sym = out_sym_model;
      entry.dec = out_dec_model;
      entry.phase = out_phase_model;
      entry.pilot = out_pilot_model;
      entry.beat = beat - 2;
      entry.due = cycle + LATENCY - 2;
      expect_q.push_back(entry);
    end
  endfunction

  function automatic void check_lane(int beat, int p, int i, expect_t e);
    int k;
    k = p * LANES + i;
    if (int'(out_sym[p][i].re) != e.sym[k*2+0])
      report_fail("sym.re", beat, p, i, e.sym[k*2+0], int'(out_sym[p][i].re));
    if (int'(out_sym[p][i].im) != e.sym[k*2+1])
      report_fail("sym.im", beat, p, i, e.sym[k*2+1], int'(out_sym[p][i].im));
    if (int'(out_dec[p][i].re) != e.dec[k*2+0])
      report_fail("dec.re", beat, p, i, e.dec[k*2+0], int'(out_dec[p][i].re));
    if (int'(out_dec[p][i].im) != e.dec[k*2+1])
      report_fail("dec.im", beat, p, i, e.dec[k*2+1], int'(out_dec[p][i].im));
    if (int'(out_phase[p][i]) != e.phase[k]) report_fail("phase", beat, p, i, e.phase[k],
                                                   int'(out_phase[p][i]));
    if (int'(out_pilot[p][i]) != e.pilot[k]) report_fail("pilot", beat, p, i, e.pilot[k],
                                                   int'(out_pilot[p][i]));
  endfunction

  function automatic int unsigned hash_outputs();
    int unsigned h;
    h = 32'h811C9DC5;
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LANES; i++) begin
        h = (h ^ 32'(out_sym[p][i])) * 32'h01000193;
        h = (h ^ 32'(out_dec[p][i])) * 32'h01000193;
        h = (h ^ {out_pilot[p][i], 17'd0, out_phase[p][i]}) * 32'h01000193;
      end
    end
    return (h ^ 32'(out_frame_start)) * 32'h01000193;
  endfunction

  function automatic void check_outputs();
    expect_t e;
    lth_beat sent;
    int modulation;
    if (expect_q.size() > 0 && expect_q[0].due < cycle)
      report_fail("out_valid", expect_q[0].beat, -1, -1, 1, 0);
    if (!out_valid) begin
      if (expect_q.size() > 0 && expect_q[0].due == cycle)
        report_fail("out_valid", expect_q[0].beat, -1, -1, 1, 0);
      return;
    end
    if (expect_q.size() == 0 || expect_q[0].due != cycle)
      report_fail("out_valid", (expect_q.size() > 0) ? expect_q[0].beat : presented, -1, -1, 0, 1);

    e = expect_q.pop_front();
    if (int'(out_frame_start) != e.frame_start)
      report_fail("frame_start", e.beat, -1, -1, e.frame_start, int'(out_frame_start));
    for (int k = 0; k < 2 * LANES; k++) begin
      check_lane(e.beat, k / LANES, k % LANES, e);
    end
    output_hash.push_back(hash_outputs());
    presented++;

    if (accepted_q.size() > 0) begin
      sent = accepted_q.pop_front();
      modulation = accepted_mod_q.pop_front();
      if (ber_enable) begin
        for (int p = 0; p < 2; p++) begin
          for (int i = 0; i < LANES; i++) begin
            ber.count(modulation, sent.tx_bits[p*LANES+i], int'(out_dec[p][i].re),
                      int'(out_dec[p][i].im));
          end
        end
      end
    end
  endfunction

  // Monitor
  // Every rule is evaluated against the state at the start of the cycle: first
  // reads, then outputs, then the accepted beat (which may take a commit), and
  // the write effects last.
  always @(posedge clk) begin
    logic [31:0] predicted;
    bit predictable;
    bit expected_error;
    bit access;
    int taken_before;
    cycle++;

    if (!rst_n) begin
      if (out_valid !== 1'b0) report_fail_text("out_valid in reset");
      if (irq !== 1'b0) report_fail_text("irq in reset");
      if (pready !== 1'b1) report_fail_text("pready in reset");
      if (prdata !== 32'd0) report_fail_text("prdata in reset");
      if (pslverr !== (psel && penable))
        report_fail_text($sformatf("pslverr in reset expected=%0b got=%0b", psel && penable,
                                   pslverr));

      // A queued transfer also completes in reset. Junk ones leave no record.
      if (psel && penable && apb_phase == 2) begin
        apb_rdata[apb_active_id] = prdata;
        apb_err[apb_active_id] = pslverr;
        apb_done_id = apb_active_id;
      end

      if (!in_reset) begin
        in_reset = 1;
        scoreboard_reset();
      end
    end else begin
      if (in_reset) begin
        release_cycle = cycle;
        first_accept_cycle = -1;
        first_access_cycle = -1;
      end
      in_reset = 0;
      if (pready !== 1'b1) report_fail_text("pready low");

      access = psel && penable;
      if (access && first_access_cycle < 0) first_access_cycle = cycle;
      if (in_valid && first_accept_cycle < 0) first_accept_cycle = cycle;
      if (access) begin
        expected_error = access_error(pwrite, paddr, pwdata, pstrb);
        predictable = read_predict(paddr, predicted);
        if (pslverr !== expected_error)
          report_register_fail($sformatf("pslverr[0x%03h]%s", paddr, pwrite ? "w" : "r"),
                               accepted, -1, expected_error, pslverr);
        else if (!pwrite && predictable && prdata !== predicted)
          report_register_fail($sformatf("prdata[0x%03h]", paddr), accepted, -1, predicted,
                               prdata);
        else if (!pwrite && expected_error && prdata !== 32'd0)
          report_register_fail($sformatf("prdata[0x%03h]", paddr), accepted, -1, 0, prdata);
        apb_rdata[apb_active_id] = prdata;
        apb_err[apb_active_id] = pslverr;
        if (verbose)
          $display("[%0d] apb %0s 0x%03h %h err %0d", cycle, pwrite ? "write" : "read", paddr,
                   pwrite ? pwdata : prdata, pslverr);
      end

      check_outputs();
      if (in_valid) begin
        taken_before = commits_taken;
        accept_beat();
        if (access && pwrite && commits_taken != taken_before) commit_races++;
      end

      if (access) begin
        if (pwrite && !expected_error) apply_write(paddr, pwdata);
        apb_done_id = apb_active_id;
      end
    end
  end

  // Input driver
  // All inputs change on the falling edge. During reset we keep in_valid high with
  // junk and run junk APB transfers. The block has to ignore the beats and
  // refuse the transfers.
  always @(negedge clk) begin
    lth_beat beat;
    bit reset_cycle;
    reset_cycle = reset_left > 0;
    if (reset_cycle) begin
      rst_n <= 1'b0;
      reset_left--;
      drive_junk(junk_in_reset);
      gap_left = 0;
    end else begin
      rst_n <= 1'b1;
      if (gap_left > 0 || stim_q.size() == 0) begin
        if (gap_left > 0) gap_left--;
        drive_junk(1'b0);
      end else begin
        beat = stim_q.pop_front();
        driven_q.push_back(beat);
        in_valid <= 1'b1;
        in_frame_start <= beat.frame_start;
        for (int p = 0; p < 2; p++) begin
          for (int i = 0; i < LANES; i++) begin
            in_sym[p][i].re <= 10'(beat.sym_re[p*LANES+i]);
            in_sym[p][i].im <= 10'(beat.sym_im[p*LANES+i]);
            in_pilot[p][i] <= beat.pilot[p*LANES+i];
          end
        end
        gap_left = gaps.next_gap();
      end
    end
    drive_apb(reset_cycle, reset_cycle && reset_left == 0);
  end

  function automatic void drive_junk(bit valid);
    in_valid <= valid;
    in_frame_start <= 1'($urandom);
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LANES; i++) begin
        in_sym[p][i] <= 20'($urandom);
        in_pilot[p][i] <= 1'($urandom);
      end
    end
  endfunction

  // APB driver, back-to-back transfers without idle cycles
  // A queued transfer may start its setup phase in the last reset cycle, so
  // that its access phase is the first cycle after release. With apb_in_reset
  // set, queued transfers run through the whole reset instead of junk.
  function automatic void drive_apb(bit reset_cycle, bit last_reset_cycle);
    if (apb_phase == 1) begin
      penable <= 1'b1;
      apb_phase = 2;
      return;
    end

    if (reset_cycle && !last_reset_cycle && !apb_in_reset) begin
      psel <= junk_in_reset;
      penable <= junk_in_reset && apb_phase == 3;
      apb_phase = (apb_phase == 3) ? 0 : 3;
      pwrite <= 1'($urandom);
      paddr <= 12'($urandom) & 12'h03C;
      pwdata <= $urandom;
      pstrb <= 4'hF;
      pprot <= 3'($urandom);
      return;
    end

    if (apb_q.size() > 0) begin
      apb_cur = apb_q.pop_front();
      apb_active_id = apb_cur.id;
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

  // The test layer is a class so that Verilator keeps its tasks as functions.
  // Module tasks would all be inlined into one coroutine of several hundred
  // thousand lines, which takes minutes to compile.
  `include "lth_tests.sv"
  `include "lth_perf_tests.sv"

  lth_tests tests;
  `include "lth_tb_cover.sv"

  // Run
  initial begin
    int timeout;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TIMEOUT=%d", timeout)) timeout = 2000000;
    verbose = $test$plusargs("VERBOSE");
    gap_rng = new(64'(seed) * 7919 + 13);
    gaps = new(gap_rng);
    ber = new();
    rst_n = 1'b1;
    in_valid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    in_frame_start = 1'b0;
    in_sym = '0;
    in_pilot = '0;
    reset_left = 4;
    junk_in_reset = 1;
    apb_phase = 0;
    scoreboard_reset();
    register_failures = 0;

    // Assert reset before the first edge so that it acts asynchronously
    #0.5 rst_n = 1'b0;
    tests = new();
    fork
      begin
        begin
          bit perf_known;
          perf_dispatch(test_name, perf_known);
          if (!perf_known) tests.run_test();
        end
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
