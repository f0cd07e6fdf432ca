#include "lth_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <limits>

namespace lth {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr i64 kTurn24 = i64{1} << 24;

i64 clamp64(i64 v, i64 lo, i64 hi) { return std::min(hi, std::max(lo, v)); }

int bit_length(i64 v) {
  int n = 0;
  while (v > 0) {
    ++n;
    v >>= 1;
  }
  return n;
}

struct Tables {
  i64 cos_t[256];
  i64 sin_t[256];
  Tables() {
    for (int u = 0; u < 256; ++u) {
      cos_t[u] = static_cast<i64>(std::round(4095.0 * std::cos(2.0 * kPi * u / 256.0)));
      sin_t[u] = static_cast<i64>(std::round(4095.0 * std::sin(2.0 * kPi * u / 256.0)));
    }
  }
};

const Tables& tables() {
  static const Tables t;
  return t;
}

cplx jpow(cplx v, int m) {
  switch (floor_mod(m, 4)) {
    case 1: return cplx(-v.imag(), v.real());
    case 2: return -v;
    case 3: return cplx(v.imag(), -v.real());
    default: return v;
  }
}

double wrap_two_pi(double a) {
  double r = std::fmod(a, 2.0 * kPi);
  if (r < 0.0) r += 2.0 * kPi;
  if (r >= 2.0 * kPi) r = 0.0;
  return r;
}

int real_quadrant(cplx v) { return quadrant(v.real() < 0.0 ? -1 : 0, v.imag() < 0.0 ? -1 : 0); }

}  // namespace

// Integer helpers

i64 asr(i64 a, int s) { return s >= 0 ? (a >> s) : a * (i64{1} << -s); }

i64 floor_mod(i64 a, i64 m) {
  i64 r = a % m;
  return r < 0 ? r + m : r;
}

i64 wrap(i64 a, int bits) {
  const i64 span = i64{1} << bits;
  i64 r = floor_mod(a, span);
  return r >= span / 2 ? r - span : r;
}

int sb(i64 v) { return v >= 0 ? bit_length(v) : bit_length(-v - 1); }

Vec2 turn(Vec2 v, int quarter_turns) {
  switch (floor_mod(quarter_turns, 4)) {
    case 1: return {-v.y, v.x};
    case 2: return {-v.x, -v.y};
    case 3: return {v.y, -v.x};
    default: return v;
  }
}

Vec2 conj_mul(Vec2 d, Vec2 y) { return {d.x * y.x + d.y * y.y, d.x * y.y - d.y * y.x}; }

// CORDIC

const i64 kAtan[16] = {2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
                       10430,   5215,    2608,   1304,   652,    326,   163,   81};

double cordic_gain(int n) {
  double k = 1.0;
  for (int i = 0; i < n; ++i) k *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  return k;
}

Polar vec(i64 x_in, i64 y_in, int n, int g) {
  Polar p;
  i64 x = x_in * (i64{1} << g);
  i64 y = y_in * (i64{1} << g);
  i64 z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = i64{1} << 23;
    p.fold = true;
  }

  for (int i = 0; i < n; ++i) {
    i64 nx, ny;
    if (y >= 0) {
      nx = x + asr(y, i);
      ny = y - asr(x, i);
      z += kAtan[i];
      p.dirs |= 1u << i;
    } else {
      nx = x - asr(y, i);
      ny = y + asr(x, i);
      z -= kAtan[i];
    }
    x = nx;
    y = ny;
  }

  p.angle = wrap(z, 24);
  p.mag = x;
  return p;
}

Vec2 rot(i64 x_in, i64 y_in, i64 t, int n, int g, bool fold) {
  i64 x = x_in * (i64{1} << g);
  i64 y = y_in * (i64{1} << g);
  i64 z = wrap(t, 24);
  if (fold && (z < -(i64{1} << 22) || z >= (i64{1} << 22))) {
    x = -x;
    y = -y;
    z = wrap(z - (i64{1} << 23), 24);
  }

  for (int i = 0; i < n; ++i) {
    i64 nx, ny;
    if (z >= 0) {
      nx = x - asr(y, i);
      ny = y + asr(x, i);
      z -= kAtan[i];
    } else {
      nx = x + asr(y, i);
      ny = y - asr(x, i);
      z += kAtan[i];
    }
    x = nx;
    y = ny;
  }
  return {x, y};
}

