// Self-checking testbench of lth_stage1 against the stage-1 formulas
module tb_stage1 #(
    parameter int LANES  = 4,
    parameter int CYCLES = 4000
);

  import lth_pkg::*;

  localparam int LATENCY = T_S1_OUT - T_IN;
  localparam int MIN_CHECKED = 300;

  localparam longint ATAN[16] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81
  };

  logic clk;
  logic rst_n;
  lth_cfg_t regs_all_cfg;
  logic ingress_stage1_valid_s1;
  logic ingress_stage1_mark_s1;
  lth_sym_t [POLS-1:0][LANES-1:0] ingress_stage1_sym_s1;
  logic tracker_stage1_valid_s2;
  lth_nco_t tracker_stage1_nco_s2;
  logic stage1_unwrap_valid_s23;
  logic signed [POLS-1:0][LANES-1:0][THETA1_W-1:0] stage1_unwrap_theta1_s23;

  lth_stage1 #(
      .LANES(LANES)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_all_cfg            (regs_all_cfg),
      .ingress_stage1_valid_s1 (ingress_stage1_valid_s1),
      .ingress_stage1_mark_s1  (ingress_stage1_mark_s1),
      .ingress_stage1_sym_s1   (ingress_stage1_sym_s1),
      .tracker_stage1_valid_s2 (tracker_stage1_valid_s2),
      .tracker_stage1_nco_s2   (tracker_stage1_nco_s2),
      .stage1_unwrap_valid_s23 (stage1_unwrap_valid_s23),
      .stage1_unwrap_theta1_s23(stage1_unwrap_theta1_s23)
  );

  // Per-symbol terms and per-beat settings since the last reset
  longint term_re[POLS][$];
  longint term_im[POLS][$];
  int beat_half[$];
  bit beat_joint[$];
  int release_cycle[$];
  int release_beat[$];

  lth_cfg_t cfg;
  lth_nco_t nco_next;
  bit nco_pending;
  int cycle;
  int checked;
  int errors;
  int resets;
  int commits;
  int mark_guard;
  int zero_symbols;
  int saturated_index;
  int joint_beats;
  string name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic longint wrap(longint value, int bits);
    longint modulus;
    longint reduced;

    modulus = longint'(1) << bits;
    reduced = value % modulus;
    if (reduced < 0) begin
      reduced += modulus;
    end
    if (reduced >= modulus / 2) begin
      reduced -= modulus;
    end
    return reduced;
  endfunction

  function automatic longint modulo(longint value, int bits);
    longint modulus;
    longint reduced;

    modulus = longint'(1) << bits;
    reduced = value % modulus;
    return (reduced < 0) ? reduced + modulus : reduced;
  endfunction

  // vec(X, Y; n, G), angle and magnitude
  function automatic void vec(input longint x_in, input longint y_in, input int n, input int g,
                              output longint angle, output longint magnitude);
    longint x;
    longint y;
    longint z;
    longint x_next;

    x = x_in * (longint'(1) << g);
    y = y_in * (longint'(1) << g);
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = longint'(1) << 23;
    end
    for (int i = 0; i < n; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + ATAN[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - ATAN[i];
      end
      x = x_next;
    end
    angle = wrap(z, 24);
    magnitude = x;
  endfunction

  function automatic longint round_away(real value);
    return (value >= 0.0) ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic int bit_length(longint value);
    int length;

    length = 0;
    while (value > 0) begin
      length++;
      value = value >>> 1;
    end
    return length;
  endfunction

  function automatic int magnitude_bits(longint value);
    return (value >= 0) ? bit_length(value) : bit_length(-value - 1);
  endfunction

  function automatic void norm(input longint x_in, input longint y_in, input int bits,
                               output longint x_out, output longint y_out);
    int excess;

    excess = ((magnitude_bits(x_in) > magnitude_bits(y_in)) ?
        magnitude_bits(x_in) : magnitude_bits(y_in)) - bits;
    if (excess >= 0) begin
      x_out = x_in >>> excess;
      y_out = y_in >>> excess;
    end else begin
      x_out = x_in * (longint'(1) << -excess);
      y_out = y_in * (longint'(1) << -excess);
    end
  endfunction

  // Term of one symbol under the settings of its beat
  function automatic void term(input longint re, input longint im, input longint nco,
                               input lth_cfg_t settings, output longint out_re,
                               output longint out_im);
    longint angle;
    longint radius;
    longint h;
    longint u;
    longint e;
    longint d;
    longint cos_u;
    longint sin_u;
    longint fine_cos;
    longint fine_sin;
    longint index;
    longint weight;
    real phase;

    if (re == 0 && im == 0) begin
      angle  = 0;
      radius = 0;
    end else begin
      vec(re, im, 14, 8, angle, radius);
    end
    h = modulo(angle - nco, 22);
    u = modulo((h + (longint'(1) << 13)) >>> 14, 8);
    e = modulo(h + (longint'(1) << 13), 14) - (longint'(1) << 13);
    d = (e * 201 + (longint'(1) << 9)) >>> 10;
    phase = 2.0 * 3.14159265358979323846 * real'(u) / 256.0;
    cos_u = round_away(4095.0 * $cos(phase));
    sin_u = round_away(4095.0 * $sin(phase));
    fine_cos = (cos_u * (longint'(1) << 17) - sin_u * d + (longint'(1) << 16)) >>> 17;
    fine_sin = (sin_u * (longint'(1) << 17) + cos_u * d + (longint'(1) << 16)) >>> 17;
    index = radius >>> (settings.rshift + 8);
    if (index > 31) begin
      index = 31;
      saturated_index++;
    end
    weight = longint'($signed(settings.weights[index]));
    out_re = (weight * fine_cos + 2) >>> 2;
    out_im = (weight * fine_sin + 2) >>> 2;
  endfunction

  function automatic longint theta1(int beat, int pol, int lane);
    longint field_re;
    longint field_im;
    longint norm_re;
    longint norm_im;
    longint angle;
    longint magnitude;
    int centre;

    field_re = 0;
    field_im = 0;
    centre   = beat * LANES + lane;
    for (int p = 0; p < POLS; p++) begin
      if (p == pol || beat_joint[beat]) begin
        for (int k = centre - beat_half[beat]; k <= centre + beat_half[beat]; k++) begin
          if (k >= 0) begin
            field_re += term_re[p][k];
            field_im += term_im[p][k];
          end
        end
      end
    end
    norm(field_re, field_im, 14, norm_re, norm_im);
    if (norm_re == 0 && norm_im == 0) begin
      angle = 0;
    end else begin
      vec(norm_re, norm_im, 12, 2, angle, magnitude);
    end
    return wrap((angle + 128) >>> 8, 16);
  endfunction

  task automatic check_outputs();
    bit due;
    longint expected;

    due = release_cycle.size() != 0 && release_cycle[0] == cycle;
    if (stage1_unwrap_valid_s23 !== due) begin
      $display("FAIL: %s cycle %0d valid %b, expected %b", name, cycle, stage1_unwrap_valid_s23,
               due);
      errors++;
    end
    if (due) begin
      for (int p = 0; p < POLS; p++) begin
        for (int i = 0; i < LANES; i++) begin
          expected = theta1(release_beat[0], p, i);
          if (longint'($signed(stage1_unwrap_theta1_s23[p][i])) != expected) begin
            $display("FAIL: %s cycle %0d beat %0d pol %0d lane %0d theta1 %0d, expected %0d",
                     name, cycle, release_beat[0], p, i, $signed(stage1_unwrap_theta1_s23[p][i]),
                     expected);
            errors++;
          end
        end
      end
      checked++;
      void'(release_cycle.pop_front());
      void'(release_beat.pop_front());
    end
  endtask

  function automatic lth_cfg_t random_cfg();
    lth_cfg_t settings;
    int max_n1;

    settings = CFG_RESET;
    max_n1 = 2 * LANES - 1;
    case ($urandom_range(0, 3))
      0: settings.n1 = 8'd1;
      1: settings.n1 = 8'(max_n1);
      default: settings.n1 = 8'(2 * $urandom_range(0, LANES - 1) + 1);
    endcase
    settings.joint  = 1'($urandom);
    settings.rshift = 3'($urandom);
    for (int w = 0; w < WEIGHTS; w++) begin
      case ($urandom_range(0, 5))
        0: settings.weights[w] = 8'h7f;
        1: settings.weights[w] = 8'h80;
        default: settings.weights[w] = 8'($urandom);
      endcase
    end
    return settings;
  endfunction

  function automatic lth_sym_t random_symbol(int scale);
    lth_sym_t symbol;

    case ($urandom_range(0, 9))
      0: symbol = '0;
      1: symbol = '{re: -10'sd512, im: -10'sd512};
      2: symbol = '{re: -10'sd512, im: 10'sd0};
      default: begin
        symbol.re = 10'($urandom_range(0, 2 * scale) - scale);
        symbol.im = 10'($urandom_range(0, 2 * scale) - scale);
      end
    endcase
    return symbol;
  endfunction

  task automatic drive_idle();
    ingress_stage1_valid_s1 = 1'b0;
    ingress_stage1_mark_s1  = 1'($urandom);
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        ingress_stage1_sym_s1[p][i] = lth_sym_t'($urandom);
      end
    end
  endtask

  // A marked beat changes the configuration in its own cycle at the stage input
  task automatic drive_beat();
    int beat;
    int scale;
    bit mark;
    longint re;
    longint im;
    longint nco;
    longint t_re;
    longint t_im;

    beat = beat_half.size();
    mark = mark_guard == 0 && $urandom_range(0, 7) == 0;
    if (mark) begin
      cfg = random_cfg();
      commits++;
      mark_guard = 3 * LATENCY;
    end
    regs_all_cfg = cfg;
    nco_next.base = 24'($urandom);
    nco_next.freq = ($urandom_range(0, 3) == 0) ? 16'sh8000 : 16'($urandom);
    nco_pending = 1'b1;
    case ($urandom_range(0, 3))
      0: scale = 3;
      1: scale = 40;
      2: scale = 200;
      default: scale = 511;
    endcase
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        ingress_stage1_sym_s1[p][i] = random_symbol(scale);
        re = longint'(ingress_stage1_sym_s1[p][i].re);
        im = longint'(ingress_stage1_sym_s1[p][i].im);
        if (re == 0 && im == 0) begin
          zero_symbols++;
        end
        nco = modulo(longint'(nco_next.base) + i * longint'(nco_next.freq), 24);
        term(re, im, nco, cfg, t_re, t_im);
        term_re[p].push_back(t_re);
        term_im[p].push_back(t_im);
      end
    end
    // N1 beyond 2 * LANES - 1 (only the reset value) is taken as 2 * LANES - 1
    beat_half.push_back((int'(cfg.n1) / 2 > LANES - 1) ? LANES - 1 : int'(cfg.n1) / 2);
    beat_joint.push_back(cfg.joint);
    if (cfg.joint) begin
      joint_beats++;
    end
    ingress_stage1_valid_s1 = 1'b1;
    ingress_stage1_mark_s1  = mark;
    if (beat > 0) begin
      release_cycle.push_back(cycle + LATENCY);
      release_beat.push_back(beat - 1);
    end
  endtask

  task automatic forget();
    for (int p = 0; p < POLS; p++) begin
      term_re[p].delete();
      term_im[p].delete();
    end
    beat_half.delete();
    beat_joint.delete();
    release_cycle.delete();
    release_beat.delete();
    cfg = CFG_RESET;
    regs_all_cfg = CFG_RESET;
    nco_pending = 1'b0;
    mark_guard = 0;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    check_outputs();
    if (mark_guard > 0) begin
      mark_guard--;
    end

    // NCO words follow their beat by one cycle
    tracker_stage1_valid_s2 = nco_pending;
    tracker_stage1_nco_s2   = nco_pending ? nco_next : lth_nco_t'({$urandom, $urandom});
    nco_pending             = 1'b0;
  endtask

  initial begin
    name = $sformatf("stage1_L%0d", LANES);
    checked = 0;
    errors = 0;
    resets = 0;
    commits = 0;
    zero_symbols = 0;
    saturated_index = 0;
    joint_beats = 0;
    cycle = 0;
    forget();
    rst_n = 1'b0;
    drive_idle();
    tracker_stage1_valid_s2 = 1'b0;
    tracker_stage1_nco_s2 = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < CYCLES) begin
      step();

      // One reset in mid-traffic, between clock edges
      if (cycle == CYCLES / 2) begin
        #2 rst_n = 1'b0;
        forget();
        resets++;
        repeat (3) begin
          step();
          drive_idle();
          ingress_stage1_valid_s1 = 1'($urandom);
        end
        rst_n = 1'b1;
      end

      if ($urandom_range(0, 3) != 0) begin
        drive_beat();
      end else begin
        drive_idle();
        if ($urandom_range(0, 15) == 0) begin
          repeat ($urandom_range(1, 30)) begin
            step();
            drive_idle();
          end
        end
      end
    end

    // One more beat releases the last window
    step();
    drive_beat();
    repeat (LATENCY + 3) begin
      step();
      drive_idle();
    end

    if (release_cycle.size() != 0) begin
      $display("FAIL: %s %0d beats never released", name, release_cycle.size());
      errors++;
    end
    if (checked < MIN_CHECKED || commits < 10 || zero_symbols == 0 || saturated_index == 0 ||
        joint_beats == 0 || resets == 0) begin
      $display("FAIL: %s weak coverage: %0d beats, %0d commits, %0d zeros, %0d joint beats",
               name, checked, commits, zero_symbols, joint_beats);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %s %0d errors, %0d beats checked", name, errors, checked);
    end
    $display("PASS: %s %0d beats checked, %0d commits, %0d resets", name, checked, commits,
             resets);
    $finish;
  end

endmodule
