// Unit testbench of lth_slip against a serial model of the output stage
module tb_slip;
  import lth_pkg::*;

  parameter int LANES = 8;
  parameter bit HAS_CROSS = 1'b1;

  // Beats are driven at the NCO point, a cycle ahead of the other inputs
  localparam int DEPTH = T_OUT - T_SLIP_NCO;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  lth_cfg_t regs_all_cfg = CFG_RESET;
  logic valid_s44 = 1'b0;
  lth_fix_t [POLS-1:0][LANES-1:0] x2_s44 = '0;
  logic [POLS-1:0][LANES-1:0][ANGLE_W-1:0] phase_s44 = '0;
  logic [POLS-1:0][LANES-1:0][1:0] quad_s44 = '0;
  logic mark_s44 = 1'b0;
  logic [POLS-1:0][LANES-1:0] pilot_s44 = '0;
  logic frame_start_s44 = 1'b0;
  lth_nco_t nco_s44 = '0;
  logic valid_s45;
  lth_fix_t [POLS-1:0][LANES-1:0] x2_s45;
  logic [POLS-1:0][LANES-1:0][ANGLE_W-1:0] phase_s45;
  logic [POLS-1:0][LANES-1:0][1:0] quad_s45;
  logic mark_s45;
  logic [POLS-1:0][LANES-1:0] pilot_s45;
  logic frame_start_s45;
  logic out_valid;
  lth_sym_t [POLS-1:0][LANES-1:0] out_sym;
  lth_dec_t [POLS-1:0][LANES-1:0] out_dec;
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] out_phase;
  logic [POLS-1:0][LANES-1:0] out_pilot;
  logic out_frame_start;
  logic stats_valid;
  logic stats_mark;
  lth_pol_stats_t [POLS-1:0] stats;

  lth_slip #(
      .LANES(LANES),
      .HAS_CROSS(HAS_CROSS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_all_cfg(regs_all_cfg),
      .ingress_slip_valid_s44(valid_s44),
      .ingress_slip_nco_s44(nco_s44),
      .stage2_slip_valid_s45(valid_s45),
      .stage2_slip_x2_s45(x2_s45),
      .stage2_slip_phase_s45(phase_s45),
      .stage2_slip_quad_s45(quad_s45),
      .ingress_slip_valid_s45(valid_s45),
      .ingress_slip_mark_s45(mark_s45),
      .ingress_slip_pilot_s45(pilot_s45),
      .ingress_slip_frame_start_s45(frame_start_s45),
      .out_valid(out_valid),
      .out_sym(out_sym),
      .out_dec(out_dec),
      .out_phase(out_phase),
      .out_pilot(out_pilot),
      .out_frame_start(out_frame_start),
      .slip_regs_valid_s52(stats_valid),
      .slip_regs_mark_s52(stats_mark),
      .slip_regs_stats_s52(stats)
  );

  always #5 clk = ~clk;

  // Cycle-45 inputs, one register after the NCO words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s45 <= 1'b0;
    end else begin
      valid_s45 <= valid_s44;
    end
  end

  always_ff @(posedge clk) begin
    x2_s45 <= x2_s44;
    phase_s45 <= phase_s44;
    quad_s45 <= quad_s44;
    mark_s45 <= mark_s44;
    pilot_s45 <= pilot_s44;
    frame_start_s45 <= frame_start_s44;
  end

  // Expected beats
  typedef struct {
    longint due;
    int sym[POLS][LANES][2];
    int dec[POLS][LANES][2];
    int phase[POLS][LANES];
    int pilot[POLS][LANES];
    int frame_start;
    int mark;
    int slips[POLS];
    int pilots[POLS];
    int errors[POLS];
    longint var_term[POLS];
    int dense[POLS];
  } expect_t;

  expect_t pending[$];

  // Model state
  lth_cfg_t beat_cfg;
  int model_slip[POLS];
  int run_length[POLS];
  int run_value[POLS];
  int pilot_index[POLS];
  bit frame_seen;

  // Results and coverage
  longint cycle;
  int beats;
  int checked;
  int errors;
  int marks;
  int resets;
  int slips_seen;
  int dense_seen;
  int saturated;
  int corner_pulls;
  int vote_lowered;
  int clean_pilots;

  // Run knobs
  int cycles;
  int seed;
  int gap_percent;
  int pilot_percent;
  bit follow;
  int channel_offset;
  string name;

  function automatic int mod4(int value);
    return ((value % 4) + 4) % 4;
  endfunction

  function automatic int sat511(longint value);
    if (value > 511) return 511;
    if (value < -511) return -511;
    return int'(value);
  endfunction

  // Multiply by j**turns, one quarter at a time: (a, b) * j = (-b, a)
  function automatic void turn(inout int re, inout int im, input int turns);
    for (int step = 0; step < mod4(turns); step++) begin
      int old_re;
      old_re = re;
      re = -im;
      im = old_re;
    end
  endfunction

  function automatic int quadrant(int re, int im);
    if (re >= 0 && im >= 0) return 0;
    if (re < 0 && im >= 0) return 1;
    if (re < 0) return 2;
    return 3;
  endfunction

  function automatic int level_limit(lth_mod_e mod);
    case (mod)
      LTH_QAM16: return 3;
      LTH_QAM32: return 5;
      LTH_QAM64: return 7;
      default:   return 11;
    endcase
  endfunction

  // slice(v, DS) on one component
  function automatic int slice_level(int value, int spacing, int limit);
    int count;
    int level;
    count = 0;
    for (int j = -5; j <= 5; j++) begin
      if (value >= 2 * j * spacing) count++;
    end
    level = 2 * count - 11;
    if (level > limit) level = limit;
    if (level < -limit) level = -limit;
    return level;
  endfunction

  function automatic void slice(input int re, input int im, input int spacing, input lth_mod_e mod,
                                output int dec_re, output int dec_im);
    int limit;
    int corner;
    int inner;
    int size_re;
    int size_im;
    limit  = level_limit(mod);
    dec_re = slice_level(re, spacing, limit);
    dec_im = slice_level(im, spacing, limit);
    if (mod == LTH_QAM32 || mod == LTH_QAM128) begin
      corner  = (mod == LTH_QAM32) ? 5 : 9;
      inner   = (mod == LTH_QAM32) ? 3 : 7;
      size_re = (dec_re < 0) ? -dec_re : dec_re;
      size_im = (dec_im < 0) ? -dec_im : dec_im;
      if (size_re >= corner && size_im >= corner) begin
        corner_pulls++;
        if ((im < 0 ? -im : im) <= (re < 0 ? -re : re)) begin
          dec_im = (dec_im < 0) ? -inner : inner;
        end else begin
          dec_re = (dec_re < 0) ? -inner : inner;
        end
      end
    end
  endfunction

  function automatic lth_cfg_t random_cfg();
    lth_cfg_t cfg;
    cfg = CFG_RESET;
    cfg.mod = lth_mod_e'(HAS_CROSS ? $urandom_range(3) : 2 * $urandom_range(1));
    case ($urandom_range(
        3
    ))
      0: cfg.spacing = SPACING_W'($urandom_range(16, 64));
      1: cfg.spacing = SPACING_W'($urandom_range(64, 800));
      2: cfg.spacing = SPACING_W'($urandom_range(800, 16383));
      default: cfg.spacing = SPACING_W'(16 * $urandom_range(1, 200));
    endcase
    cfg.vote = VOTE_W'($urandom_range(1, 4));
    for (int entry = 0; entry < PILOT_SEQ_LEN; entry++) begin
      cfg.pilot_seq[entry] = 2'($urandom_range(3));
    end
    // Fields the unit does not use, to show they are ignored
    cfg.n1 = N1_W'($urandom);
    cfg.joint = 1'($urandom);
    return cfg;
  endfunction

  // One beat through the model, in the order of the specification
  function automatic expect_t model_beat();
    expect_t result;
    if (frame_start_s44) begin
      frame_seen = 1'b1;
      for (int pol = 0; pol < POLS; pol++) pilot_index[pol] = 0;
    end
    result.frame_start = frame_start_s44;
    result.mark = mark_s44;
    for (int pol = 0; pol < POLS; pol++) begin
      int compared;
      compared = 0;
      result.slips[pol] = 0;
      result.pilots[pol] = 0;
      result.errors[pol] = 0;
      result.dense[pol] = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        int re;
        int im;
        int m;
        int dec_re;
        int dec_im;
        longint angle;
        re = sat511((longint'(x2_s44[pol][lane].re) * CINV + (1 << 17)) >>> 18);
        im = sat511((longint'(x2_s44[pol][lane].im) * CINV + (1 << 17)) >>> 18);
        if (re == 511 || re == -511) saturated++;
        m = int'(quad_s44[pol][lane]);
        turn(re, im, -m);

        if (pilot_s44[pol][lane] && frame_seen) begin
          if (compared < PILOTS_PER_BEAT) begin
            int err;
            err = mod4(
                quadrant(
                    re,
                    im) - model_slip[pol] - int'(beat_cfg.pilot_seq[pilot_index[pol]%PILOT_SEQ_LEN])
            );
            compared++;
            result.pilots[pol]++;
            if (err != 0) result.errors[pol]++;
            else clean_pilots++;
            if (err == 0) begin
              run_length[pol] = 0;
            end else if (run_length[pol] != 0 && err == run_value[pol]) begin
              run_length[pol]++;
            end else begin
              run_length[pol] = 1;
              run_value[pol]  = err;
            end
            if (err != 0 && run_length[pol] >= int'(beat_cfg.vote)) begin
              model_slip[pol] = mod4(model_slip[pol] + err);
              run_length[pol] = 0;
              result.slips[pol]++;
              slips_seen++;
            end
          end else begin
            result.dense[pol] = 1;
          end
          pilot_index[pol]++;
        end

        turn(re, im, -model_slip[pol]);
        slice(16 * re, 16 * im, int'(beat_cfg.spacing), beat_cfg.mod, dec_re, dec_im);
        result.sym[pol][lane][0] = re;
        result.sym[pol][lane][1] = im;
        result.dec[pol][lane][0] = dec_re;
        result.dec[pol][lane][1] = dec_im;
        result.pilot[pol][lane] = int'(pilot_s44[pol][lane]);
        angle = (longint'(nco_s44.base) + longint'(lane) * longint'(nco_s44.freq)) % (1 << 24);
        angle = angle + longint'(phase_s44[pol][lane]) + longint'(m + model_slip[pol]) * (1 << 22)
            + (1 << 9);
        result.phase[pol][lane] = int'(((angle >>> 10) % 16384 + 16384) % 16384);
        if (lane == 0) begin
          longint cross_term;
          cross_term = longint'(dec_re) * im - longint'(dec_im) * re;
          result.var_term[pol] = cross_term * cross_term;
        end
      end
      if (result.dense[pol] != 0) dense_seen++;
    end
    return result;
  endfunction

  task automatic reset_model();
    beat_cfg   = CFG_RESET;
    frame_seen = 1'b0;
    for (int pol = 0; pol < POLS; pol++) begin
      model_slip[pol]  = 0;
      run_length[pol]  = 0;
      run_value[pol]   = 0;
      pilot_index[pol] = 0;
    end
    pending.delete();
  endtask

  task automatic fail(string what, int pol, int lane, longint expected, longint got);
    if (errors < 10) begin
      $display("ERROR %s: beat %0d pol %0d lane %0d %s expected %0d got %0d", name, checked, pol,
               lane, what, expected, got);
    end
    errors++;
  endtask

  // Compare one output beat
  task automatic check_output();
    expect_t want;
    if (pending.size() == 0) begin
      fail("unexpected out_valid", 0, 0, 0, 1);
      return;
    end
    want = pending.pop_front();
    if (want.due != cycle) fail("latency", 0, 0, want.due, cycle);
    if (want.frame_start != int'(out_frame_start))
      fail("frame_start", 0, 0, want.frame_start, out_frame_start);
    if (want.mark != int'(stats_mark)) fail("mark", 0, 0, want.mark, stats_mark);
    if (!stats_valid) fail("stats valid", 0, 0, 1, 0);
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (want.sym[pol][lane][0] != int'(out_sym[pol][lane].re))
          fail("sym.re", pol, lane, want.sym[pol][lane][0], out_sym[pol][lane].re);
        if (want.sym[pol][lane][1] != int'(out_sym[pol][lane].im))
          fail("sym.im", pol, lane, want.sym[pol][lane][1], out_sym[pol][lane].im);
        if (want.dec[pol][lane][0] != int'(out_dec[pol][lane].re))
          fail("dec.re", pol, lane, want.dec[pol][lane][0], out_dec[pol][lane].re);
        if (want.dec[pol][lane][1] != int'(out_dec[pol][lane].im))
          fail("dec.im", pol, lane, want.dec[pol][lane][1], out_dec[pol][lane].im);
        if (want.phase[pol][lane] != int'(out_phase[pol][lane]))
          fail("phase", pol, lane, want.phase[pol][lane], out_phase[pol][lane]);
        if (want.pilot[pol][lane] != int'(out_pilot[pol][lane]))
          fail("pilot", pol, lane, want.pilot[pol][lane], out_pilot[pol][lane]);
      end
      if (want.slips[pol] != int'(stats[pol].slips))
        fail("slips", pol, 0, want.slips[pol], stats[pol].slips);
      if (want.pilots[pol] != int'(stats[pol].pilots))
        fail("pilots", pol, 0, want.pilots[pol], stats[pol].pilots);
      if (want.errors[pol] != int'(stats[pol].errors))
        fail("errors", pol, 0, want.errors[pol], stats[pol].errors);
      if (want.var_term[pol] != longint'(stats[pol].var_term))
        fail("var_term", pol, 0, want.var_term[pol], stats[pol].var_term);
      if (want.dense[pol] != int'(stats[pol].dense))
        fail("dense", pol, 0, want.dense[pol], stats[pol].dense);
    end
    checked++;
  endtask

  // Beat at the unit input. In follow mode the pilots carry their sequence
  // entry turned by a channel offset that jumps now and then, so s has to track it.
  task automatic drive_beat(bit mark);
    frame_start_s44 = ($urandom_range(11) == 0);
    if (follow && $urandom_range(59) == 0) channel_offset = $urandom_range(3);
    for (int pol = 0; pol < POLS; pol++) begin
      int index;
      bit counting;
      index = frame_start_s44 ? 0 : pilot_index[pol];
      counting = frame_seen || frame_start_s44;
      for (int lane = 0; lane < LANES; lane++) begin
        int span;
        int re;
        int im;
        int target;
        // Mostly inside the gain range, sometimes saturating, sometimes on an axis
        span = ($urandom_range(9) == 0) ? 32767 : 22000;
        x2_s44[pol][lane].re = Y_W'($signed($urandom_range(2 * span)) - span);
        x2_s44[pol][lane].im = Y_W'($signed($urandom_range(2 * span)) - span);
        if ($urandom_range(15) == 0) x2_s44[pol][lane].re = '0;
        if ($urandom_range(15) == 0) x2_s44[pol][lane].im = Y_W'($signed($urandom_range(8)) - 4);
        phase_s44[pol][lane] = ANGLE_W'($urandom);
        quad_s44[pol][lane]  = 2'($urandom_range(3));
        pilot_s44[pol][lane] = ($urandom_range(99) < pilot_percent);
        if (follow && pilot_s44[pol][lane]) begin
          target = mod4(int'(regs_all_cfg.pilot_seq[index%PILOT_SEQ_LEN]) + channel_offset);
          if ($urandom_range(9) == 0) target = $urandom_range(3);
          re = $urandom_range(3000, 20000);
          im = $urandom_range(3000, 20000);
          if (target == 1 || target == 2) re = -re;
          if (target >= 2) im = -im;
          turn(re, im, int'(quad_s44[pol][lane]));
          x2_s44[pol][lane].re = Y_W'(re);
          x2_s44[pol][lane].im = Y_W'(im);
        end
        if (pilot_s44[pol][lane] && counting) index++;
      end
    end
    nco_s44.base = ANGLE_W'($urandom);
    nco_s44.freq = FREQ_W'($urandom);
    mark_s44 = mark;
    valid_s44 = 1'b1;
  endtask

  // The NCO words change in gap cycles too, so a unit that takes them on the
  // wrong cycle is caught.
  task automatic drive_gap();
    valid_s44 = 1'b0;
    nco_s44.base = ANGLE_W'($urandom);
    nco_s44.freq = FREQ_W'($urandom);
  endtask

  initial begin
    longint mark_free;
    bit cfg_waiting;
    lth_cfg_t next_cfg;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    if (!$value$plusargs("name=%s", name)) name = "slip";
    void'($urandom(seed));
    gap_percent = 25;
    pilot_percent = 30;
    errors = 0;
    cycle = 0;
    mark_free = 0;
    cfg_waiting = 1'b0;
    next_cfg = CFG_RESET;
    channel_offset = 0;
    reset_model();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      cycle++;

      // Outputs of the last edge
      if (out_valid) check_output();
      else if (stats_valid) fail("stats valid without out_valid", 0, 0, 0, 1);
      if (pending.size() != 0 && pending[0].due < cycle) begin
        fail("missing output", 0, 0, pending[0].due, cycle);
        void'(pending.pop_front());
      end

      // Reset in mid-traffic, with a beat in the first cycle after release
      if (step == cycles / 2) begin
        rst_n = 1'b0;
        valid_s44 = 1'b0;
        regs_all_cfg = CFG_RESET;
        cfg_waiting = 1'b0;
        mark_free = 0;
        reset_model();
        resets++;
        @(negedge clk);
        cycle++;
        rst_n = 1'b1;
      end

      // Change the active configuration well ahead of its marked beat
      if (!cfg_waiting && cycle >= mark_free && $urandom_range(40) == 0) begin
        next_cfg = random_cfg();
        if (next_cfg.vote < beat_cfg.vote) vote_lowered++;
        regs_all_cfg = next_cfg;
        cfg_waiting  = 1'b1;
        drive_gap();
        continue;
      end

      // Stimulus: long bursts, gaps, a dense phase and a sparse phase
      case ((step % 2400) / 600)
        0: {follow, pilot_percent} = {1'b0, 32'd30};
        1: {follow, pilot_percent} = {1'b0, 32'd70};
        2: {follow, pilot_percent} = {1'b1, 32'd30};
        default: {follow, pilot_percent} = {1'b1, 32'd8};
      endcase
      if ($urandom_range(99) < gap_percent && (step % 1000) > 300) begin
        drive_gap();
      end else begin
        drive_beat(cfg_waiting);
        if (cfg_waiting) begin
          beat_cfg = next_cfg;
          cfg_waiting = 1'b0;
          mark_free = cycle + DEPTH + 1;
          marks++;
        end
        begin
          expect_t want;
          want = model_beat();
          want.due = cycle + DEPTH;
          pending.push_back(want);
        end
        beats++;
      end
    end

    // Drain
    repeat (DEPTH + 2) begin
      @(negedge clk);
      cycle++;
      if (out_valid) check_output();
      valid_s44 = 1'b0;
    end
    if (pending.size() != 0) fail("beats left", 0, 0, 0, pending.size());

    $display("%s: beats %0d checked %0d marks %0d resets %0d slips %0d dense %0d saturated %0d",
             name, beats, checked, marks, resets, slips_seen, dense_seen, saturated);
    $display("%s: matching pilots %0d corner pulls %0d vote lowered %0d errors %0d", name,
             clean_pilots, corner_pulls, vote_lowered, errors);
    if (errors == 0 && checked > 1000 && slips_seen > 0 && marks > 10 && resets == 1 &&
        (LANES <= PILOTS_PER_BEAT || dense_seen > 0)) begin
      $display("PASS: %s", name);
    end else begin
      $display("FAIL: %s", name);
      $fatal(1, "%s failed", name);
    end
    $finish;
  end

endmodule