Vec2 paired_turn(Vec2 v, const Polar& p, int n, int g) {
  i64 x = v.x * (i64{1} << g);
  i64 y = v.y * (i64{1} << g);
  if (p.fold) {
    x = -x;
    y = -y;
  }

  for (int i = 0; i < n; ++i) {
    i64 nx, ny;
    if (p.dirs & (1u << i)) {
      nx = x + asr(y, i);
      ny = y - asr(x, i);
    } else {
      nx = x - asr(y, i);
      ny = y + asr(x, i);
    }
    x = nx;
    y = ny;
  }
  return {x, y};
}

Vec2 norm(i64 x_in, i64 y_in, int b) {
  if (x_in == 0 && y_in == 0) return {0, 0};
  const int e = std::max(sb(x_in), sb(y_in)) - b;
  return {asr(x_in, e), asr(y_in, e)};
}

// Stage-1 fourth-harmonic point

Vec2 harmonic_point(i64 h) {
  const Tables& t = tables();
  const i64 u = floor_mod(asr(h + (1 << 13), 14), 256);
  const i64 e = floor_mod(h + (1 << 13), 1 << 14) - (1 << 13);
  const i64 d = asr(e * 201 + (1 << 9), 10);
  return {asr(t.cos_t[u] * (i64{1} << 17) - t.sin_t[u] * d + (1 << 16), 17),
          asr(t.sin_t[u] * (i64{1} << 17) + t.cos_t[u] * d + (1 << 16), 17)};
}

// Slicers

int mod_lmax(int mod) {
  static const int lmax[4] = {3, 5, 7, 11};
  return lmax[mod & 3];
}

namespace {

template <typename T>
int level(T c, T ds, int lmax) {
  int cnt = 0;
  for (int j = -5; j <= 5; ++j)
    if (c >= 2 * j * ds) ++cnt;
  return std::clamp(2 * cnt - 11, -lmax, lmax);
}

// Removed corners of the cross constellations
template <typename T>
void corner(T re, T im, int mod, int& level_re, int& level_im) {
  const int a = std::abs(level_re);
  const int b = std::abs(level_im);
  bool in_corner = false;
  int inner = 0;
  if (mod == 1) {
    in_corner = a == 5 && b == 5;
    inner = 3;
  } else if (mod == 3) {
    in_corner = a >= 9 && b >= 9;
    inner = 7;
  }
  if (!in_corner) return;

  using std::abs;
  if (abs(re) < abs(im))
    level_re = level_re < 0 ? -inner : inner;
  else
    level_im = level_im < 0 ? -inner : inner;
}

}  // namespace

Vec2 slice(Vec2 v, i64 ds, int mod) {
  const int lmax = mod_lmax(mod);
  int re = level<i64>(v.x, ds, lmax);
  int im = level<i64>(v.y, ds, lmax);
  corner<i64>(v.x, v.y, mod, re, im);
  return {re, im};
}

void slice_real(cplx v, double ds, int mod, int& re, int& im) {
  const int lmax = mod_lmax(mod);
  re = level<double>(v.real(), ds, lmax);
  im = level<double>(v.imag(), ds, lmax);
  corner<double>(v.real(), v.imag(), mod, re, im);
}

int quadrant(i64 re, i64 im) {
  if (im >= 0) return re >= 0 ? 0 : 1;
  return re < 0 ? 2 : 3;
}

// Unwrappers

int Unwrapper::step(i64 theta) {
  const i64 d = theta - prev;
  int q = 0;
  if (d < -(i64{1} << 15))
    q = 1;
  else if (d >= (i64{1} << 15))
    q = -1;
  m = static_cast<int>(floor_mod(m + q, 4));
  prev = theta;
  return m;
}

int UnwrapperReal::step(double theta) {
  const double d = theta - prev;
  int q = 0;
  if (d < -kPi / 4.0)
    q = 1;
  else if (d >= kPi / 4.0)
    q = -1;
  m = static_cast<int>(floor_mod(m + q, 4));
  prev = theta;
  return m;
}

// Model

