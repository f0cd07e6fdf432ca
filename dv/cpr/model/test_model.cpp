// Self-test of the reference model against hand-worked and independent computations
#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "lth_model.h"

using namespace lth;

namespace {

constexpr double kPi = 3.14159265358979323846;

int cases_passed = 0;
int cases_failed = 0;

class Case {
 public:
  explicit Case(std::string name) : name_(std::move(name)) {}
  ~Case() {
    if (errors_ == 0) {
      ++cases_passed;
      std::printf("PASS %s\n", name_.c_str());
    } else {
      ++cases_failed;
      std::printf("FAIL %s (%d errors)\n", name_.c_str(), errors_);
    }
  }

  bool expect(bool ok, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (ok) return true;
    if (errors_ < 6) {
      std::printf("  %s: ", name_.c_str());
      va_list args;
      va_start(args, format);
      std::vprintf(format, args);
      va_end(args);
      std::printf("\n");
    }
    ++errors_;
    return false;
  }

 private:
  std::string name_;
  int errors_ = 0;
};

// QAM transmitter with QPSK pilots at fixed lanes
struct Transmitter {
  int lanes = 16;
  int mod = 0;
  double scale = 64.0;
  double phase = 0.0;
  double step = 0.0;  // radians per symbol
  double snr_db = 1000.0;
  double linewidth = 0.0;  // laser linewidth times the symbol period
  std::vector<int> pilot_lanes;
  std::vector<int> extra_pilot_lanes;  // only in the frame-start beat
  long frame_start_beat = -1;
  const int* pilot_seq = nullptr;
  std::mt19937_64 rng{12345};

  // sent levels per beat, [(p * lanes + i) * 2 + 0/1]
  std::vector<std::vector<int>> levels;
  long pilot_index[kPols] = {0, 0};
  bool frame_seen = false;
  double walk = 0.0;
  std::vector<double> walk_of_lane;

  void qam_point(int& a, int& b) {
    const int lmax = mod_lmax(mod);
    const int per_axis = lmax + 1;
    for (;;) {
      a = 2 * static_cast<int>(rng() % per_axis) - lmax;
      b = 2 * static_cast<int>(rng() % per_axis) - lmax;
      if (mod == 1 && std::abs(a) == 5 && std::abs(b) == 5) continue;
      if (mod == 3 && std::abs(a) >= 9 && std::abs(b) >= 9) continue;
      return;
    }
  }

