// Plant models for the top-level testbench
package lth_tb_pkg;

  localparam real PI = 3.14159265358979323846;
  localparam real SYMBOL_RATE = 61.44e9;
  localparam int POLS = 2;

  // Random source
  // We keep our own splitmix64 generator so that a stream depends on its seed
  // alone and never on how the simulator orders threads.
  class lth_rng;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h5DEECE66D1234567;
      have_spare = 0;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9E3779B97F4A7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned n);
      longint unsigned r;
      r = next() >> 16;
      return int'(r % longint'(n));
    endfunction

    function int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * PI * uniform();
      spare = radius * $sin(angle);
      have_spare = 1;
      return radius * $cos(angle);
    endfunction
  endclass

  // PRBS-23, x^23 + x^18 + 1
  class lth_prbs;
    bit [22:0] state;

    function new(int unsigned seed);
      state = seed[22:0];
      if (state == 0) state = 23'h7FFFFF;
    endfunction

    function bit next_bit();
      bit feedback;
      feedback = state[22] ^ state[17];
      state = {state[21:0], feedback};
      return feedback;
    endfunction

    function int unsigned next_bits(int count);
      int unsigned value;
      value = 0;
      for (int b = 0; b < count; b++) value = (value << 1) | next_bit();
      return value;
    endfunction
  endclass

  // Gray mapping
  // Square grids are Gray per axis. The cross grids start from a 4 x 8 (32QAM)
  // or 8 x 16 (128QAM) Gray rectangle and fold its two outer rows of each half
  // into the side columns, which keeps most neighbours one bit apart.
  class lth_mapper;
    static function int bits_per_symbol(int modulation);
      case (modulation)
        0: return 4;
        1: return 5;
        2: return 6;
        default: return 7;
      endcase
    endfunction

    static function int max_level(int modulation);
      case (modulation)
        0: return 3;
        1: return 5;
        2: return 7;
        default: return 11;
      endcase
    endfunction

    static function int gray_level(int unsigned code, int width);
      int unsigned index;
      index = code;
      for (int s = 1; s < width; s++) index = index ^ (code >> s);
      return 2 * int'(index) - ((1 << width) - 1);
    endfunction

    static function void map(int modulation, int unsigned bits, output int level_re,
                             output int level_im);
      int width_re;
      int width_im;
      int fold_from;
      int mag_re;
      int mag_im;
      case (modulation)
        0: begin
          width_re = 2;
          width_im = 2;
        end
        1: begin
          width_re = 2;
          width_im = 3;
        end
        2: begin
          width_re = 3;
          width_im = 3;
        end
        default: begin
          width_re = 3;
          width_im = 4;
        end
      endcase
      level_re = gray_level(bits >> width_im, width_re);
      level_im = gray_level(bits & ((1 << width_im) - 1), width_im);

      if (modulation == 1 || modulation == 3) begin
        fold_from = (modulation == 1) ? 7 : 13;
        mag_re = (level_re < 0) ? -level_re : level_re;
        mag_im = (level_im < 0) ? -level_im : level_im;
        if (mag_im >= fold_from) begin
          level_re = ((level_re < 0) ? -1 : 1) * (mag_im - ((modulation == 1) ? 2 : 4));
          level_im = ((level_im < 0) ? -1 : 1) * (((modulation == 1) ? 4 : 8) - mag_re);
        end
      end
    endfunction

    static function real mean_energy(int modulation);
      real sum;
      int count;
      int level_re;
      int level_im;
      sum = 0.0;
      count = 1 << bits_per_symbol(modulation);
      for (int unsigned b = 0; b < count; b++) begin
        map(modulation, b, level_re, level_im);
        sum += real'(level_re * level_re + level_im * level_im);
      end
      return sum / real'(count);
    endfunction

    // Inverse map, -1 for a point outside the constellation
    static int inverse[4][576];
    static bit inverse_built[4];

    static function int demap(int modulation, int level_re, int level_im);
      int test_re;
      int test_im;
      if (!inverse_built[modulation]) begin
        for (int k = 0; k < 576; k++) inverse[modulation][k] = -1;
        for (int unsigned b = 0; b < (1 << bits_per_symbol(modulation)); b++) begin
          map(modulation, b, test_re, test_im);
          inverse[modulation][(test_re + 12) * 24 + test_im + 12] = int'(b);
        end
        inverse_built[modulation] = 1;
      end
      if (level_re < -11 || level_re > 11 || level_im < -11 || level_im > 11) return -1;
      return inverse[modulation][(level_re + 12) * 24 + level_im + 12];
    endfunction
  endclass

  // One beat of both polarizations, flat over p * lanes + i
  class lth_beat;
    int lanes;
    real value_re[];
    real value_im[];
    int sym_re[];
    int sym_im[];
    bit pilot[];
    bit frame_start;
    int tx_bits[];
    int tx_re[];
    int tx_im[];

    function new(int lanes);
      this.lanes = lanes;
      value_re = new[POLS * lanes];
      value_im = new[POLS * lanes];
      sym_re = new[POLS * lanes];
      sym_im = new[POLS * lanes];
      pilot = new[POLS * lanes];
      tx_bits = new[POLS * lanes];
      tx_re = new[POLS * lanes];
      tx_im = new[POLS * lanes];
      frame_start = 0;
    endfunction
  endclass

  // Transmitter
  class lth_transmitter;
    int lanes;
    int modulation;
    int spacing;
    int pilot_spacing;
    int pilot_level;
    int pilot_seq[64];
    int frame_beats;
    bit framing;
    int beat_in_frame;
    lth_prbs prbs[POLS];

    function new(int lanes, int unsigned seed);
      this.lanes = lanes;
      modulation = 0;
      spacing = 1024;
      pilot_spacing = 32;
      pilot_level = 3;
      frame_beats = 16;
      framing = 1;
      beat_in_frame = 0;
      for (int i = 0; i < 64; i++) pilot_seq[i] = 0;
      for (int p = 0; p < POLS; p++) prbs[p] = new(seed * 2 + p + 1);
    endfunction

    function void restart_frame();
      beat_in_frame = 0;
    endfunction

    function lth_beat next_beat();
      lth_beat beat;
      int position;
      int quadrant;
      real scale;
      beat = new(lanes);
      scale = real'(spacing) / 16.0;
      beat.frame_start = framing && beat_in_frame == 0;

      for (int p = 0; p < POLS; p++) begin
        for (int i = 0; i < lanes; i++) begin
          int k;
          k = p * lanes + i;
          position = beat_in_frame * lanes + i;
          if (framing && pilot_spacing > 0 && position % pilot_spacing == 0) begin
            quadrant = pilot_seq[(position / pilot_spacing) % 64] & 3;
            beat.pilot[k] = 1;
            beat.tx_bits[k] = -1;
            beat.tx_re[k] = (quadrant == 1 || quadrant == 2) ? -pilot_level : pilot_level;
            beat.tx_im[k] = (quadrant >= 2) ? -pilot_level : pilot_level;
          end else begin
            beat.pilot[k] = 0;
            beat.tx_bits[k] = int'(prbs[p].next_bits(lth_mapper::bits_per_symbol(modulation)));
            lth_mapper::map(modulation, beat.tx_bits[k], beat.tx_re[k], beat.tx_im[k]);
          end
          beat.value_re[k] = real'(beat.tx_re[k]) * scale;
          beat.value_im[k] = real'(beat.tx_im[k]) * scale;
        end
      end

      if (framing) begin
        beat_in_frame++;
        if (beat_in_frame >= frame_beats) beat_in_frame = 0;
      end
      return beat;
    endfunction
  endclass

  // Laser, frequency offset and ramp
  class lth_laser;
    real phase;
    real frequency;
    real ramp;
    real step_variance;
    real pol_offset[POLS];
    real quarter_turn_rate;
    int injected[$];
    lth_rng rng;

    function new(lth_rng rng);
      this.rng = rng;
      phase = 0.0;
      frequency = 0.0;
      ramp = 0.0;
      step_variance = 0.0;
      quarter_turn_rate = 0.0;
      pol_offset[0] = 0.0;
      pol_offset[1] = 0.0;
    endfunction

    function void set_linewidth(real linewidth_hz);
      step_variance = 2.0 * PI * linewidth_hz / SYMBOL_RATE;
    endfunction

    function void set_offset_hz(real offset_hz);
      frequency = 2.0 * PI * offset_hz / SYMBOL_RATE;
    endfunction

    // Offset given as an A24 angle per symbol
    function void set_offset_a24(real word);
      frequency = 2.0 * PI * word / 16777216.0;
    endfunction

    function void inject_quarter_turn(int turns);
      phase += real'(turns) * PI / 2.0;
      injected.push_back(turns);
    endfunction

    function void apply(lth_beat beat);
      real turn_cos;
      real turn_sin;
      real re;
      for (int i = 0; i < beat.lanes; i++) begin
        if (quarter_turn_rate > 0.0 && rng.uniform() < quarter_turn_rate)
          inject_quarter_turn(rng.uniform() < 0.5 ? 1 : -1);
        for (int p = 0; p < POLS; p++) begin
          int k;
          k = p * beat.lanes + i;
          turn_cos = $cos(phase + pol_offset[p]);
          turn_sin = $sin(phase + pol_offset[p]);
          re = beat.value_re[k] * turn_cos - beat.value_im[k] * turn_sin;
          beat.value_im[k] = beat.value_re[k] * turn_sin + beat.value_im[k] * turn_cos;
          beat.value_re[k] = re;
        end
        phase += frequency;
        frequency += ramp;
        if (step_variance > 0.0) phase += $sqrt(step_variance) * rng.gauss();
        if (phase > PI) phase -= 2.0 * PI;
        if (phase < -PI) phase += 2.0 * PI;
      end
    endfunction
  endclass

  // AWGN at a given Es/N0
  class lth_awgn;
    real sigma;
    lth_rng rng;

    function new(lth_rng rng);
      this.rng = rng;
      sigma = 0.0;
    endfunction

    function void set_snr(real snr_db, real symbol_energy);
      sigma = $sqrt(symbol_energy / (2.0 * $pow(10.0, snr_db / 10.0)));
    endfunction

    function void apply(lth_beat beat);
      if (sigma == 0.0) return;
      for (int k = 0; k < POLS * beat.lanes; k++) begin
        beat.value_re[k] += sigma * rng.gauss();
        beat.value_im[k] += sigma * rng.gauss();
      end
    endfunction
  endclass

  // 10-bit quantizer with saturation
  class lth_quantizer;
    real gain;

    function new();
      gain = 1.0;
    endfunction

    static function int quantize_one(real value);
      real rounded;
      rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
      if (rounded > 511.0) return 511;
      if (rounded < -512.0) return -512;
      return int'(rounded);
    endfunction

    function void apply(lth_beat beat);
      for (int k = 0; k < POLS * beat.lanes; k++) begin
        beat.sym_re[k] = quantize_one(beat.value_re[k] * gain);
        beat.sym_im[k] = quantize_one(beat.value_im[k] * gain);
      end
    endfunction
  endclass

  // Gaps between beats
  class lth_gaps;
    real probability;
    int max_length;
    lth_rng rng;

    function new(lth_rng rng);
      this.rng = rng;
      probability = 0.0;
      max_length = 1;
    endfunction

    function int next_gap();
      if (probability <= 0.0 || rng.uniform() >= probability) return 0;
      if (rng.uniform() < 0.1) return rng.range(1, max_length * 8);
      return rng.range(1, max_length);
    endfunction
  endclass

  // Bit errors on data symbols
  class lth_ber;
    longint unsigned bits;
    longint unsigned errors;
    longint unsigned symbols;
    longint unsigned symbol_errors;

    function new();
      clear();
    endfunction

    function void clear();
      bits = 0;
      errors = 0;
      symbols = 0;
      symbol_errors = 0;
    endfunction

    function void count(int modulation, int tx_bits, int level_re, int level_im);
      int rx_bits;
      int width;
      if (tx_bits < 0) return;
      width = lth_mapper::bits_per_symbol(modulation);
      rx_bits = lth_mapper::demap(modulation, level_re, level_im);
      symbols++;
      bits += width;
      if (rx_bits < 0) begin
        symbol_errors++;
        errors += width;
      end else if (rx_bits != tx_bits) begin
        symbol_errors++;
        errors += $countones(rx_bits ^ tx_bits);
      end
    endfunction

    function real rate();
      return (bits == 0) ? 0.0 : real'(errors) / real'(bits);
    endfunction
  endclass

endpackage