Model::Model(int lanes, bool has_ml, bool has_cross, bool has_tracker)
    : lanes_(lanes),
      has_ml_(has_ml),
      has_cross_(has_cross),
      has_tracker_(has_tracker) {
  auto c = std::make_shared<Config>();
  c->n1 = std::min(17, std::min(255, 2 * lanes - 1));
  c->n2 = std::min(15, std::min(63, 2 * lanes - 1));
  active_ = c;
}

std::vector<int> Config::words() const {
  std::vector<int> w = {mod, joint, trk_en, preload_request, n1, n2, spacing,
                        rshift, ki, kp, preload, lock_thr, vote};
  w.insert(w.end(), weight, weight + kWeights);
  w.insert(w.end(), pilot_seq, pilot_seq + kPilotSeq);
  return w;
}

void Model::config(const int* cfg) {
  auto c = std::make_shared<Config>();
  c->mod = cfg[0] & 3;
  c->joint = cfg[1] & 1;
  c->trk_en = has_tracker_ ? (cfg[2] & 1) : 0;
  c->preload_request = has_tracker_ ? (cfg[3] & 1) : 0;
  c->n1 = cfg[4] & 0xff;
  c->n2 = cfg[5] & 0x3f;
  c->spacing = cfg[6] & 0x3fff;
  c->rshift = cfg[7] & 7;
  c->ki = cfg[8] & 0x1f;
  c->kp = cfg[9] & 0x1f;
  c->preload = static_cast<int16_t>(cfg[10] & 0xffff);
  c->lock_thr = cfg[11] & 0xffff;
  c->vote = cfg[12] & 7;
  for (int i = 0; i < kWeights; ++i) c->weight[i] = static_cast<int8_t>(cfg[13 + i] & 0xff);
  for (int i = 0; i < kPilotSeq; ++i) c->pilot_seq[i] = cfg[13 + kWeights + i] & 3;
  active_ = c;
  preload_pending_ = c->preload_request != 0;
}

const Beat* Model::beat(i64 index) const {
  if (beats_.empty() || index < beats_.front().index || index > beats_.back().index)
    return nullptr;
  return &beats_[static_cast<size_t>(index - beats_.front().index)];
}

i64 Model::delta(i64 k) const {
  if (k < 0 || k >= static_cast<i64>(delta_.size())) return 0;
  return delta_[static_cast<size_t>(k)];
}

const Symbol* Model::symbol(int pol, i64 k) const {
  if (k < 0) return nullptr;
  const Beat* b = beat(k / lanes_);
  if (!b) std::abort();
  return &b->sym[pol][static_cast<size_t>(k % lanes_)];
}

Vec2 Model::prefix(int pol, i64 k, bool second) const {
  const Symbol* s = symbol(pol, k);
  if (!s) return {0, 0};
  return second ? s->prefix2 : s->prefix1;
}

// The block refuses N1 or N2 beyond 2 * LANES - 1, but a caller may still pass one (the
// self-test does), so we clamp every window to that reach, which is all beat n + 2 supplies.
int Model::half_window(int length, int limit) const {
  return (std::min({length, limit, 2 * lanes_ - 1}) - 1) / 2;
}

Vec2 Model::window(int pol, i64 n, int length, bool second) const {
  const int h = half_window(length, second ? 63 : 255);
  const Vec2 hi = prefix(pol, n + h, second);
  const Vec2 lo = prefix(pol, n - h - 1, second);
  return {hi.x - lo.x, hi.y - lo.y};
}

cplx Model::window_real(int pol, i64 n, int length, bool second) const {
  const int h = half_window(length, second ? 63 : 255);
  cplx sum = 0.0;
  for (i64 k = std::max<i64>(0, n - h); k <= n + h; ++k) {
    const Symbol* s = symbol(pol, k);
    sum += second ? s->term2_real : s->term1_real;
  }
  return sum;
}

// Tracker and NCO words of a new beat