  void beat(long index, std::vector<int>& sym, std::vector<int>& pilot, int& frame_start) {
    sym.assign(static_cast<size_t>(4 * lanes), 0);
    pilot.assign(static_cast<size_t>(2 * lanes), 0);
    std::vector<int> sent(static_cast<size_t>(4 * lanes), 0);
    frame_start = index == frame_start_beat;
    if (frame_start) {
      frame_seen = true;
      pilot_index[0] = pilot_index[1] = 0;
    }

    double es = 0.0;
    {
      int count = 0;
      const int lmax = mod_lmax(mod);
      for (int a = -lmax; a <= lmax; a += 2)
        for (int b = -lmax; b <= lmax; b += 2) {
          if (mod == 1 && std::abs(a) == 5 && std::abs(b) == 5) continue;
          if (mod == 3 && std::abs(a) >= 9 && std::abs(b) >= 9) continue;
          es += (a * a + b * b) * scale * scale;
          ++count;
        }
      es /= count;
    }
    const double sigma = std::sqrt(es / std::pow(10.0, snr_db / 10.0) / 2.0);
    std::normal_distribution<double> noise(0.0, 1.0);

    // Both polarizations share one laser, so they see the same random walk
    walk_of_lane.assign(static_cast<size_t>(lanes), 0.0);
    if (linewidth > 0.0)
      for (int i = 0; i < lanes; ++i) {
        walk += std::sqrt(2.0 * kPi * linewidth) * noise(rng);
        walk_of_lane[static_cast<size_t>(i)] = walk;
      }

    for (int p = 0; p < kPols; ++p)
      for (int i = 0; i < lanes; ++i) {
        const size_t at = static_cast<size_t>(p * lanes + i);
        bool is_pilot = false;
        for (int l : pilot_lanes) is_pilot |= l == i;
        if (frame_start)
          for (int l : extra_pilot_lanes) is_pilot |= l == i;

        int a, b;
        if (is_pilot) {
          int quad = static_cast<int>(rng() % 4);
          if (frame_seen && pilot_seq) quad = pilot_seq[pilot_index[p] % kPilotSeq];
          if (frame_seen) ++pilot_index[p];
          a = (quad == 0 || quad == 3) ? 3 : -3;
          b = quad < 2 ? 3 : -3;
        } else {
          qam_point(a, b);
        }
        pilot[at] = is_pilot;
        sent[2 * at] = a;
        sent[2 * at + 1] = b;

        const double k = double(index * lanes + i);
        const std::complex<double> x =
            std::complex<double>(a * scale, b * scale) *
                std::polar(1.0, phase + step * k + walk_of_lane[static_cast<size_t>(i)]) +
            std::complex<double>(sigma * noise(rng), sigma * noise(rng));
        sym[2 * at] = static_cast<int>(std::clamp(std::lround(x.real()), -512L, 511L));
        sym[2 * at + 1] = static_cast<int>(std::clamp(std::lround(x.imag()), -512L, 511L));
      }
    levels.push_back(sent);
  }
};

double wrap14(double d) {
  d = std::fmod(d, 16384.0);
  if (d >= 8192.0) d -= 16384.0;
  if (d < -8192.0) d += 16384.0;
  return d;
}

double to14(double radians) { return radians * 16384.0 / (2.0 * kPi); }

void fill_weights(Config& s, int mod, double snr_db) {
  link_weights(mod, snr_db, s.spacing, s.rshift, true, true, s.weight);
}

// CORDIC examples worked by hand, n = 4 and G = 2 unless noted

void test_cordic_examples() {
  Case t("cordic hand examples");

  Polar p = vec(3, 4, 4, 2);
  t.expect(p.angle == 2348987 && p.mag == 34 && !p.fold && p.dirs == 3,
           "vec(3,4): angle %lld mag %lld", (long long)p.angle, (long long)p.mag);

  p = vec(-3, 4, 4, 2);
  t.expect(p.angle == 6039621 && p.mag == 32 && p.fold && p.dirs == 12,
           "vec(-3,4): angle %lld mag %lld", (long long)p.angle, (long long)p.mag);

  const Vec2 r = rot(5, 0, 1 << 21, 3, 1, false);
  t.expect(r.x == 8 && r.y == 14, "rot(5,0,45deg): %lld %lld", (long long)r.x, (long long)r.y);

  const Vec2 f = rot(5, 0, 1 << 23, 3, 1, true);
  t.expect(f.x == -17 && f.y == -1, "rot(5,0,180deg,fold): %lld %lld", (long long)f.x,
           (long long)f.y);

  Vec2 q = paired_turn({3, 4}, vec(3, 4, 4, 2), 4, 0);
  t.expect(q.x == 9 && q.y == 0, "paired turn of (3,4): %lld %lld", (long long)q.x, (long long)q.y);
  q = paired_turn({-3, 4}, vec(-3, 4, 4, 2), 4, 0);
  t.expect(q.x == 8 && q.y == -1, "paired turn of (-3,4): %lld %lld", (long long)q.x,
           (long long)q.y);

  t.expect(sb(0) == 0 && sb(-1) == 0 && sb(1) == 1 && sb(-2) == 1 && sb(255) == 8 &&
               sb(-256) == 8 && sb(-257) == 9,
           "sb");
  Vec2 n = norm(3, -5, 6);
  t.expect(n.x == 24 && n.y == -40, "norm up: %lld %lld", (long long)n.x, (long long)n.y);
  n = norm(-1000, 7, 4);
  t.expect(n.x == -16 && n.y == 0, "norm down: %lld %lld", (long long)n.x, (long long)n.y);
  n = norm(0, 0, 14);
  t.expect(n.x == 0 && n.y == 0, "norm zero");

  t.expect(asr(-10, 2) == -3 && asr(-1, 5) == -1 && wrap(1 << 23, 24) == -(1 << 23) &&
               wrap(-(1 << 15) - 1, 16) == (1 << 15) - 1,
           "shift and wrap");
}

// CORDIC accuracy over the full input range

void test_cordic_bounds() {
  Case t("cordic error bounds");
  const double k12 = cordic_gain(12);

  for (int x = -512; x < 512; ++x)
    for (int y = -512; y < 512; ++y) {
      if (x == 0 && y == 0) continue;
      const Polar p = vec(x, y, 12, 4);
      const double radius = std::hypot(x, y) * 16.0;
      const double residual = std::atan(std::ldexp(1.0, -11));
      const double angle_bound = residual + 24.0 / radius;
      const double angle = p.angle * 2.0 * kPi / 16777216.0;
      double err = std::remainder(angle - std::atan2(y, x), 2.0 * kPi);
      t.expect(std::fabs(err) <= angle_bound, "vec angle (%d,%d) err %g", x, y, err);
      const double mag_bound = k12 * radius * (1.0 - std::cos(residual)) + 24.0;
      t.expect(std::fabs(double(p.mag) - k12 * radius) <= mag_bound, "vec mag (%d,%d) %lld", x, y,
               (long long)p.mag);
    }

  std::mt19937_64 rng(7);
  const double k16 = cordic_gain(16);
  for (int n = 0; n < 200000; ++n) {
    const int x = static_cast<int>(rng() % 1024) - 512;
    const int y = static_cast<int>(rng() % 1024) - 512;
    const i64 angle = static_cast<i64>(rng() % 16777216) - 8388608;
    const Vec2 r = rot(x, y, angle, 16, 10, true);
    const double a = angle * 2.0 * kPi / 16777216.0;
    const double gain = k16 * 1024.0;
    const double ex = gain * (x * std::cos(a) - y * std::sin(a));
    const double ey = gain * (x * std::sin(a) + y * std::cos(a));
    const double bound = gain * std::hypot(x, y) * std::atan(std::ldexp(1.0, -15)) + 40.0;
    t.expect(std::hypot(r.x - ex, r.y - ey) <= bound, "rot (%d,%d) by %lld", x, y, (long long)angle);
  }
}

// Stage-1 polar form and fourth-harmonic point against the bounds of the specification

void test_stage1_term() {
  Case t("stage-1 term arithmetic");

  // Worked by hand
  const struct {
    i64 h, c, s;
  } hand[] = {{0, 4095, 0}, {1 << 20, 0, 4095}, {100, 4095, 1}, {(1 << 22) - 100, 4095, -1},
              {1 << 21, -4095, 0}};
  for (const auto& ex : hand) {
    const Vec2 p = harmonic_point(ex.h);
    t.expect(p.x == ex.c && p.y == ex.s, "h %lld: (%lld, %lld), not (%lld, %lld)",
             (long long)ex.h, (long long)p.x, (long long)p.y, (long long)ex.c, (long long)ex.s);
  }

  // Every h
  double worst_angle = 0.0, worst_gain = 0.0;
  i64 widest_term = 0;
  for (i64 h = 0; h < (i64{1} << 22); ++h) {
    const Vec2 p = harmonic_point(h);
    t.expect(std::llabs(p.x) <= 4095 && std::llabs(p.y) <= 4095, "h %lld: (%lld, %lld) out of range",
             (long long)h, (long long)p.x, (long long)p.y);
    const double want = 2.0 * kPi * double(h) / double(1 << 22);
    const double off = std::remainder(std::atan2(p.y, p.x) - want, 2.0 * kPi);
    worst_angle = std::max(worst_angle, std::fabs(off));
    worst_gain = std::max(worst_gain, std::fabs(std::hypot(p.x, p.y) / 4095.0 - 1.0));
    for (i64 w : {-128, 127}) {
      widest_term = std::max<i64>(widest_term, std::llabs(asr(w * p.x + 2, 2)));
      widest_term = std::max<i64>(widest_term, std::llabs(asr(w * p.y + 2, 2)));
    }
  }
  t.expect(worst_angle <= 3.0e-4, "table angle off by %.3g rad", worst_angle);
  t.expect(worst_gain <= 4e-4, "table magnitude off by %.3g", worst_gain);
  t.expect(widest_term <= 131040, "term component %lld", (long long)widest_term);

  // Polar angle of every input of magnitude 50 or more
  double worst_polar = 0.0;
  for (int x = -512; x < 512; ++x)
    for (int y = -512; y < 512; ++y) {
      if (std::hypot(x, y) < 50.0) continue;
      const Polar p = vec(x, y, 14, 8);
      const double angle = p.angle * 2.0 * kPi / 16777216.0;
      const double err = std::remainder(angle - std::atan2(y, x), 2.0 * kPi);
      worst_polar = std::max(worst_polar, std::fabs(err) * 16384.0 / (2.0 * kPi));
    }
  t.expect(worst_polar <= 0.76, "polar angle off by %.3f output LSB", worst_polar);
  std::printf("  table angle %.3g rad, magnitude %.3g, widest term %lld, polar angle %.3f LSB\n",
              worst_angle, worst_gain, (long long)widest_term, worst_polar);
}

// Serial unwrapper on hand-made sequences

void test_unwrapper() {
  Case t("unwrapper boundaries");
  struct Step {
    i64 theta;
    int m;
  };
  const std::vector<Step> steps = {
      {32767, 0},   // +2**15 - 1
      {-1, 0},      // exactly -2**15, no step
      {32767, 3},   // exactly +2**15, step -1
      {-2, 0},      // -2**15 - 1, step +1
      {-32768, 0},  // -32766
      {32767, 3},   // +65535
      {-32768, 0},  // -65535
      {-16384, 0},  {0, 0},      {16384, 0},  {-32768, 1}, {-16384, 1}, {0, 1},
      {16384, 1},   {-32768, 2}, {-16384, 2}, {0, 2},      {16384, 2},  {-32768, 3},
      {-16384, 3},  {0, 3},      {16384, 3},  {-32768, 0}, {-30000, 0}, {32000, 3},
      {-32000, 0},
  };
  Unwrapper u;
  for (size_t i = 0; i < steps.size(); ++i) {
    const int m = u.step(steps[i].theta);
    t.expect(m == steps[i].m, "step %zu theta %lld: m %d expected %d", i,
             (long long)steps[i].theta, m, steps[i].m);
  }
}

// Slicer hand cases and nearest-point search

void test_slicer_hand() {
  Case t("slicer hand cases");
  struct Item {
    int mod;
    i64 re, im;
    int lre, lim;
  };
  const std::vector<Item> items = {
      {0, 0, -1, 1, -1},        {0, 200, 199, 3, 1},      {0, -200, -201, -1, -3},
      {0, 100000, -100000, 3, -3},
      {1, 450, 450, 5, 3},      {1, 450, 460, 3, 5},      {1, -450, 470, -3, 5},
      {1, -460, -450, -5, -3},  {1, 400, -399, 5, -3},    {1, 10000, 9000, 5, 3},
      {2, 5000, -5000, 7, -7},  {2, 600, 599, 7, 5},      {2, -600, -601, -5, -7},
      {3, 900, 950, 7, 9},      {3, 1200, 1200, 11, 7},   {3, -1000, 850, -9, 7},
      {3, 800, 800, 9, 7},      {3, 799, 800, 7, 9},      {3, -1001, -100000, -7, -11},
      {3, 1000, 700, 11, 7},
  };
  for (const Item& it : items) {
    const Vec2 d = slice({it.re, it.im}, 100, it.mod);
    t.expect(d.x == it.lre && d.y == it.lim, "mod %d (%lld,%lld): (%lld,%lld) expected (%d,%d)",
             it.mod, (long long)it.re, (long long)it.im, (long long)d.x, (long long)d.y, it.lre,
             it.lim);
  }
}

void test_slicer_nearest() {
  Case t("slicer nearest point");
  std::mt19937_64 rng(99);
  for (int mod = 0; mod < 4; ++mod) {
    std::vector<Vec2> points;
    const int lmax = mod_lmax(mod);
    for (int a = -lmax; a <= lmax; a += 2)
      for (int b = -lmax; b <= lmax; b += 2) {
        if (mod == 1 && std::abs(a) == 5 && std::abs(b) == 5) continue;
        if (mod == 3 && std::abs(a) >= 9 && std::abs(b) >= 9) continue;
        points.push_back({a, b});
      }
    const size_t expected_size[4] = {16, 32, 64, 128};
    t.expect(points.size() == expected_size[mod], "point count %zu", points.size());

    for (int n = 0; n < 200000; ++n) {
      const i64 ds = 16 + static_cast<i64>(rng() % 2000);
      const i64 span = 30 * ds;
      const i64 re = static_cast<i64>(rng() % (2 * span + 1)) - span;
      const i64 im = static_cast<i64>(rng() % (2 * span + 1)) - span;
      const Vec2 d = slice({re, im}, ds, mod);

      i64 best = INT64_MAX;
      for (const Vec2& q : points) {
        const i64 dx = re - q.x * ds, dy = im - q.y * ds;
        best = std::min(best, dx * dx + dy * dy);
      }
      const i64 dx = re - d.x * ds, dy = im - d.y * ds;
      bool member = false;
      for (const Vec2& q : points) member |= q.x == d.x && q.y == d.y;
      t.expect(member && dx * dx + dy * dy == best, "mod %d ds %lld (%lld,%lld) -> (%lld,%lld)", mod,
               (long long)ds, (long long)re, (long long)im, (long long)d.x, (long long)d.y);
    }
  }
}

// Window sums against brute force, with window changes and zeros before reset

void test_windows() {
  Case t("window sums");
  const int lanes = 8;
  Model model(lanes, true, true, true);
  std::mt19937_64 rng(3);

  Config s;
  for (int& w : s.weight) w = static_cast<int>(rng() % 256) - 128;
  std::vector<int> n1_of_beat, n2_of_beat;
  const int n1_set[] = {17, 7, 13, 1};
  const int n2_set[] = {15, 5, 11, 1};
  const int joint_set[] = {0, 0, 1, 0};

  // the first segment keeps the reset N1 = 17, which is clamped to 15 at this width
  for (int b = 0; b < 48; ++b) {
    if (b % 12 == 0) {
      s.n1 = n1_set[b / 12];
      s.n2 = n2_set[b / 12];
      s.joint = joint_set[b / 12];
      model.config(s.words().data());
    }
    n1_of_beat.push_back(s.n1);
    n2_of_beat.push_back(s.n2);

    std::vector<int> sym(4 * lanes), pilot(2 * lanes, 0);
    for (int& v : sym) v = static_cast<int>(rng() % 1024) - 512;
    model.push(sym.data(), pilot.data(), false);

    const i64 done = b - 2;
    if (done < 0) continue;
    const Beat* beat = model.beat(done);
    t.expect(beat != nullptr, "beat %lld missing", (long long)done);
    if (!beat) continue;
    for (int p = 0; p < kPols; ++p)
      for (int i = 0; i < lanes; ++i) {
        const i64 n = done * lanes + i;
        const i64 h1 = (std::min(n1_of_beat[static_cast<size_t>(done)], 2 * lanes - 1) - 1) / 2;
        const i64 h2 = (n2_of_beat[static_cast<size_t>(done)] - 1) / 2;
        i64 s1x = 0, s1y = 0, s2x = 0, s2y = 0;
        for (i64 k = n - 63; k <= n + 63; ++k) {
          if (k < 0) continue;
          const Beat* kb = model.beat(k / lanes);
          if (!kb) continue;
          const Symbol& ks = kb->sym[p][static_cast<size_t>(k % lanes)];
          if (std::llabs(k - n) <= h1) {
            s1x += ks.term1.x;
            s1y += ks.term1.y;
          }
          if (std::llabs(k - n) <= h2) {
            s2x += ks.term2.x;
            s2y += ks.term2.y;
          }
        }
        const Symbol& sym_n = beat->sym[p][static_cast<size_t>(i)];
        t.expect(sym_n.sum1.x == s1x && sym_n.sum1.y == s1y, "S1 beat %lld lane %d pol %d",
                 (long long)done, i, p);
        t.expect(sym_n.sum2.x == s2x && sym_n.sum2.y == s2y, "S2 beat %lld lane %d pol %d",
                 (long long)done, i, p);
        t.expect(std::llabs(sym_n.sum1.x) < (1 << 25) && std::llabs(sym_n.sum1.y) < (1 << 25),
                 "S1 width");
      }
  }
}

// Run a model on a transmitter, calling back with every output beat

using Check = std::function<void(long, const Output&)>;

void run(Model& model, Transmitter& tx, long beats, const Check& check) {
  std::vector<int> sym, pilot;
  int frame_start = 0;
  long out_index = 0;
  Output out;
  for (long b = 0; b < beats; ++b) {
    tx.beat(b, sym, pilot, frame_start);
    model.push(sym.data(), pilot.data(), frame_start != 0);
    while (model.pop(out)) check(out_index++, out);
  }
}

// Noiseless 16QAM at a constant phase, tracker off

void test_constant_phase(bool joint) {
  Case t(joint ? "constant phase, joint" : "constant phase");
  const int lanes = 16;
  for (double phase : {0.3, -0.7, 0.0, 0.6}) {
    Model model(lanes, true, true, true);
    Config s;
    s.spacing = 960;
    s.joint = joint;
    fill_weights(s, 0, 20.0);
    model.config(s.words().data());

    Transmitter tx;
    tx.lanes = lanes;
    tx.scale = s.spacing / 16.0;
    tx.phase = phase;
    double worst = 0.0;
    run(model, tx, 40, [&](long b, const Output& out) {
      const std::vector<int>& sent = tx.levels[static_cast<size_t>(b)];
      for (int p = 0; p < kPols; ++p)
        for (int i = 0; i < lanes; ++i) {
          const size_t at = static_cast<size_t>(p * lanes + i);
          t.expect(out.dec[2 * at] == sent[2 * at] && out.dec[2 * at + 1] == sent[2 * at + 1],
                   "phase %g beat %ld lane %d decision", phase, b, i);

          // reference arg of sum conj(d) x over the N2 window
          std::complex<double> acc = 0.0;
          const long n = b * lanes + i;
          for (long k = std::max(0L, n - 7); k <= n + 7; ++k)
            for (int q = 0; q < kPols; ++q) {
              if (!joint && q != p) continue;
              const std::vector<int>& lv = tx.levels[static_cast<size_t>(k / lanes)];
              const size_t kat = static_cast<size_t>(q * lanes + k % lanes);
              const std::complex<double> d(lv[2 * kat], lv[2 * kat + 1]);
              const double ang = tx.phase;
              const std::complex<double> x =
                  std::complex<double>(std::lround((d * tx.scale * std::polar(1.0, ang)).real()),
                                       std::lround((d * tx.scale * std::polar(1.0, ang)).imag()));
              acc += std::conj(d) * x;
            }
          const double err = wrap14(out.phase[at] - to14(std::arg(acc)));
          worst = std::max(worst, std::fabs(err));
          t.expect(std::fabs(err) <= 1.0, "phase %g beat %ld lane %d: out %d ref %.2f", phase, b,
                   i, out.phase[at], to14(std::arg(acc)));
        }
    });
    std::printf("  phase %+.2f: worst output phase error %.3f LSB\n", phase, worst);
  }
}

// Build without ML

void test_no_ml() {
  Case t("no-ML build, stage-1 phase");
  const int lanes = 16;
  for (double phase : {0.25, -0.5}) {
    Model model(lanes, false, true, true);
    Config s;
    s.spacing = 960;
    s.n1 = 31;
    fill_weights(s, 0, 20.0);
    model.config(s.words().data());

    Transmitter tx;
    tx.lanes = lanes;
    tx.scale = s.spacing / 16.0;
    tx.phase = phase;
    const double k12 = cordic_gain(12);

    run(model, tx, 30, [&](long b, const Output& out) {
      for (int p = 0; p < kPols; ++p)
        for (int i = 0; i < lanes; ++i) {
          const size_t at = static_cast<size_t>(p * lanes + i);
          std::complex<double> acc = 0.0;
          const long n = b * lanes + i;
          for (long k = std::max(0L, n - 15); k <= n + 15; ++k) {
            const std::vector<int>& lv = tx.levels[static_cast<size_t>(k / lanes)];
            const size_t kat = static_cast<size_t>(p * lanes + k % lanes);
            const std::complex<double> sent =
                std::complex<double>(lv[2 * kat], lv[2 * kat + 1]) * tx.scale * std::polar(1.0, phase);
            const std::complex<double> x(std::lround(sent.real()), std::lround(sent.imag()));
            const int bin = std::min(31, static_cast<int>(std::abs(x) * k12 / 16.0));
            acc += double(s.weight[bin]) * std::polar(1.0, 4.0 * std::arg(x));
          }
          const double ref = std::arg(acc) / 4.0;
          const double err = wrap14(out.phase[at] - to14(ref));
          t.expect(std::fabs(err) <= 3.0, "phase %g beat %ld lane %d: out %d ref %.2f", phase, b, i,
                   out.phase[at], to14(ref));
          t.expect(out.dec[2 * at] == tx.levels[static_cast<size_t>(b)][2 * at] &&
                       out.dec[2 * at + 1] == tx.levels[static_cast<size_t>(b)][2 * at + 1],
                   "decision beat %ld lane %d", b, i);
        }
    });
  }
}

// No-ML 16QAM table on a noiseless constant phase

void test_no_ml_table() {
  Case t("no-ML 16QAM table");
  const int spacing = 1520;
  const int rshift = 5;
  const double scale = spacing / 16.0;
  const double k12 = cordic_gain(12);
  auto bin = [&](double levels) { return static_cast<int>(levels * scale * k12 / 32.0); };

  int table[kWeights], a4[kWeights], ratio[kWeights], capped[kWeights];
  a4_weights(0, 18.4, spacing, rshift, a4);
  radius_weights(0, 18.4, spacing, rshift, ratio);
  radius_weights(0, kWeightSnrCapDb, spacing, rshift, capped);
  auto same = [&](const int* want, const char* what) {
    for (int i = 0; i < kWeights; ++i)
      if (table[i] != want[i])
        return t.expect(false, "%s: bin %d is %d, not %d", what, i, table[i], want[i]);
    return true;
  };

  // Rule
  link_weights(0, 18.4, spacing, rshift, true, false, table);
  same(a4, "with ML, no phase noise");
  link_weights(0, 18.4, spacing, rshift, false, true, table);
  same(a4, "no ML, phase noise");
  link_weights(0, 18.4, spacing, rshift, false, false, table);
  same(ratio, "no ML, no phase noise");
  link_weights(0, 1000.0, spacing, rshift, false, true, table);
  same(capped, "no ML, noiseless");

  // Only the diagonal rings carry weight on a noiseless link
  const int inner = bin(std::sqrt(2.0));
  const int middle = bin(std::sqrt(10.0));
  const int outer = bin(std::sqrt(18.0));
  t.expect(capped[inner] < 0 && capped[outer] < 0, "diagonal rings %d %d", capped[inner],
           capped[outer]);
  t.expect(capped[middle] == 0, "middle ring %d", capped[middle]);

  // Every weighted point lies on a diagonal, so the real-arithmetic stage-1 phase stays within
  // the largest angle that input rounding gives an inner diagonal point. The A4 table, whose
  // middle ring follows the data, must break the same bound.
  const double bound = to14(std::asin(0.5 / scale));
  const int lanes = 16;
  for (bool use_a4 : {false, true}) {
    long beyond = 0;
    double worst = 0.0;
    for (double phase : {0.3, -0.5, 0.05, 0.7}) {
      Model model(lanes, false, true, true);
      Config s;
      s.spacing = spacing;
      s.rshift = rshift;
      s.n1 = 17;
      std::copy(use_a4 ? a4 : capped, (use_a4 ? a4 : capped) + kWeights, s.weight);
      model.config(s.words().data());

      Transmitter tx;
      tx.lanes = lanes;
      tx.scale = scale;
      tx.phase = phase;
      run(model, tx, 60, [&](long b, const Output& out) {
        if (b == 0) return;
        for (size_t k = 0; k < out.phase_real.size(); ++k) {
          const double err = std::fabs(wrap14(to14(out.phase_real[k]) - to14(phase)));
          worst = std::max(worst, err);
          if (err > bound) ++beyond;
        }
      });
    }
    std::printf("  %s table: worst real-path stage-1 error %.2f LSB, bound %.2f LSB\n",
                use_a4 ? "A4" : "no-ML", worst, bound);
    if (use_a4)
      t.expect(beyond > 0, "the A4 table stays within the bound, so the check tells nothing");
    else
      t.expect(beyond == 0, "%ld phases beyond %.2f LSB, worst %.2f", beyond, bound, worst);
  }
}

// High SNR at zero linewidth

void test_high_snr() {
  Case t("high SNR, bit-true and real decisions agree");
  struct Setup {
    int mod, spacing, rshift, lanes, n1, n2;
    double snr;
  };
  const Setup setups[] = {{0, 960, 4, 16, 31, 15, 25.0},
                          {1, 800, 4, 16, 31, 15, 27.0},
                          {2, 512, 5, 16, 31, 15, 30.0},
                          {3, 600, 5, 64, 127, 63, 42.0}};

  for (const Setup& st : setups) {
    const int lanes = st.lanes;
    Model model(lanes, true, true, true);
    Config s;
    s.mod = st.mod;
    s.spacing = st.spacing;
    s.rshift = st.rshift;
    s.n1 = st.n1;
    s.n2 = st.n2;
    for (int i = 0; i < kPilotSeq; ++i) s.pilot_seq[i] = (i * 5 + i / 3) % 4;
    fill_weights(s, st.mod, st.snr);

    // The A4 table leaves too much self-noise in stage 1 for 128QAM, so we weight only the
    // pure diagonal rings (1,1) and (3,3), which sit in bins 2 and 8 at this spacing.
    if (st.mod == 3) {
      for (int& w : s.weight) w = 0;
      s.weight[2] = s.weight[8] = -100;
    }
    model.config(s.words().data());

    Transmitter tx;
    tx.lanes = lanes;
    tx.mod = st.mod;
    tx.scale = st.spacing / 16.0;
    tx.phase = 2.0;
    tx.snr_db = st.snr;
    tx.pilot_lanes = {0, 8};
    tx.frame_start_beat = 3;
    tx.pilot_seq = s.pilot_seq;

    long disagree = 0, symbol_errors = 0, phase_far = 0;
    run(model, tx, 300, [&](long b, const Output& out) {
      for (size_t k = 0; k < out.dec.size(); ++k) disagree += out.dec[k] != out.dec_real[k];
      for (size_t k = 0; k < out.phase.size(); ++k)
        phase_far += std::fabs(wrap14(out.phase[k] - to14(out.phase_real[k]))) > 3.0;
      if (b > tx.frame_start_beat)
        for (size_t k = 0; k < out.dec.size(); ++k)
          symbol_errors += out.dec[k] != tx.levels[static_cast<size_t>(b)][k];
    });

    int regs[16];
    model.regs(regs);
    t.expect(disagree == 0, "mod %d: %ld decisions differ", st.mod, disagree);
    t.expect(phase_far == 0, "mod %d: %ld phases differ by more than 3 LSB", st.mod, phase_far);
    t.expect(symbol_errors == 0, "mod %d: %ld symbol errors after the frame start", st.mod,
             symbol_errors);
    t.expect(regs[3] == 1 && regs[7] == 1, "mod %d: slips %d %d", st.mod, regs[3], regs[7]);
  }
}

// Slip corrector on a quarter-turn offset with VOTE = 2

void test_slip_hand() {
  Case t("slip corrector, hand-worked");
  const int lanes = 16;
  Model model(lanes, true, true, true);
  Config s;
  s.spacing = 960;
  for (int i = 0; i < kPilotSeq; ++i) s.pilot_seq[i] = (i * 3 + 1) % 4;
  fill_weights(s, 0, 20.0);
  model.config(s.words().data());

  Transmitter tx;
  tx.lanes = lanes;
  tx.scale = s.spacing / 16.0;
  tx.phase = kPi / 2 + 0.1;
  tx.pilot_lanes = {0, 8};
  tx.frame_start_beat = 4;
  tx.pilot_seq = s.pilot_seq;

  const long beats = 20;
  run(model, tx, beats, [&](long b, const Output& out) {
    const std::vector<int>& sent = tx.levels[static_cast<size_t>(b)];
    for (int p = 0; p < kPols; ++p)
      for (int i = 0; i < lanes; ++i) {
        const size_t at = static_cast<size_t>(p * lanes + i);
        const bool corrected = b > 4 || (b == 4 && i >= 8);

        // before the correction the output is the sent symbol turned by j
        const int want_re = corrected ? sent[2 * at] : -sent[2 * at + 1];
        const int want_im = corrected ? sent[2 * at + 1] : sent[2 * at];
        t.expect(out.dec[2 * at] == want_re && out.dec[2 * at + 1] == want_im,
                 "beat %ld lane %d pol %d decision", b, i, p);
        const double want_phase = corrected ? tx.phase : tx.phase - kPi / 2;
        t.expect(std::fabs(wrap14(out.phase[at] - to14(want_phase))) <= 4.0,
                 "beat %ld lane %d pol %d phase %d", b, i, p, out.phase[at]);
      }
  });

  int regs[16];
  model.regs(regs);
  const int popped = beats - 2;
  const int compared = 2 * (popped - 4);
  for (int p = 0; p < kPols; ++p) {
    t.expect(regs[3 + 4 * p] == 1, "pol %d SLIP_CNT %d", p, regs[3 + 4 * p]);
    t.expect(regs[4 + 4 * p] == compared, "pol %d PILOT_CNT %d expected %d", p, regs[4 + 4 * p],
             compared);
    t.expect(regs[5 + 4 * p] == 2, "pol %d PILOT_ERR %d", p, regs[5 + 4 * p]);
  }
  t.expect(regs[2] == (1 << kSlip), "status %#x", regs[2]);

  model.clear_status(1 << kSlip);
  model.clear_stats();
  model.regs(regs);
  t.expect(regs[2] == 0 && regs[3] == 0 && regs[4] == 0 && regs[5] == 0, "clear");
}

// More than eight pilots in a beat

void test_pilot_dense() {
  Case t("dense pilots");
  const int lanes = 16;
  Model model(lanes, true, true, true);
  Config s;
  s.spacing = 960;
  for (int i = 0; i < kPilotSeq; ++i) s.pilot_seq[i] = (3 * i + 1) % 4;
  fill_weights(s, 0, 20.0);
  model.config(s.words().data());

  Transmitter tx;
  tx.lanes = lanes;
  tx.scale = s.spacing / 16.0;
  tx.phase = 0.1;
  tx.pilot_lanes = {0};
  tx.extra_pilot_lanes = {1, 2, 3, 4, 5, 6, 7, 8};
  tx.frame_start_beat = 3;
  tx.pilot_seq = s.pilot_seq;

  const long beats = 12;
  run(model, tx, beats, [&](long, const Output&) {});
  int regs[16];
  model.regs(regs);
  const int compared = 8 + (beats - 2 - 4);
  for (int p = 0; p < kPols; ++p) {
    t.expect(regs[4 + 4 * p] == compared, "pol %d PILOT_CNT %d expected %d", p, regs[4 + 4 * p],
             compared);
    t.expect(regs[5 + 4 * p] == 0 && regs[3 + 4 * p] == 0, "pol %d errors %d slips %d", p,
             regs[5 + 4 * p], regs[3 + 4 * p]);
  }
  t.expect(regs[2] == (1 << kPilotDense), "status %#x", regs[2]);
}

// Tracker pulls in a frequency offset and locks

void test_tracker() {
  Case t("tracker pull-in and lock");
  const int lanes = 16;
  Model model(lanes, true, true, true);
  Config s;
  s.spacing = 960;
  s.trk_en = 1;
  s.ki = 7;
  s.kp = 0;
  for (int i = 0; i < kPilotSeq; ++i) s.pilot_seq[i] = (i * 7 + 2) % 4;

  // Only the diagonal rings carry weight, so the stage-1 phase has no self-noise and the
  // slope is clean enough to lock at the reset threshold.
  s.weight[8] = -100;
  s.weight[26] = -100;
  model.config(s.words().data());

  const int offset = 2000;
  Transmitter tx;
  tx.lanes = lanes;
  tx.scale = s.spacing / 16.0;
  tx.phase = 0.4;
  tx.step = 2.0 * kPi * offset / 16777216.0;
  tx.pilot_lanes = {0, 8};
  tx.frame_start_beat = 2;
  tx.pilot_seq = s.pilot_seq;

  const long beats = 1500;
  long disagree = 0, symbol_errors = 0, phase_far = 0;
  bool locked_at_end = false;
  run(model, tx, beats, [&](long b, const Output& out) {
    if (b < beats - 300) return;
    for (size_t k = 0; k < out.dec.size(); ++k) {
      disagree += out.dec[k] != out.dec_real[k];
      symbol_errors += out.dec[k] != tx.levels[static_cast<size_t>(b)][k];
    }
    for (int p = 0; p < kPols; ++p)
      for (int i = 0; i < lanes; ++i) {
        const double truth = tx.phase + tx.step * double(b * lanes + i);
        phase_far += std::fabs(wrap14(out.phase[static_cast<size_t>(p * lanes + i)] - to14(truth))) > 6.0;
      }
  });

  int regs[16];
  model.regs(regs);
  locked_at_end = regs[1] == 1;
  t.expect(std::abs(regs[0] - offset) <= 3, "W %d, offset %d", regs[0], offset);
  t.expect(locked_at_end, "not locked");
  t.expect((regs[2] & ((1 << kTrkSat) | (1 << kTrkUnlock))) == 0, "status %#x", regs[2]);

  // a preload drops the lock, which returns when the next 256 slopes are in
  std::vector<int> sym, pilot;
  int frame_start = 0;
  Output out;
  s.preload_request = 1;
  s.preload = offset;
  model.config(s.words().data());
  s.preload_request = 0;
  for (long b = beats; b < beats + kLockBlock + 8; ++b) {
    tx.beat(b, sym, pilot, frame_start);
    model.push(sym.data(), pilot.data(), false);
    while (model.pop(out)) {
    }
    model.regs(regs);
    if (b == beats) {
      t.expect(regs[0] == offset && regs[1] == 0, "preload beat: W %d lock %d", regs[0], regs[1]);
      t.expect((regs[2] & (1 << kTrkUnlock)) != 0, "no unlock event");
    } else {
      t.expect(regs[1] == (b >= beats + kLockBlock), "beat %ld after preload: lock %d", b - beats, regs[1]);
    }
  }
  t.expect(disagree == 0, "%ld decisions differ", disagree);
  t.expect(symbol_errors == 0, "%ld symbol errors", symbol_errors);
  t.expect(phase_far == 0, "%ld phases off by more than 6 LSB", phase_far);
}

// Preload takes W on the marked beat, which then holds with the loop off

void test_preload() {
  Case t("preload");
  const int lanes = 8;
  Model model(lanes, true, true, true);
  Config s;
  s.spacing = 960;
  fill_weights(s, 0, 20.0);
  model.config(s.words().data());

  Transmitter tx;
  tx.lanes = lanes;
  tx.scale = s.spacing / 16.0;
  tx.phase = 0.2;
  std::vector<int> sym, pilot;
  int frame_start = 0;
  int regs[16];
  Output out;
  long popped = 0;
  std::vector<i64> w_of_beat;

  for (long b = 0; b < 40; ++b) {
    if (b == 5 || b == 20) {
      s.preload_request = 1;
      s.preload = b == 5 ? 1234 : -300;
      model.config(s.words().data());
      s.preload_request = 0;
    }
    tx.beat(b, sym, pilot, frame_start);
    model.push(sym.data(), pilot.data(), false);
    model.regs(regs);
    const int want = b < 5 ? 0 : (b < 20 ? 1234 : -300);
    t.expect(regs[0] == want && regs[1] == 0, "beat %ld W %d expected %d", b, regs[0], want);
    w_of_beat.push_back(want);

    while (model.pop(out)) {
      // the NCO advances by LANES * W per beat and the output phase must still match
      i64 base = 0;
      for (long k = 0; k < popped; ++k) base += lanes * w_of_beat[static_cast<size_t>(k)];
      const Beat* beat = model.beat(popped);
      t.expect(beat && floor_mod(beat->base - base, 16777216) == 0, "beat %ld base", popped);
      // reference phase over the N2 window
      auto nco_of = [&](long k) {
        i64 angle = 0;
        for (long j = 0; j < k / lanes; ++j) angle += lanes * w_of_beat[static_cast<size_t>(j)];
        angle += (k % lanes) * w_of_beat[static_cast<size_t>(k / lanes)];
        return 2.0 * kPi * double(floor_mod(angle, 16777216)) / 16777216.0;
      };
      for (int p = 0; p < kPols; ++p)
        for (int i = 0; i < lanes; ++i) {
          const long n = popped * lanes + i;
          std::complex<double> acc = 0.0;
          for (long k = std::max(0L, n - 7); k <= n + 7; ++k) {
            const std::vector<int>& lv = tx.levels[static_cast<size_t>(k / lanes)];
            const size_t kat = static_cast<size_t>(p * lanes + k % lanes);
            const std::complex<double> d(lv[2 * kat], lv[2 * kat + 1]);
            const std::complex<double> sent = d * tx.scale * std::polar(1.0, tx.phase);
            const std::complex<double> x(std::lround(sent.real()), std::lround(sent.imag()));
            acc += std::conj(d) * x * std::polar(1.0, -nco_of(k));
          }
          const double ref = to14(nco_of(n) + std::arg(acc));
          const int got = out.phase[static_cast<size_t>(p * lanes + i)];
          t.expect(std::fabs(wrap14(got - ref)) <= 1.0, "beat %ld lane %d phase %d ref %.2f",
                   popped, i, got, ref);
        }
      for (size_t k = 0; k < out.dec.size(); ++k)
        t.expect(out.dec[k] == tx.levels[static_cast<size_t>(popped)][k], "beat %ld decision",
                 popped);
      ++popped;
    }
  }
}

// Lock detector on a silent input, where every slope is exactly 0

void test_lock_silent() {
  Case t("lock detector on a silent input");
  const int lanes = 4;
  for (int enable = 0; enable < 2; ++enable) {
    Model model(lanes, true, true, true);
    Config s;
    s.trk_en = enable;
    s.ki = 5;
    s.lock_thr = 0;
    for (int& w : s.weight) w = 127;
    model.config(s.words().data());
    std::vector<int> sym(4 * lanes, 0), pilot(2 * lanes, 0);
    int regs[16];

    // beats 0 .. D pop unmeasured slopes, so the first block ends at D + 256
    for (int b = 0; b < 600; ++b) {
      model.push(sym.data(), pilot.data(), false);
      model.regs(regs);
      const int want = enable && b >= kDelay + kLockBlock;
      t.expect(regs[1] == want && regs[0] == 0 && regs[2] == 0, "TRK_EN %d beat %d: lock %d W %d status %#x",
               enable, b, regs[1], regs[0], regs[2]);
    }
  }
}

// Lock rule written out again from the specification, beat by beat
struct LockReference {
  i64 sum = 0;
  int count = 0;
  bool lock = false;

