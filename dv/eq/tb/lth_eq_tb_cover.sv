// Test plan cover points of the equalizer, sampled from the ports and the APB traffic

module lth_eq_tb_cover #(
    parameter int LANES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid,
    input lth_eq_pkg::lth_eq_smp_t [1:0][LANES-1:0] out_sym,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq
);

`ifdef LTH_EQ_COVER

  localparam int N = 4 * LANES;
  localparam int S = $clog2(N);
  localparam int TAPS_MAX = (LANES >= 16) ? 33 : 2 * LANES + 1;
  localparam int LATENCY = 1 + (2 * S - 2) + 3 + (2 * (S - 1) - 2) + 3;
  localparam int U = N + 64;

  // The working taps change when the period's last beat reaches the engine,
  // LATENCY + 4 cycles after it was accepted; a read this close to it counts
  // as a read at the change
  localparam int CHANGE_FIRST = LATENCY + 2;
  localparam int CHANGE_LAST = LATENCY + 12;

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

  // Kinds sampled by the groups below
  localparam int FIELDS = 12;

  typedef enum int {
    COMMIT_PLAIN,
    COMMIT_INIT,
    COMMIT_DURING_UPDATE,
    COMMIT_INIT_DURING_UPDATE,
    COMMIT_HELD_BACK,
    COMMIT_SECOND_REQUEST,
    COMMIT_INIT_WITHDRAWN,
    COMMIT_CTRL_IN_MARK_CYCLE
  } commit_kind_e;

  typedef enum int {
    ERROR_MISALIGNED_READ,
    ERROR_MISALIGNED_WRITE,
    ERROR_PARTIAL_STROBE,
    ERROR_READ_ONLY,
    ERROR_NTAPS_EVEN,
    ERROR_NTAPS_ABOVE_MAX,
    ERROR_PERIOD_BELOW_U,
    ERROR_TAP_INDEX,
    ERROR_TAP_WRITE_WORKING,
    ERROR_UNMAPPED_READ,
    ERROR_UNMAPPED_WRITE,
    ERROR_IN_RESET_READ,
    ERROR_IN_RESET_WRITE
  } error_kind_e;

  typedef enum int {
    RESET_BEATS_IN_FLIGHT,
    RESET_UPDATE_IN_FLIGHT,
    RESET_COMMIT_PENDING,
    RESET_BEAT_AT_RELEASE,
    RESET_ACCESS_AT_RELEASE
  } reset_kind_e;

  typedef enum int {
    PERIOD_END_UPDATE,
    PERIOD_END_INIT,
    PERIOD_END_INIT_OVER_UPDATE,
    PERIOD_END_HOLD,
    PERIOD_END_BACK_TO_BACK
  } period_kind_e;

  typedef enum int {
    TAP_READ_LOAD_SET,
    TAP_READ_WORKING_QUIET,
    TAP_READ_DURING_UPDATE,
    TAP_READ_AT_CHANGE
  } tap_read_e;

  covergroup lth_eq_cover_commit_field with function sample (int field);
    field_cp: coverpoint field {
      bins adapt_h = {0}; bins adapt_j = {1}; bins phase_en = {2}; bins mu_h = {3};
      bins mu_j = {4}; bins mu_p = {5}; bins ring_shift = {6}; bins ntaps = {7};
      bins period = {8}; bins mon_block = {9}; bins xcorr_thr = {10}; bins ring = {11};
    }
  endgroup

  covergroup lth_eq_cover_commit with function sample (int kind);
    kind_cp: coverpoint kind {
      bins plain = {COMMIT_PLAIN}; bins with_init = {COMMIT_INIT};
      bins during_update = {COMMIT_DURING_UPDATE};
      bins init_during_update = {COMMIT_INIT_DURING_UPDATE};
      bins held_back = {COMMIT_HELD_BACK}; bins second_request = {COMMIT_SECOND_REQUEST};
      bins init_withdrawn = {COMMIT_INIT_WITHDRAWN};
      bins ctrl_in_mark_cycle = {COMMIT_CTRL_IN_MARK_CYCLE};
    }
  endgroup

  covergroup lth_eq_cover_config with function sample (int adapt, int ntaps, int period,
                                                       int ring_mode);
    adapt_cp: coverpoint adapt {bins mode[] = {[0 : 7]};}
    ntaps_cp: coverpoint ntaps {bins one = {1}; bins middle = {[3 : TAPS_MAX - 2]};
                                bins taps_max = {TAPS_MAX};}
    period_cp: coverpoint period {bins u = {U}; bins above_u = {[U + 1 : 65535]};}
    ring_cp: coverpoint ring_mode {bins zero = {0}; bins constant = {1}; bins stepped = {2};}
  endgroup

  covergroup lth_eq_cover_period_end with function sample (int kind);
    kind_cp: coverpoint kind {
      bins update = {PERIOD_END_UPDATE}; bins init = {PERIOD_END_INIT};
      bins init_over_update = {PERIOD_END_INIT_OVER_UPDATE}; bins hold = {PERIOD_END_HOLD};
      bins back_to_back = {PERIOD_END_BACK_TO_BACK};
    }
  endgroup

  covergroup lth_eq_cover_apb_error with function sample (int kind);
    kind_cp: coverpoint kind {
      bins misaligned_read = {ERROR_MISALIGNED_READ};
      bins misaligned_write = {ERROR_MISALIGNED_WRITE};
      bins partial_strobe = {ERROR_PARTIAL_STROBE}; bins read_only = {ERROR_READ_ONLY};
      bins ntaps_even = {ERROR_NTAPS_EVEN}; bins ntaps_above_max = {ERROR_NTAPS_ABOVE_MAX};
      bins period_below_u = {ERROR_PERIOD_BELOW_U}; bins tap_index = {ERROR_TAP_INDEX};
      bins tap_write_working = {ERROR_TAP_WRITE_WORKING};
      bins unmapped_read = {ERROR_UNMAPPED_READ}; bins unmapped_write = {ERROR_UNMAPPED_WRITE};
      bins in_reset_read = {ERROR_IN_RESET_READ}; bins in_reset_write = {ERROR_IN_RESET_WRITE};
    }
  endgroup

  covergroup lth_eq_cover_gap with function sample (int length);
    length_cp: coverpoint length {bins one = {1}; bins two_to_four = {[2 : 4]};
                                  bins five_to_63 = {[5 : 63]}; bins over_63 = {[64 : $]};}
  endgroup

  covergroup lth_eq_cover_reset with function sample (int kind);
    kind_cp: coverpoint kind {
      bins beats_in_flight = {RESET_BEATS_IN_FLIGHT};
      bins update_in_flight = {RESET_UPDATE_IN_FLIGHT};
      bins commit_pending = {RESET_COMMIT_PENDING};
      bins beat_at_release = {RESET_BEAT_AT_RELEASE};
      bins access_at_release = {RESET_ACCESS_AT_RELEASE};
    }
  endgroup

  covergroup lth_eq_cover_out_sat with function sample (int pol, int side);
    pol_cp: coverpoint pol {bins x = {0}; bins y = {1};}
    side_cp: coverpoint side {bins high = {1}; bins low = {0};}
    pol_side: cross pol_cp, side_cp;
  endgroup

  covergroup lth_eq_cover_sticky with function sample (int source);
    source_cp: coverpoint source {bins tap_sat = {0}; bins xcorr = {1}; bins out_sat = {2};
                                  bins j_sat = {3};}
  endgroup

  covergroup lth_eq_cover_irq with function sample (int source);
    source_cp: coverpoint source {bins tap_sat = {0}; bins xcorr = {1}; bins out_sat = {2};
                                  bins j_sat = {3};}
  endgroup

  covergroup lth_eq_cover_tap_read with function sample (int kind);
    kind_cp: coverpoint kind {
      bins load_set = {TAP_READ_LOAD_SET}; bins working_quiet = {TAP_READ_WORKING_QUIET};
      bins working_during_update = {TAP_READ_DURING_UPDATE};
      bins working_at_change = {TAP_READ_AT_CHANGE};
    }
  endgroup

  lth_eq_cover_commit_field cover_commit_field = new;
  lth_eq_cover_commit cover_commit = new;
  lth_eq_cover_config cover_config = new;
  lth_eq_cover_period_end cover_period_end = new;
  lth_eq_cover_apb_error cover_apb_error = new;
  lth_eq_cover_gap cover_gap = new;
  lth_eq_cover_reset cover_reset = new;
  lth_eq_cover_out_sat cover_out_sat = new;
  lth_eq_cover_sticky cover_sticky = new;
  lth_eq_cover_irq cover_irq = new;
  lth_eq_cover_tap_read cover_tap_read = new;

  // Configuration fields in the order of the field bins
  typedef struct {
    int field[FIELDS];
    int ring[64];
  } cfg_t;

  function automatic cfg_t cfg_reset();
    cfg_t c;
    c.field = '{0, 0, 0, 24, 32, 14, 0, TAPS_MAX, 1024, 8, 32'hFFFF_FFFF, 0};
    for (int i = 0; i < 64; i++) begin
      c.ring[i] = 0;
    end
    return c;
  endfunction

  function automatic int ring_kind(cfg_t c);
    bit equal;
    equal = 1;
    for (int i = 1; i < 64; i++) begin
      if (c.ring[i] != c.ring[0]) equal = 0;
    end
    if (equal) return (c.ring[0] == 0) ? 0 : 1;
    return 2;
  endfunction

  // Register state
  cfg_t shadow;
  cfg_t active;
  bit ctrl_commit;
  bit ctrl_init;
  bit [3:0] irq_mask;
  bit tap_set;

  // Beat and period state
  longint cycle;
  longint marked_cycle;
  longint last_accept_cycle;
  longint period_end_cycle;
  longint beat;
  longint swap_beat;
  int period_count;
  bit init_pending;
  bit held_back;
  bit in_reset;
  bit released;
  bit seen_beat;
  int idle;

  function automatic void state_reset();
    shadow = cfg_reset();
    active = cfg_reset();
    ctrl_commit = 0;
    ctrl_init = 0;
    irq_mask = '0;
    tap_set = 0;
    marked_cycle = -1000000;
    last_accept_cycle = -1000000;
    period_end_cycle = -1000000;
    beat = 0;
    swap_beat = 0;
    period_count = 0;
    init_pending = 0;
    held_back = 0;
    seen_beat = 0;
    idle = 0;
  endfunction

  // The update and its transform run within U cycles of the period's last beat
  function automatic bit update_in_flight();
    return cycle <= period_end_cycle + U;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    if (addr inside {ADDR_ID, ADDR_BUILD, ADDR_TIMING, ADDR_CTRL, ADDR_STATUS, ADDR_STICKY,
                     ADDR_IRQ_MASK, ADDR_ADAPT, ADDR_STEP, ADDR_NTAPS, ADDR_PERIOD,
                     ADDR_MONITOR, ADDR_XCORR_THR, ADDR_TAP_SEL, ADDR_TAP_RE, ADDR_TAP_IM})
      return 1;
    if (addr >= ADDR_J_A_RE && addr <= ADDR_J_B_IM) return 1;
    if (addr >= ADDR_MON_POW_X && addr <= ADDR_MON_XCORR) return 1;
    if (addr >= ADDR_CNT_UPDATES && addr <= ADDR_CNT_SAT_Y) return 1;
    return addr >= ADDR_RING && addr < ADDR_RING + 12'h100;
  endfunction

  // Kind of an access that must end in an error, or -1
  function automatic int error_kind(bit write, logic [11:0] addr, logic [31:0] data,
                                    logic [3:0] strb);
    if (addr[1:0] != 2'b00) return write ? ERROR_MISALIGNED_WRITE : ERROR_MISALIGNED_READ;
    if (!mapped(addr)) return write ? ERROR_UNMAPPED_WRITE : ERROR_UNMAPPED_READ;
    if (!write) return -1;
    if (strb != 4'b1111) return ERROR_PARTIAL_STROBE;
    if (addr inside {ADDR_ID, ADDR_BUILD, ADDR_TIMING, ADDR_STATUS} ||
        (addr >= ADDR_J_A_RE && addr < ADDR_RING))
      return ERROR_READ_ONLY;
    case (addr)
      ADDR_NTAPS: begin
        if (data[0] == 1'b0) return ERROR_NTAPS_EVEN;
        if (int'(data[5:0]) > TAPS_MAX) return ERROR_NTAPS_ABOVE_MAX;
      end
      ADDR_PERIOD: if (int'(data[15:0]) < U) return ERROR_PERIOD_BELOW_U;
      ADDR_TAP_SEL: if (int'(data[5:0]) >= TAPS_MAX) return ERROR_TAP_INDEX;
      ADDR_TAP_RE, ADDR_TAP_IM: if (!tap_set) return ERROR_TAP_WRITE_WORKING;
      default: ;
    endcase
    return -1;
  endfunction

  function automatic void apply_write(logic [11:0] addr, logic [31:0] data);
    case (addr)
      ADDR_CTRL: begin
        if (ctrl_commit && data[0]) cover_commit.sample(COMMIT_SECOND_REQUEST);
        if (ctrl_commit && ctrl_init && !data[1]) cover_commit.sample(COMMIT_INIT_WITHDRAWN);
        if (cycle == marked_cycle) cover_commit.sample(COMMIT_CTRL_IN_MARK_CYCLE);
        if (data[0]) ctrl_commit = 1;
        ctrl_init = data[1];
      end
      ADDR_IRQ_MASK: irq_mask = data[3:0];
      ADDR_ADAPT: begin
        shadow.field[0] = int'(data[0]);
        shadow.field[1] = int'(data[1]);
        shadow.field[2] = int'(data[2]);
      end
      ADDR_STEP: begin
        shadow.field[3] = int'(data[5:0]);
        shadow.field[4] = int'(data[13:8]);
        shadow.field[5] = int'(data[20:16]);
        shadow.field[6] = int'(data[27:24]);
      end
      ADDR_NTAPS: shadow.field[7] = int'(data[5:0]);
      ADDR_PERIOD: shadow.field[8] = int'(data[15:0]);
      ADDR_MONITOR: shadow.field[9] = int'(data[3:0]);
      ADDR_XCORR_THR: shadow.field[10] = int'(data);
      ADDR_TAP_SEL: tap_set = data[12];
      default: if (addr >= ADDR_RING) shadow.ring[6'((addr-ADDR_RING)>>2)] = int'(data[19:0]);
    endcase
  endfunction

  // Commit taken by the beat of this cycle
  function automatic void take_commit();
    bit ring_changed;
    ring_changed = 0;
    for (int f = 0; f < FIELDS - 1; f++) begin
      if (shadow.field[f] != active.field[f]) cover_commit_field.sample(f);
    end
    for (int i = 0; i < 64; i++) begin
      if (shadow.ring[i] != active.ring[i]) ring_changed = 1;
    end
    if (ring_changed) cover_commit_field.sample(FIELDS - 1);
    cover_commit.sample(ctrl_init ? COMMIT_INIT : COMMIT_PLAIN);
    if (update_in_flight())
      cover_commit.sample(ctrl_init ? COMMIT_INIT_DURING_UPDATE : COMMIT_DURING_UPDATE);
    if (held_back) cover_commit.sample(COMMIT_HELD_BACK);
    active = shadow;
    cover_config.sample(active.field[0] + 2 * active.field[1] + 4 * active.field[2],
                        active.field[7], active.field[8], ring_kind(active));
    if (ctrl_init) init_pending = 1;
    ctrl_commit = 0;
    ctrl_init = 0;
    held_back = 0;
    marked_cycle = cycle;
  endfunction

  // Period end of the beat of this cycle, with its own configuration
  function automatic void period_step();
    bit adapt_h;
    if (period_count + 1 < active.field[8]) begin
      period_count++;
      return;
    end
    period_count = 0;
    adapt_h = active.field[0] != 0;
    if (init_pending) cover_period_end.sample(adapt_h ? PERIOD_END_INIT_OVER_UPDATE : PERIOD_END_INIT);
    else cover_period_end.sample(adapt_h ? PERIOD_END_UPDATE : PERIOD_END_HOLD);
    if (init_pending || adapt_h) begin
      if (beat == swap_beat && active.field[8] == U) cover_period_end.sample(PERIOD_END_BACK_TO_BACK);
      swap_beat = beat + U;
      period_end_cycle = cycle;
    end
    init_pending = 0;
  endfunction

  always @(posedge clk) begin
    int kind;
    cycle++;
    if (!rst_n) begin
      if (!in_reset) begin
        if (cycle <= last_accept_cycle + LATENCY) cover_reset.sample(RESET_BEATS_IN_FLIGHT);
        if (update_in_flight()) cover_reset.sample(RESET_UPDATE_IN_FLIGHT);
        if (ctrl_commit) cover_reset.sample(RESET_COMMIT_PENDING);
      end
      in_reset = 1;
      state_reset();

      // access phases refused in reset
      if (psel && penable && pready && pslverr)
        cover_apb_error.sample(pwrite ? ERROR_IN_RESET_WRITE : ERROR_IN_RESET_READ);
    end else begin
      released = in_reset;
      in_reset = 0;
      if (released && in_valid) cover_reset.sample(RESET_BEAT_AT_RELEASE);
      if (released && psel && penable) cover_reset.sample(RESET_ACCESS_AT_RELEASE);

      // APB responses and reads
      if (psel && penable) begin
        kind = error_kind(pwrite, paddr, pwdata, pstrb);
        if (kind >= 0 && pslverr) cover_apb_error.sample(kind);
        if (!pwrite && !pslverr && paddr == ADDR_STICKY) begin
          for (int b = 0; b < 4; b++) begin
            if (prdata[b]) cover_sticky.sample(b);
            if (prdata[b] && irq_mask[b] && irq) cover_irq.sample(b);
          end
        end
        if (!pwrite && !pslverr && paddr inside {ADDR_TAP_RE, ADDR_TAP_IM}) begin
          if (tap_set) begin
            cover_tap_read.sample(TAP_READ_LOAD_SET);
          end else begin
            if (update_in_flight()) cover_tap_read.sample(TAP_READ_DURING_UPDATE);
            else cover_tap_read.sample(TAP_READ_WORKING_QUIET);
            if (cycle >= period_end_cycle + CHANGE_FIRST && cycle <= period_end_cycle + CHANGE_LAST)
              cover_tap_read.sample(TAP_READ_AT_CHANGE);
          end
        end
      end

      // Accepted beat, gaps, commit and period
      if (in_valid) begin
        if (seen_beat && idle > 0) cover_gap.sample(idle);
        seen_beat = 1;
        idle = 0;
        if (ctrl_commit && cycle > marked_cycle + LATENCY + 4) take_commit();
        else if (ctrl_commit) held_back = 1;
        period_step();
        beat++;
        last_accept_cycle = cycle;
      end else if (seen_beat) begin
        idle++;
      end

      // Saturated outputs
      if (out_valid) begin
        for (int p = 0; p < 2; p++) begin
          for (int l = 0; l < LANES; l++) begin
            if (out_sym[p][l].re == 10'sd511 || out_sym[p][l].im == 10'sd511) cover_out_sat.sample(p, 1);
            if (out_sym[p][l].re == -10'sd512 || out_sym[p][l].im == -10'sd512) cover_out_sat.sample(p, 0);
          end
        end
      end

      // Writes land after the commit
      if (psel && penable && pwrite && !pslverr) apply_write(paddr, pwdata);
    end
  end

  initial begin
    cycle = 0;
    in_reset = 0;
    state_reset();
  end

`else

  // Ports are read only by the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk, rst_n, in_valid, out_valid, out_sym, paddr, psel, penable, pwrite, pwdata,
                    pstrb, prdata, pslverr, irq};
  /* verilator lint_on UNUSEDSIGNAL */

`endif

endmodule