void Model::tracker(Beat& b) {
  if (!has_tracker_) {
    b.base = 0;
    b.w = 0;
    last_w_ = 0;
    return;
  }

  const Config& c = *b.cfg;
  const i64 slope = delta(b.index - kDelay);
  i64 w;

  if (b.preload) {
    integrator_ = i64{c.preload} * 65536;
    w = c.preload;
  } else {
    if (c.trk_en) {
      const i64 next = integrator_ + asr(slope * 65536, c.ki);
      integrator_ = clamp64(next, INT32_MIN, INT32_MAX);
      if (integrator_ != next) status_ |= 1u << kTrkSat;
    }

    const i64 p = (c.trk_en && c.kp != 0) ? asr(slope * 65536, c.kp) : 0;
    const i64 raw = asr(integrator_ + p, 16);
    w = clamp64(raw, INT16_MIN, INT16_MAX);
    if (w != raw) status_ |= 1u << kTrkSat;
  }

  // lock detector over blocks of measured slopes
  const bool was_locked = lock_;
  if (!c.trk_en || b.preload) {
    lock_sum_ = 0;
    lock_count_ = 0;
    lock_ = false;
  } else if (b.index - kDelay >= 1) {
    lock_sum_ += slope;
    if (++lock_count_ == kLockBlock) {
      lock_ = std::llabs(asr(lock_sum_, 8)) <= c.lock_thr;
      lock_sum_ = 0;
      lock_count_ = 0;
    }
  }
  if (was_locked && !lock_) status_ |= 1u << kTrkUnlock;

  b.base = next_base_;
  b.w = w;
  next_base_ = floor_mod(b.base + i64{lanes_} * w, kTurn24);
  last_w_ = w;
}

// Stage-1 terms of a new beat

void Model::stage1_terms(Beat& b) {
  const Config& c = *b.cfg;
  const double k14 = cordic_gain(14);

  for (int p = 0; p < kPols; ++p) {
    Vec2 running = prefix(p, b.index * lanes_ - 1, false);
    for (int i = 0; i < lanes_; ++i) {
      Symbol& s = b.sym[p][static_cast<size_t>(i)];

      i64 a = 0, r = 0;
      if (s.in_i != 0 || s.in_q != 0) {
        const Polar pol = vec(s.in_i, s.in_q, 14, 8);
        a = pol.angle;
        r = pol.mag;
      }
      const Vec2 point = harmonic_point(floor_mod(a - s.nco, i64{1} << 22));
      const i64 w = c.weight[std::min<i64>(31, asr(r, c.rshift + 8))];
      s.term1 = {asr(w * point.x + 2, 2), asr(w * point.y + 2, 2)};
      running.x += s.term1.x;
      running.y += s.term1.y;
      s.prefix1 = running;

      // real path with the same radius bins
      const double mag = std::hypot(double(s.in_i), double(s.in_q));
      const double arg = std::atan2(double(s.in_q), double(s.in_i));
      const double nco = 2.0 * kPi * double(s.nco) / double(kTurn24);
      const int bin = static_cast<int>(std::min(31.0, std::floor(mag * k14 / std::ldexp(1.0, c.rshift))));
      s.term1_real = double(c.weight[bin]) * std::polar(1.0, 4.0 * (arg - nco));
    }
  }
}

// Stage-1 window, phase, unwrap and slope

void Model::stage1_phase(Beat& b) {
  const Config& c = *b.cfg;

  for (int i = 0; i < lanes_; ++i) {
    const i64 n = b.index * lanes_ + i;
    Vec2 sum[kPols];
    cplx sum_real[kPols];
    for (int p = 0; p < kPols; ++p) {
      sum[p] = window(p, n, c.n1, false);
      sum_real[p] = window_real(p, n, c.n1, false);
      b.sym[p][static_cast<size_t>(i)].sum1 = sum[p];
    }

    for (int p = 0; p < kPols; ++p) {
      Vec2 f = sum[p];
      cplx f_real = sum_real[p];
      if (c.joint) {
        f = {sum[0].x + sum[1].x, sum[0].y + sum[1].y};
        f_real = sum_real[0] + sum_real[1];
      }

      const Vec2 fn = norm(f.x, f.y, 14);
      const i64 a = (fn.x == 0 && fn.y == 0) ? 0 : vec(fn.x, fn.y, 12, 2).angle;

      Symbol& s = b.sym[p][static_cast<size_t>(i)];
      s.theta1 = wrap(asr(a + 128, 8), 16);
      s.m = unwrap_[p].step(s.theta1);
      s.unwrapped = floor_mod(s.theta1 + i64{s.m} * 65536, i64{1} << 18);

      s.theta1_real = std::arg(f_real) / 4.0;
      s.m_real = unwrap_real_[p].step(s.theta1_real);
    }
  }

  // slope over the tap lanes of both polarizations
  i64 slope = 0;
  const Beat* previous = beat(b.index - 1);
  if (b.index > 0 && previous) {
    for (int p = 0; p < kPols; ++p)
      for (int tap = 0; tap < 4; ++tap) {
        const size_t j = static_cast<size_t>(tap * lanes_ / 4);
        slope += wrap(b.sym[p][j].unwrapped - previous->sym[p][j].unwrapped, 18);
      }
  }
  delta_.push_back(slope);
}