  // returns true when the beat takes LOCK from 1 to 0
  bool beat(i64 k, bool trk_en, bool preload, i64 popped, int threshold) {
    const bool before = lock;
    if (!trk_en || preload) {
      sum = 0;
      count = 0;
      lock = false;
    } else if (k - 32 >= 1) {
      sum += popped;
      if (++count == 256) {
        const i64 average = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
        lock = (average < 0 ? -average : average) <= threshold;
        sum = 0;
        count = 0;
      }
    }
    return before && !lock;
  }
};

// Lock detector on a clean negative offset with W held, thresholds set from the block sums

void test_lock_blocks() {
  Case t("lock detector blocks, threshold, preload and TRK_EN");
  const int lanes = 16;
  Model model(lanes, true, true, true);
  Config s;
  s.spacing = 960;
  s.trk_en = 1;
  s.ki = 24;
  s.kp = 0;
  s.lock_thr = 65535;
  s.weight[8] = -100;
  s.weight[26] = -100;
  model.config(s.words().data());

  Transmitter tx;
  tx.lanes = lanes;
  tx.scale = s.spacing / 16.0;
  tx.phase = -0.3;
  tx.step = 2.0 * kPi * -300.0 / 16777216.0;

  LockReference ref;
  std::vector<int> sym, pilot;
  int frame_start = 0;
  int regs[16];
  Output out;
  long unlocks = 0, boundary_checks = 0;
  bool floor_seen = false;

  // Block sum of the slopes popped by beats first .. first + 255
  auto block_sum = [&](long first) {
    i64 sum = 0;
    for (long k = first; k < first + kLockBlock; ++k) sum += model.delta(k - kDelay);
    return sum;
  };
  auto floor_average = [](i64 sum) { return sum >= 0 ? sum / 256 : -((-sum + 255) / 256); };

  for (long b = 0; b < 1800; ++b) {
    bool commit = false;
    s.preload_request = 0;

    // Block 1 ends at beat 288 with LOCK_THR exactly |sum >>> 8|, block 2 at 544 one below
    if (b == 280 || b == 536) {
      const i64 sum = block_sum(b == 280 ? kDelay + 1 : kDelay + 1 + kLockBlock);
      const i64 average = floor_average(sum);
      t.expect(sum < 0, "block sum %lld not negative", (long long)sum);
      floor_seen |= sum % 256 != 0;
      const i64 magnitude = average < 0 ? -average : average;
      s.lock_thr = static_cast<int>(b == 280 ? magnitude : magnitude - 1);
      commit = true;
    }
    if (b == 792) {
      s.lock_thr = 65535;
      commit = true;
    }
    if (b == 900) {
      s.preload_request = 1;
      s.preload = -1;
      commit = true;
    }
    if (b == 1300 || b == 1400) {
      s.trk_en = b == 1400;
      commit = true;
    }
    if (commit) model.config(s.words().data());

    tx.beat(b, sym, pilot, frame_start);
    model.push(sym.data(), pilot.data(), false);
    while (model.pop(out)) {
    }
    model.regs(regs);
    const bool unlock = ref.beat(b, s.trk_en, s.preload_request, model.delta(b - kDelay), s.lock_thr);
    unlocks += unlock;
    t.expect(regs[1] == ref.lock, "beat %ld: lock %d expected %d", b, regs[1], ref.lock);
    t.expect(((regs[2] >> kTrkUnlock) & 1) == unlock, "beat %ld: TRK_UNLOCK %d expected %d", b,
             (regs[2] >> kTrkUnlock) & 1, unlock);
    model.clear_status(1 << kTrkUnlock);

    // hand-placed expectations at the boundaries
    struct Mark {
      long beat;
      int lock;
    };
    static const Mark marks[] = {{287, 0}, {288, 1},  {543, 1},  {544, 0},  {799, 0},   {800, 1},
                                 {899, 1}, {900, 0},  {1155, 0}, {1156, 1}, {1299, 1},  {1300, 0},
                                 {1399, 0}, {1654, 0}, {1655, 1}};
    for (const Mark& m : marks)
      if (m.beat == b) {
        ++boundary_checks;
        t.expect(regs[1] == m.lock, "beat %ld: lock %d, the rule gives %d", b, regs[1], m.lock);
      }
    if (b == 544 || b == 900 || b == 1300)
      t.expect(unlock, "beat %ld: no TRK_UNLOCK", b);
  }
  t.expect(unlocks == 3, "%ld unlock events, expected 3", unlocks);
  t.expect(boundary_checks == 15, "%ld boundary checks", boundary_checks);
  t.expect(floor_seen, "no block sum off a multiple of 256, floor not exercised");
}

// Block averages of the slope at the operating points, loop closed at zero offset

void test_slope_noise() {
  Case t("slope noise at the operating points against LOCK_THR");
  struct Point {
    int mod;
    double snr_db, linewidth;
    int n1, spacing;
  };
  const Point points[] = {{0, 18.4, 1.0e-4, 17, 1600},
                          {1, 20.8, 2.3e-5, 61, 1120},
                          {2, 24.5, 1.3e-5, 51, 960},
                          {3, 26.6, 1.7e-6, 221, 640}};
  const int lanes = 128;
  const int threshold = Config().lock_thr;
  const long skipped = 1;
  const long blocks = 32;
  const long beats = kDelay + 1 + (skipped + blocks) * kLockBlock;

  for (const Point& pt : points) {
    Model model(lanes, true, true, true);
    Config s;
    s.mod = pt.mod;
    s.spacing = pt.spacing;
    s.rshift = 5;
    s.n1 = pt.n1;
    s.trk_en = 1;
    s.ki = 11;
    s.kp = 7;
    fill_weights(s, pt.mod, pt.snr_db);
    model.config(s.words().data());

    Transmitter tx;
    tx.lanes = lanes;
    tx.mod = pt.mod;
    tx.scale = pt.spacing / 16.0;
    tx.snr_db = pt.snr_db;
    tx.linewidth = pt.linewidth;
    tx.rng.seed(4242 + static_cast<unsigned>(pt.mod));

    std::vector<int> sym, pilot;
    int frame_start = 0;
    int regs[16];
    Output out;
    std::vector<i64> averages;
    long lock_mismatch = 0;
    for (long b = 0; b < beats; ++b) {
      tx.beat(b, sym, pilot, frame_start);
      model.push(sym.data(), pilot.data(), false);
      while (model.pop(out)) {
      }

      // block ends where the detector evaluates, from the slopes the model measured
      const long measured = b - kDelay;
      if (measured >= 1 && measured % kLockBlock == 0) {
        i64 sum = 0;
        for (long k = measured - kLockBlock + 1; k <= measured; ++k) sum += model.delta(k);
        const i64 average = asr(sum, 8);
        model.regs(regs);
        lock_mismatch += regs[1] != (std::llabs(average) <= threshold);
        if (measured / kLockBlock > skipped) averages.push_back(average);
      }
    }

    double mean = 0.0, square = 0.0;
    i64 largest = 0;
    for (i64 a : averages) {
      mean += double(a);
      largest = std::max<i64>(largest, std::llabs(a));
    }
    mean /= double(averages.size());
    for (i64 a : averages) square += (double(a) - mean) * (double(a) - mean);
    const double deviation = std::sqrt(square / double(averages.size() - 1));
    std::printf("  %d-QAM %.1f dB linewidth %.1e N1 %d: %zu blocks, mean %.0f, std %.0f, "
                "largest |sum >>> 8| %lld, LOCK_THR %d\n",
                16 << pt.mod, pt.snr_db, pt.linewidth, pt.n1, averages.size(), mean, deviation,
                (long long)largest, threshold);
    t.expect(averages.size() == static_cast<size_t>(blocks), "%zu blocks", averages.size());
    t.expect(lock_mismatch == 0, "mod %d: LOCK differs from the block average %ld times", pt.mod,
             lock_mismatch);
    t.expect(largest <= threshold, "mod %d: largest block average %lld above LOCK_THR", pt.mod,
             (long long)largest);
    t.expect(deviation <= 7000.0, "mod %d: block average std %.0f above 7000", pt.mod, deviation);
  }
}

// Build without the tracker ignores TRK_EN and the preload

void test_no_tracker() {
  Case t("no-tracker build");
  const int lanes = 8;
  Model model(lanes, true, true, false);
  Config s;
  s.spacing = 960;
  s.trk_en = 1;
  s.preload_request = 1;
  s.preload = 500;
  s.lock_thr = 65535;
  fill_weights(s, 0, 20.0);
  model.config(s.words().data());

  Transmitter tx;
  tx.lanes = lanes;
  tx.scale = s.spacing / 16.0;
  tx.phase = 0.3;
  tx.step = 0.001;
  std::vector<int> sym, pilot;
  int frame_start = 0;
  int regs[16];
  for (long b = 0; b < 100; ++b) {
    tx.beat(b, sym, pilot, frame_start);
    model.push(sym.data(), pilot.data(), false);
    model.regs(regs);
    const Beat* beat = model.beat(b);
    t.expect(regs[0] == 0 && regs[1] == 0 && beat && beat->base == 0 && beat->w == 0,
             "beat %ld: W %d lock %d", b, regs[0], regs[1]);
  }
}

// Phase-error monitor against sums over the popped beats

void test_var() {
  Case t("phase-error monitor");
  const int lanes = 8;
  Model model(lanes, true, true, true);
  Config s;
  s.spacing = 960;
  fill_weights(s, 0, 20.0);
  model.config(s.words().data());
  model.set_var_log2(2);

  Transmitter tx;
  tx.lanes = lanes;
  tx.scale = s.spacing / 16.0;
  tx.phase = 0.05;
  tx.snr_db = 18.0;
  std::vector<int> sym, pilot;
  int frame_start = 0;
  int regs[16];
  Output out;
  long popped = 0;
  long period = 4, count = 0;
  i64 sum[kPols] = {0, 0};
  i64 var[kPols] = {0, 0};

  for (long b = 0; b < 60; ++b) {
    tx.beat(b, sym, pilot, frame_start);
    model.push(sym.data(), pilot.data(), false);
    while (model.pop(out)) {
      for (int p = 0; p < kPols; ++p) {
        const size_t at = static_cast<size_t>(2 * p * lanes);
        const i64 c = i64{out.dec[at]} * out.sym[at + 1] - i64{out.dec[at + 1]} * out.sym[at];
        sum[p] += c * c;
      }
      if (++count >= period) {
        for (int p = 0; p < kPols; ++p) {
          var[p] = std::min<i64>(sum[p], 0xffffffffLL);
          sum[p] = 0;
        }
        count = 0;
      }
      model.regs(regs);
      for (int p = 0; p < kPols; ++p)
        t.expect(static_cast<uint32_t>(regs[6 + 4 * p]) == var[p], "beat %ld pol %d VAR %u expected %lld",
                 popped, p, static_cast<uint32_t>(regs[6 + 4 * p]), (long long)var[p]);
      ++popped;

      if (popped == 13) {
        model.clear_stats();
        sum[0] = sum[1] = var[0] = var[1] = 0;
        count = 0;
      }
      if (popped == 30) {
        model.set_var_log2(3);
        period = 8;
      }
      if (popped == 43) {
        model.set_var_log2(1);
        period = 2;
      }
    }
  }
  t.expect(var[0] != 0 && var[1] != 0, "monitor never updated");
}

// A4 table sign on the 16QAM rings

void test_a4_weights() {
  Case t("A4 table sign");
  int w[kWeights];
  const double k12 = cordic_gain(12);
  for (double snr : {12.0, 20.0, 30.0}) {
    link_weights(0, snr, 1024, 4, true, true, w);
    auto bin = [&](double levels) { return static_cast<int>(levels * 64.0 * k12 / 16.0); };
    const int inner = bin(std::sqrt(2.0));
    const int middle = bin(std::sqrt(10.0));
    const int outer = bin(std::sqrt(18.0));
    t.expect(w[inner] < 0 && w[outer] < 0, "snr %g: diagonal rings %d %d", snr, w[inner], w[outer]);
    t.expect(w[middle] > 0, "snr %g: middle ring %d", snr, w[middle]);
    int largest = 0;
    for (int v : w) largest = std::max(largest, std::abs(v));
    t.expect(largest == 127, "snr %g: largest %d", snr, largest);
  }
}

// Ratio table on the 64QAM rings

void test_ratio_weights() {
  Case t("ratio table");
  int w[kWeights];
  const double k12 = cordic_gain(12);
  auto bin = [&](double levels) { return static_cast<int>(levels * 46.0 * k12 / 32.0); };
  for (double snr : {24.5, 30.0}) {
    link_weights(2, snr, 736, 5, true, true, w);
    const int inner = bin(std::sqrt(2.0));
    const int outer = bin(std::sqrt(98.0));
    t.expect(w[inner] < 0 && w[outer] < -100, "snr %g: diagonal rings %d %d", snr, w[inner],
             w[outer]);
    t.expect(w[31] == 0, "snr %g: empty bin 31 has %d", snr, w[31]);
    int largest = 0;
    for (int v : w) largest = std::max(largest, std::abs(v));
    t.expect(largest == 127, "snr %g: largest %d", snr, largest);
  }

  int capped[kWeights];
  link_weights(2, 1000.0, 736, 5, true, true, w);
  link_weights(2, kWeightSnrCapDb, 736, 5, true, true, capped);
  for (int i = 0; i < kWeights; ++i)
    t.expect(w[i] == capped[i], "bin %d: %d at 1000 dB, %d at the cap", i, w[i], capped[i]);
}

}  // namespace

int main() {
  test_cordic_examples();
  test_cordic_bounds();
  test_stage1_term();
  test_unwrapper();
  test_slicer_hand();
  test_slicer_nearest();
  test_windows();
  test_constant_phase(false);
  test_constant_phase(true);
  test_no_ml();
  test_no_ml_table();
  test_high_snr();
  test_slip_hand();
  test_pilot_dense();
  test_tracker();
  test_preload();
  test_lock_silent();
  test_lock_blocks();
  test_slope_noise();
  test_no_tracker();
  test_var();
  test_a4_weights();
  test_ratio_weights();

  std::printf("model: %d passed, %d failed\n", cases_passed, cases_failed);
  return cases_failed == 0 ? 0 : 1;
}
