// Unit testbench of lth_stage2 against a model of the interface specification
module tb_stage2;
  import lth_pkg::*;
  import tb_stage2_model_pkg::*;

  parameter int LANES = 4;
  parameter bit HAS_ML = 1'b1;
  parameter bit HAS_CROSS = 1'b1;

  localparam int MAX_BEATS = 400;
  localparam int MAX_SYMBOLS = MAX_BEATS * LANES;
  localparam int MAX_CYCLES = 8192;
  localparam int MAX_CFGS = 64;
  localparam int PHASES = 3;
  localparam int NMAX2 = (2 * LANES - 1 < 63) ? 2 * LANES - 1 : 63;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  lth_cfg_t regs_all_cfg;
  logic ingress_stage2_valid_s4;
  logic ingress_stage2_mark_s4;
  lth_sym_t [POLS-1:0][LANES-1:0] ingress_stage2_sym_s4;
  lth_nco_t ingress_stage2_nco_s4;
  logic stage1_stage2_valid_s23;
  logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] stage1_stage2_theta1_s23;
  logic unwrap_stage2_valid_s25;
  logic [POLS-1:0][LANES-1:0][1:0] unwrap_stage2_quad_s25;
  logic stage2_slip_valid_s45;
  lth_fix_t [POLS-1:0][LANES-1:0] stage2_slip_x2_s45;
  logic [POLS-1:0][LANES-1:0][ANGLE_W-1:0] stage2_slip_phase_s45;
  logic [POLS-1:0][LANES-1:0][1:0] stage2_slip_quad_s45;

  lth_stage2 #(
      .LANES(LANES),
      .HAS_ML(HAS_ML),
      .HAS_CROSS(HAS_CROSS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_stage2_valid_s4(ingress_stage2_valid_s4),
      .ingress_stage2_mark_s4(ingress_stage2_mark_s4),
      .ingress_stage2_sym_s4(ingress_stage2_sym_s4),
      .ingress_stage2_nco_s4(ingress_stage2_nco_s4),
      .stage1_stage2_valid_s23(stage1_stage2_valid_s23),
      .stage1_stage2_theta1_s23(stage1_stage2_theta1_s23),
      .unwrap_stage2_valid_s25(unwrap_stage2_valid_s25),
      .unwrap_stage2_quad_s25(unwrap_stage2_quad_s25),
      .stage2_slip_valid_s45(stage2_slip_valid_s45),
      .stage2_slip_x2_s45(stage2_slip_x2_s45),
      .stage2_slip_phase_s45(stage2_slip_phase_s45),
      .stage2_slip_quad_s45(stage2_slip_quad_s45)
  );

  always #5 clk = ~clk;

  // Stimulus and expected values of one phase
  typedef struct {
    int modulation;
    bit joint;
    int n2;
    int spacing;
  } cfg_t;

  cfg_t cfgs[MAX_CFGS];
  int cfg_count;
  longint accept_cycle[MAX_BEATS + 2];
  int beat_cfg[MAX_BEATS];
  bit beat_mark[MAX_BEATS];
  longint nco_base[MAX_BEATS];
  longint nco_freq[MAX_BEATS];
  longint sym_re[POLS][MAX_SYMBOLS];
  longint sym_im[POLS][MAX_SYMBOLS];
  longint theta1[POLS][MAX_SYMBOLS];
  int quad[POLS][MAX_SYMBOLS];
  longint y_re[POLS][MAX_SYMBOLS];
  longint y_im[POLS][MAX_SYMBOLS];
  longint x1_re[POLS][MAX_SYMBOLS];
  longint x1_im[POLS][MAX_SYMBOLS];
  longint term_re[POLS][MAX_SYMBOLS];
  longint term_im[POLS][MAX_SYMBOLS];
  longint expect_x2_re[POLS][MAX_SYMBOLS];
  longint expect_x2_im[POLS][MAX_SYMBOLS];
  longint expect_phase[POLS][MAX_SYMBOLS];

  // Per-cycle drive: beat index at each input point, or -1
  int drive_s4[MAX_CYCLES];
  int drive_s23[MAX_CYCLES];
  int drive_s25[MAX_CYCLES];
  int drive_cfg[MAX_CYCLES];
  int expect_out[MAX_CYCLES];

  int errors = 0;
  int checked_beats = 0;
  int checked_symbols = 0;
  int corner_decisions = 0;
  int joint_beats = 0;

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    int   limit;
    int   top;
    cfg.modulation = random_range(0, 3);
    if (!HAS_CROSS && (cfg.modulation == 1 || cfg.modulation == 3)) cfg.modulation -= 1;
    cfg.joint = 1'($urandom_range(1));
    cfg.n2 = 2 * random_range(0, (NMAX2 - 1) / 2) + 1;
    if ($urandom_range(9) == 0) cfg.n2 = NMAX2;
    case (cfg.modulation)
      0: limit = 3;
      1: limit = 5;
      2: limit = 7;
      default: limit = 11;
    endcase
    top = 500 * 16 / limit;
    cfg.spacing = random_range(top / 2, top);
    if ($urandom_range(15) == 0) cfg.spacing = random_range(16, 16383);
    if ($urandom_range(31) == 0) cfg.spacing = ($urandom_range(1) == 0) ? 16 : 16383;
    return cfg;
  endfunction

  function automatic int limit_of(int modulation);
    case (modulation)
      0: return 3;
      1: return 5;
      2: return 7;
      default: return 11;
    endcase
  endfunction

  // Builds the beats of a phase, their schedule and their expected outputs
  function automatic void build_phase(input longint start, input int count, output longint stop);
    longint cycle;
    int current;
    int next_allowed;
    real phase;

    cfg_count = 1;
    cfgs[0] = '{modulation: 0, joint: 1'b0, n2: (NMAX2 < 15) ? NMAX2 : 15, spacing: 1024};
    current = 0;
    next_allowed = 0;
    for (int c = 0; c < MAX_CYCLES; c++) begin
      drive_s4[c]   = -1;
      drive_s23[c]  = -1;
      drive_s25[c]  = -1;
      drive_cfg[c]  = 0;
      expect_out[c] = -1;
    end

    // Acceptance cycles with gaps, some of them long
    cycle = start;
    for (int k = 0; k < count + 2; k++) begin
      case ($urandom_range(
          9
      ))
        0, 1: cycle += random_range(2, 4);
        2: cycle += ($urandom_range(3) == 0) ? random_range(20, 60) : 1;
        default: cycle += 1;
      endcase
      accept_cycle[k] = cycle;
    end

    // Commits: a new one only once the previous marked beat has left
    for (int k = 0; k < count; k++) begin
      beat_mark[k] = 1'b0;
      if (k >= next_allowed && cfg_count < MAX_CFGS && $urandom_range(5) == 0) begin
        beat_mark[k] = 1'b1;
        cfgs[cfg_count] = random_cfg();
        current = cfg_count;
        cfg_count++;
        next_allowed = k + 1;
        while (next_allowed < count && accept_cycle[next_allowed] <= accept_cycle[k+2] + 52) begin
          next_allowed++;
        end
        for (longint c = accept_cycle[k] + 1; c < MAX_CYCLES; c++) drive_cfg[c] = current;
      end
      beat_cfg[k] = current;
    end

    // Symbols, NCO words, theta1 and m
    for (int k = 0; k < count; k++) begin
      bit   realistic;
      cfg_t cfg;
      cfg = cfgs[beat_cfg[k]];
      realistic = $urandom_range(3) != 0;
      nco_base[k] = longint'($urandom_range(24'hFFFFFF));
      nco_freq[k] = wrap(longint'($urandom()), 16);
      if ($urandom_range(7) == 0) nco_freq[k] = ($urandom_range(1) == 0) ? -32768 : 32767;
      phase = real'($urandom_range(1 << 20)) / real'(1 << 20) * 2.0 * 3.14159265358979;
      for (int p = 0; p < POLS; p++) begin
        for (int i = 0; i < LANES; i++) begin
          int g;
          longint nco;
          g = k * LANES + i;
          nco = (nco_base[k] + i * nco_freq[k]) & 24'hFFFFFF;
          quad[p][g] = random_range(0, 3);
          if (realistic) begin
            real level_re, level_im, value_re, value_im, turn;
            int limit;
            limit = limit_of(cfg.modulation);
            level_re = real'(2 * random_range(0, limit) - limit);
            level_im = real'(2 * random_range(0, limit) - limit);
            value_re = level_re * real'(cfg.spacing) / 16.0 + real'(random_range(-12, 12));
            value_im = level_im * real'(cfg.spacing) / 16.0 + real'(random_range(-12, 12));
            turn = phase + real'(random_range(-200, 200)) / 10000.0;
            sym_re[p][g] = longint'($rtoi(value_re * $cos(turn) - value_im * $sin(turn)));
            sym_im[p][g] = longint'($rtoi(value_re * $sin(turn) + value_im * $cos(turn)));
            if (sym_re[p][g] > 511) sym_re[p][g] = 511;
            if (sym_re[p][g] < -512) sym_re[p][g] = -512;
            if (sym_im[p][g] > 511) sym_im[p][g] = 511;
            if (sym_im[p][g] < -512) sym_im[p][g] = -512;
            theta1[p][g] = wrap(
                longint'($rtoi(
                    phase / (2.0 * 3.14159265358979) * 262144.0
                )) - (nco >>> 6) + random_range(
                    -300, 300
                ),
                16
            );
          end else begin
            sym_re[p][g] = wrap(longint'($urandom()), 10);
            sym_im[p][g] = wrap(longint'($urandom()), 10);
            if ($urandom_range(7) == 0) sym_re[p][g] = -512;
            if ($urandom_range(7) == 0) sym_im[p][g] = ($urandom_range(1) == 0) ? -512 : 511;
            theta1[p][g] = wrap(longint'($urandom()), 16);
            if ($urandom_range(15) == 0) theta1[p][g] = -32768;
          end
        end
      end
    end

    // Per symbol: y, x1, decision and term
    for (int k = 0; k < count; k++) begin
      cfg_t   cfg;
      longint scaled_spacing;
      cfg = cfgs[beat_cfg[k]];
      scaled_spacing = (longint'(cfg.spacing) * 11108 + 2048) >>> 12;
      for (int p = 0; p < POLS; p++) begin
        for (int i = 0; i < LANES; i++) begin
          int g;
          longint nco, rx, ry, dr, di, tr, ti;
          bit pulled;
          g   = k * LANES + i;
          nco = (nco_base[k] + i * nco_freq[k]) & 24'hFFFFFF;
          rotate(sym_re[p][g], sym_im[p][g], -nco, 16, 10, 1'b1, rx, ry);
          y_re[p][g] = (rx + 32) >>> 6;
          y_im[p][g] = (ry + 32) >>> 6;
          rotate(y_re[p][g], y_im[p][g], -theta1[p][g] * 64, 12, 2, 1'b0, rx, ry);
          x1_re[p][g] = (rx + 2) >>> 2;
          x1_im[p][g] = (ry + 2) >>> 2;
          slice(x1_re[p][g], x1_im[p][g], scaled_spacing, cfg.modulation, dr, di, pulled);
          if (pulled) corner_decisions++;
          tr = dr * y_re[p][g] + di * y_im[p][g];
          ti = dr * y_im[p][g] - di * y_re[p][g];
          quarter_turn(tr, ti, quad[p][g]);
          term_re[p][g] = tr;
          term_im[p][g] = ti;
        end
      end
    end

    // Per symbol: window, joint sum, paired CORDIC
    for (int k = 0; k < count - 1; k++) begin
      cfg_t cfg;
      cfg = cfgs[beat_cfg[k]];
      for (int i = 0; i < LANES; i++) begin
        int g;
        int h;
        longint sum_re[POLS], sum_im[POLS];
        g = k * LANES + i;
        h = (cfg.n2 - 1) / 2;
        for (int p = 0; p < POLS; p++) begin
          sum_re[p] = 0;
          sum_im[p] = 0;
          for (int s = g - h; s <= g + h; s++) begin
            if (s >= 0) begin
              sum_re[p] += term_re[p][s];
              sum_im[p] += term_im[p][s];
            end
          end
          quarter_turn(sum_re[p], sum_im[p], 4 - quad[p][g]);
        end
        for (int p = 0; p < POLS; p++) begin
          longint vr, vi, nr, ni;
          vr = sum_re[p] + (cfg.joint ? sum_re[1-p] : 0);
          vi = sum_im[p] + (cfg.joint ? sum_im[1-p] : 0);
          normalize(vr, vi, 16, nr, ni);
          if (HAS_ML) begin
            paired(nr, ni, y_re[p][g], y_im[p][g], expect_phase[p][g], expect_x2_re[p][g],
                   expect_x2_im[p][g]);
          end else begin
            expect_x2_re[p][g] = x1_re[p][g];
            expect_x2_im[p][g] = x1_im[p][g];
            expect_phase[p][g] = wrap(theta1[p][g] * 64, 24);
          end
        end
      end
    end

    // Schedule: inputs counted from beat n+1, outputs from beat n+2
    for (int k = 0; k < count; k++) begin
      drive_s4[accept_cycle[k+1]+T_S2_IN] = k;
      drive_s23[accept_cycle[k+1]+T_S1_OUT] = k;
      drive_s25[accept_cycle[k+1]+T_UNWRAP_OUT] = k;
      if (k < count - 1) expect_out[accept_cycle[k+2]+T_S2_OUT] = k;
    end
    stop = accept_cycle[count] + T_S2_OUT + 4;
  endfunction

  function automatic lth_cfg_t pack_cfg(int index);
    lth_cfg_t value;
    value = CFG_RESET;
    value.mod = lth_mod_e'(cfgs[index].modulation);
    value.joint = cfgs[index].joint;
    value.n2 = N2_W'(cfgs[index].n2);
    value.spacing = SPACING_W'(cfgs[index].spacing);
    if (index != 0) begin
      value.n1 = 8'($urandom());
      value.weights = {WEIGHTS{8'($urandom())}};
    end
    return value;
  endfunction

  // Drives one cycle of inputs; unused fields carry noise
  task automatic drive(longint cycle);
    int k;
    regs_all_cfg <= pack_cfg(drive_cfg[cycle]);
    k = drive_s4[cycle];
    ingress_stage2_valid_s4 <= (k >= 0);
    ingress_stage2_mark_s4  <= (k >= 0) ? beat_mark[k] : 1'($urandom_range(1));
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        ingress_stage2_sym_s4[p][i].re <= (k >= 0) ? SYM_W'(sym_re[p][k*LANES+i]) : SYM_W'($urandom());
        ingress_stage2_sym_s4[p][i].im <= (k >= 0) ? SYM_W'(sym_im[p][k*LANES+i]) : SYM_W'($urandom());
      end
    end
    ingress_stage2_nco_s4.base <= (k >= 0) ? ANGLE_W'(nco_base[k]) : ANGLE_W'($urandom());
    ingress_stage2_nco_s4.freq <= (k >= 0) ? FREQ_W'(nco_freq[k]) : FREQ_W'($urandom());
    k = drive_s23[cycle];
    stage1_stage2_valid_s23 <= (k >= 0);
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        stage1_stage2_theta1_s23[p][i] <= (k >= 0) ? THETA1_W'(theta1[p][k*LANES+i]) :
            THETA1_W'($urandom());
      end
    end
    k = drive_s25[cycle];
    unwrap_stage2_valid_s25 <= (k >= 0);
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        unwrap_stage2_quad_s25[p][i] <= (k >= 0) ? 2'(quad[p][k*LANES+i]) : 2'($urandom());
      end
    end
  endtask

  // Compares the outputs of one cycle
  task automatic check(longint cycle);
    int k;
    k = expect_out[cycle];
    if (stage2_slip_valid_s45 !== (k >= 0)) begin
      errors++;
      if (errors < 20) begin
        $display("FAIL cycle %0d: valid %b, expected beat %0d", cycle, stage2_slip_valid_s45, k);
      end
    end
    if (k >= 0 && stage2_slip_valid_s45 === 1'b1) begin
      checked_beats++;
      if (cfgs[beat_cfg[k]].joint) joint_beats++;
      for (int p = 0; p < POLS; p++) begin
        for (int i = 0; i < LANES; i++) begin
          int g;
          longint got_re, got_im, got_phase;
          g = k * LANES + i;
          got_re = longint'(stage2_slip_x2_s45[p][i].re);
          got_im = longint'(stage2_slip_x2_s45[p][i].im);
          got_phase = longint'(stage2_slip_phase_s45[p][i]);
          checked_symbols++;
          if (got_re !== expect_x2_re[p][g] || got_im !== expect_x2_im[p][g] ||
              got_phase !== (expect_phase[p][g] & 24'hFFFFFF) ||
              int'(stage2_slip_quad_s45[p][i]) !== quad[p][g]) begin
            errors++;
            if (errors < 20) begin
              $display(
                  "FAIL beat %0d pol %0d lane %0d: x2 (%0d, %0d) P %0d m %0d, expected (%0d, %0d) P %0d m %0d",
                  k, p, i, got_re, got_im, got_phase, stage2_slip_quad_s45[p][i],
                  expect_x2_re[p][g], expect_x2_im[p][g], expect_phase[p][g] & 24'hFFFFFF,
                  quad[p][g]);
            end
          end
        end
      end
    end
  endtask

  initial begin
    int seed;
    longint stop;
    longint cycle;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int phase = 0; phase < PHASES; phase++) begin
      // Reset, which cuts phase 1 short with beats in flight
      rst_n <= 1'b0;
      build_phase(4, (phase == 0) ? 60 : MAX_BEATS - 10, stop);
      if (phase == 1) stop = stop - 40;

      // Waiting one edge keeps this drive apart from the last one of the
      // previous phase, which Verilator would otherwise let win.
      @(posedge clk);
      drive(0);
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      for (cycle = 0; cycle < stop; cycle++) begin
        @(posedge clk);
        check(cycle);
        drive(cycle + 1);
      end
    end

    $display(
        "stage2 LANES %0d HAS_ML %0d HAS_CROSS %0d: %0d beats, %0d symbols, %0d corner pulls, %0d joint beats",
        LANES, HAS_ML, HAS_CROSS, checked_beats, checked_symbols, corner_decisions, joint_beats);
    if (errors == 0 && checked_beats > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