// Stage-2 terms

void Model::stage2_terms(Beat& b) {
  const Config& c = *b.cfg;
  const i64 ds12 = asr(i64{c.spacing} * 11108 + (1 << 11), 12);
  const double ds_real = c.spacing / 16.0;

  for (int p = 0; p < kPols; ++p) {
    Vec2 running = prefix(p, b.index * lanes_ - 1, true);
    for (int i = 0; i < lanes_; ++i) {
      Symbol& s = b.sym[p][static_cast<size_t>(i)];

      const Vec2 yw = rot(s.in_i, s.in_q, -s.nco, 16, 10, true);
      s.y = {asr(yw.x + 32, 6), asr(yw.y + 32, 6)};
      const Vec2 xw = rot(s.y.x, s.y.y, -s.theta1 * 64, 12, 2, false);
      s.x1 = {asr(xw.x + 2, 2), asr(xw.y + 2, 2)};
      s.d = slice(s.x1, ds12, c.mod);
      s.term2 = turn(conj_mul(s.d, s.y), s.m);
      running.x += s.term2.x;
      running.y += s.term2.y;
      s.prefix2 = running;

      const double nco = 2.0 * kPi * double(s.nco) / double(kTurn24);
      s.y_real = cplx(s.in_i, s.in_q) * std::polar(1.0, -nco);
      s.x1_real = s.y_real * std::polar(1.0, -s.theta1_real);
      int dre, dim;
      slice_real(s.x1_real, ds_real, c.mod, dre, dim);
      s.d_real = cplx(dre, dim);
      s.term2_real = jpow(std::conj(s.d_real) * s.y_real, s.m_real);
    }
  }
}

// Stage-2 window and paired CORDIC

void Model::stage2_phase(Beat& b) {
  const Config& c = *b.cfg;

  for (int i = 0; i < lanes_; ++i) {
    const i64 n = b.index * lanes_ + i;

    if (!has_ml_) {
      for (int p = 0; p < kPols; ++p) {
        Symbol& s = b.sym[p][static_cast<size_t>(i)];
        s.x2 = s.x1;
        s.phase_p = s.theta1 * 64;
        s.x2_real = s.x1_real;
        s.phase_p_real = s.theta1_real;
      }
      continue;
    }

    Vec2 back[kPols];
    cplx back_real[kPols];
    for (int p = 0; p < kPols; ++p) {
      Symbol& s = b.sym[p][static_cast<size_t>(i)];
      s.sum2 = window(p, n, c.n2, true);
      back[p] = turn(s.sum2, -s.m);
      back_real[p] = jpow(window_real(p, n, c.n2, true), -s.m_real);
    }

    for (int p = 0; p < kPols; ++p) {
      Symbol& s = b.sym[p][static_cast<size_t>(i)];
      Vec2 v = back[p];
      cplx v_real = back_real[p];
      if (c.joint) {
        v = {back[0].x + back[1].x, back[0].y + back[1].y};
        v_real = back_real[0] + back_real[1];
      }

      // Unlike stage 1 there is no zero rule here, so a zero V runs the CORDIC as is.
      const Vec2 vn = norm(v.x, v.y, 16);
      const Polar pv = vec(vn.x, vn.y, 15, 3);
      s.phase_p = pv.angle;
      const Vec2 turned = paired_turn(s.y, pv, 15, 2);
      s.x2 = {asr(turned.x + 2, 2), asr(turned.y + 2, 2)};

      s.phase_p_real = std::arg(v_real);
      s.x2_real = s.y_real * std::polar(1.0, -s.phase_p_real);
    }
  }
}

// Output stage and statistics

void Model::count(uint32_t& counter) {
  if (counter == UINT32_MAX)
    status_ |= 1u << kCntSat;
  else
    ++counter;
}

void Model::output(Beat& b, Output& out) {
  const Config& c = *b.cfg;
  const size_t lanes = static_cast<size_t>(lanes_);
  const double ds_real = c.spacing / 16.0;

  out.frame_start = b.frame_start;
  out.sym.assign(4 * lanes, 0);
  out.dec.assign(4 * lanes, 0);
  out.phase.assign(2 * lanes, 0);
  out.pilot.assign(2 * lanes, 0);
  out.dec_real.assign(4 * lanes, 0);
  out.phase_real.assign(2 * lanes, 0.0);

  for (int p = 0; p < kPols; ++p) {
    SlipState& slip = slip_[p];
    SlipState& slip_real = slip_real_[p];
    if (b.frame_start) {
      slip.frame_seen = true;
      slip.index = 0;
      slip_real.frame_seen = true;
      slip_real.index = 0;
    }
    int compared = 0;

    for (size_t i = 0; i < lanes; ++i) {
      const Symbol& s = b.sym[p][i];
      const size_t at = static_cast<size_t>(p) * lanes + i;

      Vec2 gained = {clamp64(asr(s.x2.x * 6042 + (1 << 17), 18), -511, 511),
                     clamp64(asr(s.x2.y * 6042 + (1 << 17), 18), -511, 511)};
      const Vec2 xm = turn(gained, -s.m);
      cplx xm_real = cplx(std::clamp(s.x2_real.real(), -511.0, 511.0),
                          std::clamp(s.x2_real.imag(), -511.0, 511.0));
      xm_real = jpow(xm_real, -s.m_real);

      // pilot vote, bit-true then real
      if (s.pilot && slip.frame_seen) {
        if (compared < 8) {
          const int seq = c.pilot_seq[slip.index % kPilotSeq];
          const int err = static_cast<int>(floor_mod(quadrant(xm.x, xm.y) - slip.s - seq, 4));
          count(stats_[p].pilot_cnt);
          if (err != 0) count(stats_[p].pilot_err);
          if (err == 0) {
            slip.run_length = 0;
          } else if (slip.run_length != 0 && err == slip.run_value) {
            ++slip.run_length;
          } else {
            slip.run_length = 1;
            slip.run_value = err;
          }
          if (err != 0 && slip.run_length >= c.vote) {
            slip.s = (slip.s + err) & 3;
            slip.run_length = 0;
            count(stats_[p].slip_cnt);
            status_ |= 1u << kSlip;
          }

          const int err_real =
              static_cast<int>(floor_mod(real_quadrant(xm_real) - slip_real.s - seq, 4));
          if (err_real == 0) {
            slip_real.run_length = 0;
          } else if (slip_real.run_length != 0 && err_real == slip_real.run_value) {
            ++slip_real.run_length;
          } else {
            slip_real.run_length = 1;
            slip_real.run_value = err_real;
          }
          if (err_real != 0 && slip_real.run_length >= c.vote) {
            slip_real.s = (slip_real.s + err_real) & 3;
            slip_real.run_length = 0;
          }
          ++compared;
        } else {
          status_ |= 1u << kPilotDense;
        }
        ++slip.index;
        ++slip_real.index;
      }

      const Vec2 o = turn(xm, -slip.s);
      const Vec2 d = slice({16 * o.x, 16 * o.y}, c.spacing, c.mod);
      out.sym[2 * at] = static_cast<int>(o.x);
      out.sym[2 * at + 1] = static_cast<int>(o.y);
      out.dec[2 * at] = static_cast<int>(d.x);
      out.dec[2 * at + 1] = static_cast<int>(d.y);
      out.pilot[at] = s.pilot;
      out.phase[at] = static_cast<int>(
          floor_mod(asr(s.nco + s.phase_p + i64{s.m + slip.s} * (1 << 22) + (1 << 9), 10), 16384));

      const cplx o_real = jpow(xm_real, -slip_real.s);
      int dre, dim;
      slice_real(o_real, ds_real, c.mod, dre, dim);
      out.dec_real[2 * at] = dre;
      out.dec_real[2 * at + 1] = dim;
      const double nco = 2.0 * kPi * double(s.nco) / double(kTurn24);
      out.phase_real[at] =
          wrap_two_pi(nco + s.phase_p_real + (s.m_real + slip_real.s) * kPi / 2.0);

      // phase-error monitor on lane 0
      if (i == 0) {
        const i64 cross = d.x * o.y - d.y * o.x;
        stats_[p].accumulator += cross * cross;
      }
    }
  }

  ++var_count_;
  if (var_count_ >= (i64{1} << var_log2_)) {
    for (PolStats& st : stats_) {
      st.var = static_cast<uint32_t>(std::min<i64>(st.accumulator, UINT32_MAX));
      st.accumulator = 0;
    }
    var_count_ = 0;
  }
}

// Stream

void Model::push(const int* sym, const int* pilot, bool frame_start) {
  Beat b;
  b.index = pushed_;
  b.cfg = active_;
  b.frame_start = frame_start;
  b.preload = preload_pending_;
  preload_pending_ = false;
  tracker(b);

  for (int p = 0; p < kPols; ++p) {
    b.sym[p].resize(static_cast<size_t>(lanes_));
    for (int i = 0; i < lanes_; ++i) {
      Symbol& s = b.sym[p][static_cast<size_t>(i)];
      const int at = p * lanes_ + i;
      s.in_i = sym[2 * at];
      s.in_q = sym[2 * at + 1];
      s.pilot = pilot[at] != 0;
      s.nco = floor_mod(b.base + i64{i} * b.w, kTurn24);
    }
  }

  beats_.push_back(std::move(b));
  ++pushed_;
  Beat& newest = beats_.back();
  stage1_terms(newest);

  // window reach is below one beat, so each new beat completes the two before it
  if (newest.index >= 1) {
    Beat& previous = beats_[beats_.size() - 2];
    stage1_phase(previous);
    stage2_terms(previous);
  }
  if (newest.index >= 2) stage2_phase(beats_[beats_.size() - 3]);

  while (beats_.size() > 6 && beats_.front().index < popped_) beats_.pop_front();
}

bool Model::pop(Output& out) {
  if (popped_ + 2 >= pushed_) return false;
  Beat& b = beats_[static_cast<size_t>(popped_ - beats_.front().index)];
  output(b, out);
  ++popped_;
  return true;
}

void Model::regs(int* out) const {
  for (int i = 0; i < 16; ++i) out[i] = 0;
  out[0] = static_cast<int>(last_w_);
  out[1] = has_tracker_ && lock_;
  out[2] = static_cast<int>(status_);
  for (int p = 0; p < kPols; ++p) {
    out[3 + 4 * p] = static_cast<int>(stats_[p].slip_cnt);
    out[4 + 4 * p] = static_cast<int>(stats_[p].pilot_cnt);
    out[5 + 4 * p] = static_cast<int>(stats_[p].pilot_err);
    out[6 + 4 * p] = static_cast<int>(stats_[p].var);
  }
}

void Model::clear_stats() {
  for (PolStats& st : stats_) st = PolStats();
  var_count_ = 0;
}

void Model::clear_status(int mask) { status_ &= ~static_cast<uint32_t>(mask); }

void Model::set_var_log2(int var_log2) { var_log2_ = std::clamp(var_log2, 0, 20); }

// Weight table

namespace {

std::vector<cplx> format_points(int mod, int spacing) {
  std::vector<cplx> points;
  const int lmax = mod_lmax(mod);
  const double scale = spacing / 16.0;
  for (int a = -lmax; a <= lmax; a += 2)
    for (int b = -lmax; b <= lmax; b += 2) {
      const int ma = std::abs(a), mb = std::abs(b);
      if (mod == 1 && ma == 5 && mb == 5) continue;
      if (mod == 3 && ma >= 9 && mb >= 9) continue;
      points.emplace_back(a * scale, b * scale);
    }
  return points;
}

}  // namespace

void a4_weights(int mod, double snr_db, int spacing, int rshift, int* w) {
  const std::vector<cplx> points = format_points(mod, spacing);
  double es = 0.0;
  for (const cplx& s : points) es += std::norm(s);
  es /= double(points.size());
  const double n0 = es / std::pow(10.0, snr_db / 10.0);

  // Fourier cosine coefficient of the log-likelihood around the ring
  const int steps = 1440;
  const double k12 = cordic_gain(12);
  double a4[kWeights];
  double largest = 0.0;
  std::vector<double> exponent(points.size());
  for (int i = 0; i < kWeights; ++i) {
    const double r = (i + 0.5) * std::ldexp(1.0, rshift) / k12;
    double acc = 0.0;
    for (int k = 0; k < steps; ++k) {
      const double phi = 2.0 * kPi * k / steps;
      const cplx x = std::polar(r, phi);
      double top = -std::numeric_limits<double>::infinity();
      for (size_t q = 0; q < points.size(); ++q) {
        exponent[q] = -std::norm(x - points[q]) / n0;
        top = std::max(top, exponent[q]);
      }
      double sum = 0.0;
      for (double e : exponent) sum += std::exp(e - top);
      acc += (top + std::log(sum)) * std::cos(4.0 * phi);
    }
    a4[i] = 2.0 * acc / steps;
    largest = std::max(largest, std::fabs(a4[i]));
  }

  for (int i = 0; i < kWeights; ++i)
    w[i] = largest > 0.0 ? static_cast<int>(std::round(127.0 * a4[i] / largest)) : 0;
}

double weight_snr_db(double snr_db) { return std::min(snr_db, kWeightSnrCapDb); }

void radius_weights(int mod, double snr_db, int spacing, int rshift, int* w) {
  const std::vector<cplx> points = format_points(mod, spacing);
  double es = 0.0;
  for (const cplx& s : points) es += std::norm(s);
  es /= double(points.size());
  const double sigma = std::sqrt(es / std::pow(10.0, weight_snr_db(snr_db) / 10.0) / 2.0);

  // Mass, mean cos(4a) and mean sin(4a)**2 per bin, on a grid of 0.1 sigma over +/-6 sigma
  const int steps = 121;
  const double k12 = cordic_gain(12);
  double mass[kWeights] = {};
  double mean[kWeights] = {};
  double spread[kWeights] = {};
  double total = 0.0;
  for (const cplx& s : points)
    for (int i = 0; i < steps; ++i)
      for (int j = 0; j < steps; ++j) {
        const double u = -6.0 + 12.0 * i / (steps - 1);
        const double v = -6.0 + 12.0 * j / (steps - 1);
        const double density = std::exp(-(u * u + v * v) / 2.0);
        const cplx x = s + cplx(u * sigma, v * sigma);
        const int bin = static_cast<int>(
            std::min(31.0, std::floor(std::abs(x) * k12 / std::ldexp(1.0, rshift))));
        const double harmonic = 4.0 * std::arg(x);
        mass[bin] += density;
        mean[bin] += density * std::cos(harmonic);
        spread[bin] += density * std::sin(harmonic) * std::sin(harmonic);
        total += density;
      }

  // A bin that almost never fills gets no weight, because its ratio comes from the far tails
  double ratio[kWeights];
  double largest = 0.0;
  for (int i = 0; i < kWeights; ++i) {
    const bool filled = mass[i] >= kWeightMassFloor * total;
    ratio[i] = filled ? mean[i] / std::max(spread[i], 1e-9 * mass[i]) : 0.0;
    largest = std::max(largest, std::fabs(ratio[i]));
  }
  for (int i = 0; i < kWeights; ++i) {
    const double scaled = largest > 0.0 ? 127.0 * ratio[i] / largest : 0.0;
    w[i] = static_cast<int>(std::lround(std::clamp(scaled, -127.0, 127.0)));
  }
}

void link_weights(int mod, double snr_db, int spacing, int rshift, bool has_ml, bool phase_noise,
                  int* w) {
  const bool a4 = has_ml || (phase_noise && snr_db < kWeightSnrCapDb);
  if (mod == 0 && a4)
    a4_weights(mod, snr_db, spacing, rshift, w);
  else
    radius_weights(mod, snr_db, spacing, rshift, w);
}

}  // namespace lth
