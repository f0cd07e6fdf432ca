// Louth-EQ reference model
#include "lth_eq_model.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace lth_eq {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kBaud = 61.44e9;
constexpr i64 kOne = i64{1} << 16;

double two_to(int s) { return std::ldexp(1.0, s); }

cplx to_real(Ci v) { return cplx(static_cast<double>(v.re), static_cast<double>(v.im)); }

int log2_exact(int v) {
  int s = 0;
  while ((1 << s) < v) ++s;
  return s;
}

// Monitor results stop at the largest register value, as the counters do
uint32_t saturate_register(uint64_t v) { return static_cast<uint32_t>(std::min<uint64_t>(v, 0xFFFFFFFFu)); }

}  // namespace

// Integer helpers

i64 rnd(i64 v, int s) {
  if (s <= 0) return v;
  const __int128 w = static_cast<__int128>(v) + (static_cast<__int128>(1) << (s - 1));
  return static_cast<i64>(w >> s);
}

i64 sat(i64 v, int w, bool* clamped) {
  const i64 hi = (i64{1} << (w - 1)) - 1;
  const i64 lo = -(i64{1} << (w - 1));
  if (v > hi || v < lo) {
    if (clamped) *clamped = true;
    return v > hi ? hi : lo;
  }
  return v;
}

Ci rnd(Ci v, int s) { return {rnd(v.re, s), rnd(v.im, s)}; }

Ci sat(Ci v, int w, bool* clamped) { return {sat(v.re, w, clamped), sat(v.im, w, clamped)}; }

Ci add(Ci a, Ci b) { return {a.re + b.re, a.im + b.im}; }

Ci sub(Ci a, Ci b) { return {a.re - b.re, a.im - b.im}; }

Ci mul(Ci a, Ci b) { return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }

Ci conj(Ci a) { return {a.re, -a.im}; }

Ci neg(Ci a) { return {-a.re, -a.im}; }

Ci times_j(Ci a) { return {-a.im, a.re}; }

int bitrev(int v, int bits) {
  int r = 0;
  for (int i = 0; i < bits; ++i)
    if (v & (1 << i)) r |= 1 << (bits - 1 - i);
  return r;
}

Geometry::Geometry(int lanes_in) : lanes(lanes_in) {
  if (lanes < 4 || lanes > 128 || (lanes & (lanes - 1)) != 0)
    throw std::invalid_argument("LANES must be a power of two from 4 to 128");
  n = 4 * lanes;
  s = log2_exact(n);
  taps_max = lanes >= 16 ? 33 : 2 * lanes + 1;
  c = (taps_max - 1) / 2;
  latency = 1 + (2 * s - 2) + 3 + (2 * (s - 1) - 2) + 3;
  u = n + 64;
  fwd_halvings = s > 6 ? s - 6 : 0;
  const int total = s - fwd_halvings;
  filter_shift = total > s - 1 ? total - (s - 1) : 0;
  inv_scaled = total - filter_shift;
}

// Twiddles: rounded to nearest, halves away from zero

Ci tw(int m, int n) {
  const int r = ((m % n) + n) % n;
  const double angle = 2.0 * kPi * r / n;
  return {static_cast<i64>(std::round(65536.0 * std::cos(angle))),
          static_cast<i64>(std::round(-65536.0 * std::sin(angle)))};
}

cplx tw_exact(int m, int n) {
  const int r = ((m % n) + n) % n;
  const double angle = 2.0 * kPi * r / n;
  return cplx(65536.0 * std::cos(angle), -65536.0 * std::sin(angle));
}

// Transforms

std::vector<Ci> forward(const Geometry& g, const std::vector<Ci>& block) {
  std::vector<Ci> v(static_cast<size_t>(g.n));
  for (int i = 0; i < g.n; ++i) v[i] = {16 * block[i].re, 16 * block[i].im};
  for (int s = 0; s < g.s; ++s) {
    const int h = g.n >> (s + 1);
    const int c = s >= 6 ? 1 : 0;
    for (int base = 0; base < g.n; base += 2 * h) {
      for (int j = 0; j < h; ++j) {
        const Ci a = v[base + j];
        const Ci b = v[base + j + h];
        v[base + j] = sat(rnd(add(a, b), c), 20);
        v[base + j + h] = sat(rnd(mul(sub(a, b), tw(j << s, g.n)), 16 + c), 20);
      }
    }
  }
  return v;
}

std::vector<Ci> inverse(const Geometry& g, const std::vector<Ci>& bins) {
  std::vector<Ci> v = bins;
  const int m = g.n / 2;
  for (int s = 0; s < g.s - 1; ++s) {
    const int h = 1 << s;
    const int c = s < g.inv_scaled ? 1 : 0;
    for (int base = 0; base < m; base += 2 * h) {
      for (int j = 0; j < h; ++j) {
        const Ci a = v[base + j];
        const Ci a16 = {a.re * kOne, a.im * kOne};
        const Ci bt = mul(v[base + j + h], conj(tw(j * g.n / (2 * h), g.n)));
        v[base + j] = sat(rnd(add(a16, bt), 16 + c), 20);
        v[base + j + h] = sat(rnd(sub(a16, bt), 16 + c), 20);
      }
    }
  }
  return v;
}

std::vector<cplx> forward_real(const Geometry& g, const std::vector<cplx>& block) {
  std::vector<cplx> v(static_cast<size_t>(g.n));
  for (int i = 0; i < g.n; ++i) v[i] = 16.0 * block[i];
  for (int s = 0; s < g.s; ++s) {
    const int h = g.n >> (s + 1);
    const double scale = s >= 6 ? 0.5 : 1.0;
    for (int base = 0; base < g.n; base += 2 * h) {
      for (int j = 0; j < h; ++j) {
        const cplx a = v[base + j];
        const cplx b = v[base + j + h];
        v[base + j] = (a + b) * scale;
        v[base + j + h] = (a - b) * tw_exact(j << s, g.n) * (scale / 65536.0);
      }
    }
  }
  return v;
}

std::vector<cplx> inverse_real(const Geometry& g, const std::vector<cplx>& bins) {
  std::vector<cplx> v = bins;
  const int m = g.n / 2;
  for (int s = 0; s < g.s - 1; ++s) {
    const int h = 1 << s;
    const double scale = s < g.inv_scaled ? 0.5 : 1.0;
    for (int base = 0; base < m; base += 2 * h) {
      for (int j = 0; j < h; ++j) {
        const cplx a = v[base + j];
        const cplx bt = v[base + j + h] * std::conj(tw_exact(j * g.n / (2 * h), g.n)) / 65536.0;
        v[base + j] = (a + bt) * scale;
        v[base + j + h] = (a - bt) * scale;
      }
    }
  }
  return v;
}

// Model

Model::Model(int lanes) : g_(lanes) {
  cfg_.ntaps = g_.taps_max;
  st_.ja = {kOne, 0};
  a_ = {kOne, 0};
  a_real_ = cplx(65536.0, 0.0);
  b_real_ = 0.0;
  queue_.assign(kDj - 1, Step{});
  queue_real_.assign(kDj - 1, StepReal{});
  for (int p = 0; p < kPols; ++p) prev_[p].assign(2 * lanes, Ci{});
  for (int f = 0; f < kFilters; ++f) {
    taps_[f].assign(g_.taps_max, Ci{});
    acc_[f].assign(g_.taps_max, Ci{});
    taps_real_[f].assign(g_.taps_max, 0.0);
    acc_real_[f].assign(g_.taps_max, 0.0);
  }
  taps_[0][g_.c] = {i64{1} << 20, 0};
  taps_[3][g_.c] = {i64{1} << 20, 0};
  taps_real_[0][g_.c] = two_to(20);
  taps_real_[3][g_.c] = two_to(20);
  for (int f = 0; f < kFilters; ++f) load_[f] = taps_[f];

  // The reset bank holds the identity's transform and sets no sticky bit
  transform_taps(0);
  st_.sticky = 0;
}

void Model::commit(const Config& cfg, bool init) {
  pending_cfg_ = cfg;
  pending_init_ = init;
  commit_pending_ = true;
}

void Model::load_tap(int filter, int index, i64 re, i64 im) {
  load_[filter][index] = {sat(re, 24), sat(im, 24)};
}

Ci Model::working_tap(int filter, int index) const { return taps_[filter][index]; }

Ci Model::load_tap_value(int filter, int index) const { return load_[filter][index]; }

Ci Model::bank_tap(int filter, int bin) const {
  const Bank* use = &banks_.front();
  for (const Bank& b : banks_)
    if (b.from <= k_) use = &b;
  return use->h[filter][bin];
}

void Model::clear_counters() {
  st_.cnt_updates = 0;
  st_.cnt_sat[0] = 0;
  st_.cnt_sat[1] = 0;
}

void Model::clear_sticky(uint32_t mask) { st_.sticky &= ~mask; }

void Model::transform_taps(i64 from) {
  Bank bank;
  bank.from = from;
  bool clamped = false;
  for (int f = 0; f < kFilters; ++f) {
    bank.h[f].assign(g_.n, Ci{});
    bank.h_real[f].assign(g_.n, 0.0);
    for (int k = 0; k < g_.n; ++k) {
      Ci sum;
      cplx sum_real = 0.0;
      for (int t = 0; t < g_.taps_max; ++t) {
        sum = add(sum, mul(taps_[f][t], tw(t * k, g_.n)));
        sum_real += taps_real_[f][t] * tw_exact(t * k, g_.n);
      }
      bank.h[f][k] = sat(rnd(sum, 20), 18, &clamped);
      bank.h_real[f][k] = sum_real / two_to(20);
    }
  }
  if (clamped) st_.sticky |= 1u << kTapSat;
  banks_.push_back(std::move(bank));
}

void Model::period_end(i64 k) {
  const int half = (ntaps() - 1) / 2;
  bool clamped = false;
  bool transform = false;
  if (st_.init_pending) {
    for (int f = 0; f < kFilters; ++f) {
      taps_[f] = load_[f];
      for (int t = 0; t < g_.taps_max; ++t) taps_real_[f][t] = to_real(load_[f][t]);
    }
    st_.init_pending = false;
    transform = true;
  } else if (cfg_.adapt_h) {
    for (int f = 0; f < kFilters; ++f) {
      for (int t = 0; t < g_.taps_max; ++t) {
        if (std::abs(t - g_.c) > half) continue;
        taps_[f][t] = sat(sub(taps_[f][t], rnd(acc_[f][t], cfg_.mu_h)), 24, &clamped);
        taps_real_[f][t] -= acc_real_[f][t] / two_to(cfg_.mu_h);
      }
    }
    if (st_.cnt_updates != 0xFFFFFFFFu) ++st_.cnt_updates;
    transform = true;
  }
  for (int f = 0; f < kFilters; ++f) {
    for (int t = 0; t < g_.taps_max; ++t) {
      if (std::abs(t - g_.c) > half) {
        taps_[f][t] = Ci{};
        taps_real_[f][t] = 0.0;
      }
      acc_[f][t] = Ci{};
      acc_real_[f][t] = 0.0;
    }
  }
  if (clamped) st_.sticky |= 1u << kTapSat;
  if (transform) transform_taps(k + g_.u);
}

Beat Model::push(const std::vector<Ci> smp[kPols]) {
  const int n = g_.n;
  const int lanes = g_.lanes;
  const i64 k = k_;

  // Commit at the marked beat
  if (commit_pending_) {
    cfg_ = pending_cfg_;
    if (cfg_.ntaps == 0) cfg_.ntaps = g_.taps_max;
    if (pending_init_) st_.init_pending = true;
    commit_pending_ = false;
  }

  // Block
  std::vector<Ci> block[kPols];
  std::vector<cplx> block_real[kPols];
  for (int p = 0; p < kPols; ++p) {
    block[p].resize(n);
    block_real[p].resize(n);
    for (int i = 0; i < n / 2; ++i) {
      block[p][i] = history_ ? prev_[p][i] : Ci{};
      block[p][i + n / 2] = smp[p][i];
    }
    for (int i = 0; i < n; ++i) block_real[p][i] = to_real(block[p][i]);
    prev_[p] = smp[p];
  }
  history_ = true;

  // Forward transforms
  std::vector<Ci> bins[kPols];
  std::vector<cplx> bins_real[kPols];
  for (int p = 0; p < kPols; ++p) {
    bins[p] = forward(g_, block[p]);
    bins_real[p] = forward_real(g_, block_real[p]);
  }

  // Filter and fold with the bank in use
  while (banks_.size() > 1 && banks_[1].from <= k) banks_.erase(banks_.begin());
  const Bank& bank = banks_.front();
  std::vector<Ci> folded[kPols];
  std::vector<cplx> folded_real[kPols];
  for (int p = 0; p < kPols; ++p) {
    folded[p].resize(n / 2);
    folded_real[p].resize(n / 2);
    for (int i = 0; i < n / 2; ++i) {
      const int lo = bitrev(i, g_.s - 1);
      const int hi = lo + n / 2;
      Ci sum;
      cplx sum_real = 0.0;
      for (int q = 0; q < kPols; ++q) {
        const int f = 2 * p + q;
        sum = add(sum, mul(bank.h[f][lo], bins[q][2 * i]));
        sum = add(sum, mul(bank.h[f][hi], bins[q][2 * i + 1]));
        sum_real += bank.h_real[f][lo] * bins_real[q][2 * i] + bank.h_real[f][hi] * bins_real[q][2 * i + 1];
      }
      folded[p][i] = sat(rnd(sum, 16 + g_.filter_shift), 20);
      folded_real[p][i] = sum_real / two_to(16 + g_.filter_shift);
    }
  }

  // Inverse transforms
  Beat out;
  std::vector<cplx> z_real[kPols];
  for (int p = 0; p < kPols; ++p) {
    const std::vector<Ci> v = inverse(g_, folded[p]);
    const std::vector<cplx> v_real = inverse_real(g_, folded_real[p]);
    out.z[p].assign(v.begin() + lanes, v.begin() + 2 * lanes);
    z_real[p].assign(v_real.begin() + lanes, v_real.begin() + 2 * lanes);
  }

  // J of this beat
  if (k >= 1) {
    bool clamped = false;
    const Step step = queue_.front();
    queue_.pop_front();
    a_ = sat(add(a_, step.a), 18, &clamped);
    b_ = sat(add(b_, step.b), 18, &clamped);
    if (clamped) st_.sticky |= 1u << kJSat;
    const StepReal step_real = queue_real_.front();
    queue_real_.pop_front();
    a_real_ += step_real.a;
    b_real_ += step_real.b;
  }
  st_.ja = a_;
  st_.jb = b_;

  // Rotation and output rounding
  for (int p = 0; p < kPols; ++p) {
    out.sym[p].resize(lanes);
    out.sym_real[p].resize(lanes);
  }
  for (int l = 0; l < lanes; ++l) {
    const Ci zx = out.z[0][l];
    const Ci zy = out.z[1][l];
    const Ci w[kPols] = {add(mul(a_, zx), mul(b_, zy)), add(mul(neg(conj(b_)), zx), mul(conj(a_), zy))};
    for (int p = 0; p < kPols; ++p) {
      bool clamped = false;
      out.sym[p][l] = sat(rnd(w[p], 20), 10, &clamped);
      if (clamped) {
        st_.sticky |= 1u << kOutSat;
        if (st_.cnt_sat[p] != 0xFFFFFFFFu) ++st_.cnt_sat[p];
      }
    }
    const cplx zxr = z_real[0][l];
    const cplx zyr = z_real[1][l];
    out.sym_real[0][l] = (a_real_ * zxr + b_real_ * zyr) / two_to(20);
    out.sym_real[1][l] = (-std::conj(b_real_) * zxr + std::conj(a_real_) * zyr) / two_to(20);
  }

  // Errors
  std::vector<Ci> err[kPols];
  std::vector<i64> diff[kPols];
  std::vector<cplx> err_real[kPols];
  for (int p = 0; p < kPols; ++p) {
    err[p].resize(lanes);
    diff[p].resize(lanes);
    err_real[p].resize(lanes);
    for (int l = 0; l < lanes; ++l) {
      const Ci y = out.sym[p][l];
      const i64 pw = y.re * y.re + y.im * y.im;
      const i64 index = std::min<i64>(63, pw >> cfg_.ring_shift);
      const i64 d = pw - cfg_.ring[static_cast<size_t>(index)];
      diff[p][l] = d;
      err[p][l] = sat(rnd(Ci{d * y.re, d * y.im}, 12), 18);

      const cplx yr = out.sym_real[p][l];
      const double pwr = std::norm(yr);
      const double index_real = std::min(63.0, std::floor(pwr / two_to(cfg_.ring_shift)));
      const double dr = pwr - cfg_.ring[static_cast<size_t>(index_real)];
      err_real[p][l] = dr * yr / two_to(12);
    }
  }

  // Tracker step
  {
    Ci ga;
    Ci gb;
    cplx ga_real = 0.0;
    cplx gb_real = 0.0;
    for (int l = 0; l < lanes; ++l) {
      const Ci ex = err[0][l];
      const Ci ey = err[1][l];
      const Ci zx = out.z[0][l];
      const Ci zy = out.z[1][l];
      ga = add(ga, add(mul(ex, conj(zx)), mul(conj(ey), zy)));
      gb = add(gb, sub(mul(ex, conj(zy)), mul(conj(ey), zx)));
      const cplx exr = err_real[0][l];
      const cplx eyr = err_real[1][l];
      ga_real += exr * std::conj(z_real[0][l]) + std::conj(eyr) * z_real[1][l];
      gb_real += exr * std::conj(z_real[1][l]) - std::conj(eyr) * z_real[0][l];
    }
    Ci da;
    Ci db;
    cplx da_real = 0.0;
    cplx db_real = 0.0;
    if (cfg_.adapt_j) {
      da = neg(rnd(ga, cfg_.mu_j));
      db = neg(rnd(gb, cfg_.mu_j));
      da_real = -ga_real / two_to(cfg_.mu_j);
      db_real = -gb_real / two_to(cfg_.mu_j);
    }

    const i64 pj = a_.re * a_.re + a_.im * a_.im + b_.re * b_.re + b_.im * b_.im;
    const i64 ne = sat(rnd(pj - (i64{1} << 32), 16), 20);
    const Ci na = neg(rnd(Ci{ne * a_.re, ne * a_.im}, 21));
    const Ci nb = neg(rnd(Ci{ne * b_.re, ne * b_.im}, 21));
    const double ne_real = (std::norm(a_real_) + std::norm(b_real_) - two_to(32)) / two_to(16);
    const cplx na_real = -ne_real * a_real_ / two_to(21);
    const cplx nb_real = -ne_real * b_real_ / two_to(21);

    i64 q = 0;
    double q_real = 0.0;
    for (int l = 0; l < kPhaseLanes && l < lanes; ++l) {
      Ci v[kPols];
      cplx v_real[kPols];
      for (int p = 0; p < kPols; ++p) {
        const Ci u = rnd(mul(out.sym[p][l], out.sym[p][l]), 8);
        v[p] = rnd(mul(u, u), 12);
        const cplx ur = out.sym_real[p][l] * out.sym_real[p][l] / two_to(8);
        v_real[p] = ur * ur / two_to(12);
      }
      q += mul(v[0], conj(v[1])).im;
      q_real += (v_real[0] * std::conj(v_real[1])).imag();
    }
    const int r = !cfg_.phase_en ? 0 : q > 0 ? -1 : q < 0 ? 1 : 0;
    const int r_real = !cfg_.phase_en ? 0 : q_real > 0 ? -1 : q_real < 0 ? 1 : 0;
    const Ci ra = times_j(rnd(a_, cfg_.mu_p));
    const Ci rb = times_j(rnd(b_, cfg_.mu_p));
    const Ci pa = {r * ra.re, r * ra.im};
    const Ci pb = {r * rb.re, r * rb.im};
    const cplx pa_real = static_cast<double>(r_real) * cplx(0.0, 1.0) * a_real_ / two_to(cfg_.mu_p);
    const cplx pb_real = static_cast<double>(r_real) * cplx(0.0, 1.0) * b_real_ / two_to(cfg_.mu_p);

    queue_.push_back({sat(add(add(da, na), pa), 18), sat(add(add(db, nb), pb), 18)});
    queue_real_.push_back({da_real + na_real + pa_real, db_real + nb_real + pb_real});
  }

  // Tap engine accumulation
  {
    Ci ez[kPols][kGradLanes];
    cplx ez_real[kPols][kGradLanes];
    for (int l = 0; l < kGradLanes; ++l) {
      const Ci ex = err[0][l];
      const Ci ey = err[1][l];
      ez[0][l] = sat(rnd(sub(mul(conj(a_), ex), mul(b_, ey)), 16), 18);
      ez[1][l] = sat(rnd(add(mul(conj(b_), ex), mul(a_, ey)), 16), 18);
      ez_real[0][l] = (std::conj(a_real_) * err_real[0][l] - b_real_ * err_real[1][l]) / two_to(16);
      ez_real[1][l] = (std::conj(b_real_) * err_real[0][l] + a_real_ * err_real[1][l]) / two_to(16);
    }
    for (int p = 0; p < kPols; ++p) {
      for (int q = 0; q < kPols; ++q) {
        const int f = 2 * p + q;
        for (int t = 0; t < g_.taps_max; ++t) {
          Ci sum;
          cplx sum_real = 0.0;
          for (int l = 0; l < kGradLanes; ++l) {
            const int i = n / 2 + 2 * l - t;
            sum = add(sum, mul(ez[p][l], conj(block[q][i])));
            sum_real += ez_real[p][l] * std::conj(block_real[q][i]);
          }
          acc_[f][t] = sat(add(acc_[f][t], sum), 48);
          acc_real_[f][t] += sum_real;
        }
      }
    }
  }

  // Period end
  if (period_count_ + 1 >= cfg_.period) {
    period_count_ = 0;
    period_end(k);
  } else {
    ++period_count_;
  }

  // Monitors
  for (int p = 0; p < kPols; ++p) {
    for (int l = 0; l < lanes; ++l) {
      const Ci y = out.sym[p][l];
      sum_pw_[p] += static_cast<uint64_t>(y.re * y.re + y.im * y.im);
      sum_d2_[p] += static_cast<uint64_t>(diff[p][l] * diff[p][l]);
    }
  }
  for (int l = 0; l < lanes; ++l) sum_c_ = add(sum_c_, mul(out.sym[0][l], conj(out.sym[1][l])));
  if (mon_count_ + 1 >= (1 << cfg_.mon_block)) {
    const int b = cfg_.mon_block;
    for (int p = 0; p < kPols; ++p) {
      st_.mon_pow[p] = saturate_register(sum_pw_[p] >> b);
      st_.mon_err[p] = saturate_register(sum_d2_[p] >> (b + 16));
      sum_pw_[p] = 0;
      sum_d2_[p] = 0;
    }
    st_.mon_xcorr = saturate_register(static_cast<uint64_t>(std::llabs(sum_c_.re) + std::llabs(sum_c_.im)) >> b);
    if (st_.mon_xcorr > cfg_.xcorr_thr) st_.sticky |= 1u << kXcorr;
    sum_c_ = Ci{};
    mon_count_ = 0;
  } else {
    ++mon_count_;
  }

  ++k_;
  st_.beats = k_;
  return out;
}

// Plant

std::vector<cplx> constellation(int modulation) {
  const int levels = modulation == kQpsk ? 2 : modulation == kQam16 ? 4 : 8;
  std::vector<cplx> pts;
  double power = 0.0;
  for (int i = 0; i < levels; ++i)
    for (int q = 0; q < levels; ++q) {
      pts.emplace_back(2 * i - levels + 1, 2 * q - levels + 1);
      power += std::norm(pts.back());
    }
  power /= static_cast<double>(pts.size());
  for (cplx& p : pts) p /= std::sqrt(power);
  return pts;
}

namespace {

std::vector<double> rrc_taps(double beta, int sps, int span) {
  std::vector<double> h;
  double energy = 0.0;
  for (int i = -span * sps; i <= span * sps; ++i) {
    const double t = static_cast<double>(i) / sps;
    double v;
    if (i == 0) {
      v = 1.0 - beta + 4.0 * beta / kPi;
    } else if (std::fabs(std::fabs(t) - 1.0 / (4.0 * beta)) < 1e-12) {
      v = beta / std::sqrt(2.0) *
          ((1.0 + 2.0 / kPi) * std::sin(kPi / (4.0 * beta)) + (1.0 - 2.0 / kPi) * std::cos(kPi / (4.0 * beta)));
    } else {
      v = (std::sin(kPi * t * (1.0 - beta)) + 4.0 * beta * t * std::cos(kPi * t * (1.0 + beta))) /
          (kPi * t * (1.0 - 16.0 * beta * beta * t * t));
    }
    h.push_back(v);
    energy += v * v;
  }
  for (double& v : h) v /= std::sqrt(energy);
  return h;
}

// Windowed-sinc fractional delay of d samples, taps 0 .. 2*centre
std::vector<double> delay_taps(double d, int centre) {
  std::vector<double> h(static_cast<size_t>(2 * centre + 1));
  for (int i = 0; i <= 2 * centre; ++i) {
    const double x = i - d;
    const double sinc = std::fabs(x) < 1e-12 ? 1.0 : std::sin(kPi * x) / (kPi * x);
    const double w = std::fabs(x) > centre + 1 ? 0.0 : 0.5 + 0.5 * std::cos(kPi * x / (centre + 1));
    h[i] = sinc * w;
  }
  return h;
}

constexpr int kRrcSpan = 16;
constexpr int kBulk = 16;

}  // namespace

Plant::Plant(const PlantConfig& cfg) : cfg_(cfg), rng_(cfg.seed) {
  points_ = constellation(cfg.modulation);
  prbs_[0] = static_cast<uint32_t>(0x2A5F1u ^ (cfg.seed * 2654435761u)) | 1u;
  prbs_[1] = static_cast<uint32_t>(0x13C7Bu ^ (cfg.seed * 40503u + 7u)) | 1u;
  for (uint32_t& s : prbs_) s &= 0x7FFFFFFFu;
  rrc_ = rrc_taps(0.2, 2, kRrcSpan);
  delay_taps_[0] = delay_taps(kBulk + cfg.dgd, kBulk);
  delay_taps_[1] = delay_taps(kBulk - cfg.dgd, kBulk);
  for (int p = 0; p < kPols; ++p) {
    shaped_[p].assign(rrc_.size(), 0.0);
    delay_line_[p].assign(delay_taps_[p].size(), 0.0);
  }
}

cplx Plant::next_symbol(int p) {
  const int bits = cfg_.modulation == kQpsk ? 2 : cfg_.modulation == kQam16 ? 4 : 6;
  int index = 0;
  for (int i = 0; i < bits; ++i) {
    const uint32_t s = prbs_[p];
    const uint32_t bit = ((s >> 30) ^ (s >> 27)) & 1u;
    prbs_[p] = ((s << 1) | bit) & 0x7FFFFFFFu;
    index = (index << 1) | static_cast<int>(bit);
  }
  return points_[static_cast<size_t>(index)];
}

void Plant::sop(cplx& x, cplx& y, double t) {
  const double theta = cfg_.sop_start + cfg_.sop_rate * t;
  const double c = std::cos(theta / 2.0);
  const double s = std::sin(theta / 2.0);
  const double n1 = cfg_.sop_axis[0], n2 = cfg_.sop_axis[1], n3 = cfg_.sop_axis[2];
  const cplx j(0.0, 1.0);
  // exp(-j theta/2 (n1 s1 + n2 s2 + n3 s3))
  const cplx m00 = c - j * s * n1;
  const cplx m11 = c + j * s * n1;
  const cplx m01 = -j * s * (n2 - j * n3);
  const cplx m10 = -j * s * (n2 + j * n3);
  const cplx nx = m00 * x + m01 * y;
  const cplx ny = m10 * x + m11 * y;
  x = nx;
  y = ny;
}

void Plant::beat(std::vector<Ci> smp[kPols]) {
  const int count = 2 * cfg_.lanes;
  const double ts = 1.0 / (2.0 * kBaud);
  const double n0 = std::pow(10.0, -cfg_.esn0_db / 10.0);
  for (int p = 0; p < kPols; ++p) {
    smp[p].assign(count, Ci{});
    analog_[p].assign(count, 0.0);
    sent_[p].clear();
  }
  for (int i = 0; i < count; ++i) {
    cplx v[kPols];
    for (int p = 0; p < kPols; ++p) {
      cplx in = 0.0;
      if ((sample_ & 1) == 0) {
        in = next_symbol(p);
        sent_[p].push_back(in);
      }
      shaped_[p].pop_back();
      shaped_[p].push_front(in);
      cplx acc = 0.0;
      for (size_t t = 0; t < rrc_.size(); ++t) acc += rrc_[t] * shaped_[p][t];
      v[p] = acc;
    }
    const double t = static_cast<double>(sample_) * ts;
    if (!cfg_.sop_after_delay) sop(v[0], v[1], t);

    // First-order PMD on the principal axes
    const double c = std::cos(cfg_.pmd_angle), s = std::sin(cfg_.pmd_angle);
    cplx r[kPols] = {c * v[0] + s * v[1], -s * v[0] + c * v[1]};
    for (int p = 0; p < kPols; ++p) {
      delay_line_[p].pop_back();
      delay_line_[p].push_front(r[p]);
      cplx acc = 0.0;
      for (size_t k = 0; k < delay_taps_[p].size(); ++k) acc += delay_taps_[p][k] * delay_line_[p][k];
      r[p] = acc;
    }
    v[0] = c * r[0] - s * r[1];
    v[1] = s * r[0] + c * r[1];

    if (cfg_.sop_after_delay) sop(v[0], v[1], t);

    // Carrier, noise, quantizer
    phase_ += 2.0 * kPi * cfg_.freq_offset * ts;
    if (cfg_.linewidth > 0.0) phase_ += std::sqrt(2.0 * kPi * cfg_.linewidth * ts) * normal_(rng_);
    const cplx rot = std::polar(1.0, phase_);
    for (int p = 0; p < kPols; ++p) {
      cplx a = v[p] * rot;
      if (cfg_.noise) a += std::sqrt(n0 / 2.0) * cplx(normal_(rng_), normal_(rng_));
      analog_[p][i] = a;
      const auto q = [&](double x) {
        const double r2 = std::round(x * cfg_.scale);
        return static_cast<i64>(std::min(511.0, std::max(-512.0, r2)));
      };
      smp[p][i] = {q(a.real()), q(a.imag())};
    }
    ++sample_;
  }
}

// SNR measurement

void SnrMeter::sent(const std::vector<cplx> sym[kPols]) {
  for (int p = 0; p < kPols; ++p) tx_[p].insert(tx_[p].end(), sym[p].begin(), sym[p].end());
}

void SnrMeter::received(const std::vector<cplx> sym[kPols]) {
  for (int p = 0; p < kPols; ++p) rx_[p].insert(rx_[p].end(), sym[p].begin(), sym[p].end());
}

SnrResult SnrMeter::next_block() {
  constexpr size_t kBlock = 1024;
  SnrResult best;
  if (rx_[0].size() < next_ + kBlock) return best;
  double best_score = -1.0;
  for (int swap = 0; swap < 2; ++swap) {
    for (int d = 0; d <= max_delay_; ++d) {
      if (next_ < static_cast<size_t>(d)) break;
      const size_t first = next_ - static_cast<size_t>(d);
      if (tx_[0].size() < first + kBlock) continue;
      double signal_total = 0.0, noise_total = 0.0;
      double pol_db[kPols];
      for (int p = 0; p < kPols; ++p) {
        const std::vector<cplx>& y = rx_[p];
        const std::vector<cplx>& s = tx_[swap ? 1 - p : p];
        cplx ys = 0.0;
        double ss = 0.0;
        for (size_t i = 0; i < kBlock; ++i) {
          ys += y[next_ + i] * std::conj(s[first + i]);
          ss += std::norm(s[first + i]);
        }
        const cplx gain = ys / ss;
        double noise = 0.0;
        for (size_t i = 0; i < kBlock; ++i) noise += std::norm(y[next_ + i] - gain * s[first + i]);
        const double signal = std::norm(gain) * ss;
        signal_total += signal;
        noise_total += noise;
        pol_db[p] = 10.0 * std::log10(signal / std::max(noise, 1e-30));
      }
      const double score = signal_total / std::max(noise_total, 1e-30);
      if (score > best_score) {
        best_score = score;
        best.valid = true;
        best.snr_db = 10.0 * std::log10(score);
        best.snr_pol_db[0] = pol_db[0];
        best.snr_pol_db[1] = pol_db[1];
        best.delay = d;
        best.swapped = swap != 0;
      }
    }
  }
  next_ += kBlock;
  return best;
}

// Ring tables

std::array<int, kRingEntries> ring_cma(int modulation, double scale, int ring_shift) {
  (void)ring_shift;
  const std::vector<cplx> pts = constellation(modulation);
  double m2 = 0.0, m4 = 0.0;
  for (const cplx& c : pts) {
    m2 += std::norm(c * scale);
    m4 += std::norm(c * scale) * std::norm(c * scale);
  }
  std::array<int, kRingEntries> ring{};
  const int r2 = static_cast<int>(std::min(std::round(m4 / m2), 1048575.0));
  ring.fill(r2);
  return ring;
}

std::array<int, kRingEntries> ring_rd(int modulation, double scale, int ring_shift) {
  const std::vector<cplx> pts = constellation(modulation);
  std::vector<double> radii;
  for (const cplx& c : pts) radii.push_back(std::abs(c * scale));
  std::array<int, kRingEntries> ring{};
  for (int i = 0; i < kRingEntries; ++i) {
    const double centre = std::sqrt((i + 0.5) * two_to(ring_shift));
    double nearest = radii[0];
    for (double r : radii)
      if (std::fabs(r - centre) < std::fabs(nearest - centre)) nearest = r;
    ring[static_cast<size_t>(i)] = static_cast<int>(std::min(std::round(nearest * nearest), 1048575.0));
  }
  return ring;
}

// Target measurements

void BlockMeter::sent(const std::vector<cplx> sym[kPols]) {
  for (int p = 0; p < kPols; ++p) tx_[p].insert(tx_[p].end(), sym[p].begin(), sym[p].end());
}

void BlockMeter::received(const std::vector<cplx> sym[kPols]) {
  for (int p = 0; p < kPols; ++p) rx_[p].insert(rx_[p].end(), sym[p].begin(), sym[p].end());
}

BlockFit BlockMeter::next_block() {
  constexpr size_t kBlock = 1024;
  BlockFit best;
  if (rx_[0].size() < rx_start_ + kBlock) return best;
  double best_score = -1.0;
  double rx_power[kPols];
  for (int p = 0; p < kPols; ++p) {
    rx_power[p] = 0.0;
    for (size_t i = 0; i < kBlock; ++i) rx_power[p] += std::norm(rx_[p][rx_start_ + i]);
  }
  for (int swap = 0; swap < 2; ++swap) {
    for (int d = 0; d <= max_delay_; ++d) {
      const i64 first = next_ - d;
      if (first < tx_first_) break;
      const size_t offset = tx_start_ + static_cast<size_t>(first - tx_first_);
      if (tx_[0].size() < offset + kBlock) continue;
      double signal_total = 0.0, noise_total = 0.0;
      cplx gains[kPols];
      for (int p = 0; p < kPols; ++p) {
        const cplx* y = rx_[p].data() + rx_start_;
        const cplx* s = tx_[swap ? 1 - p : p].data() + offset;
        double ys_re = 0.0, ys_im = 0.0, ss = 0.0;
        for (size_t i = 0; i < kBlock; ++i) {
          ys_re += y[i].real() * s[i].real() + y[i].imag() * s[i].imag();
          ys_im += y[i].imag() * s[i].real() - y[i].real() * s[i].imag();
          ss += s[i].real() * s[i].real() + s[i].imag() * s[i].imag();
        }
        // Least-squares gain: the residual is the received power less the fitted signal
        gains[p] = cplx(ys_re, ys_im) / ss;
        const double signal = (ys_re * ys_re + ys_im * ys_im) / ss;
        signal_total += signal;
        noise_total += std::max(rx_power[p] - signal, 0.0);
      }
      const double score = signal_total / std::max(noise_total, 1e-30);
      if (score > best_score) {
        best_score = score;
        best.valid = true;
        best.snr_db = 10.0 * std::log10(score);
        best.gain[0] = gains[0];
        best.gain[1] = gains[1];
        best.delay = d;
        best.swapped = swap != 0;
      }
    }
  }

  // Forget the fitted block and the sent symbols that no later block can reach
  next_ += kBlock;
  rx_start_ += kBlock;
  const i64 keep_from = std::max(tx_first_, next_ - max_delay_);
  const size_t drop = std::min(static_cast<size_t>(keep_from - tx_first_), tx_[0].size() - tx_start_);
  tx_start_ += drop;
  tx_first_ += static_cast<i64>(drop);
  if (rx_start_ >= 65536) {
    for (int p = 0; p < kPols; ++p) rx_[p].erase(rx_[p].begin(), rx_[p].begin() + static_cast<long>(rx_start_));
    rx_start_ = 0;
  }
  if (tx_start_ >= 65536) {
    for (int p = 0; p < kPols; ++p) tx_[p].erase(tx_[p].begin(), tx_[p].begin() + static_cast<long>(tx_start_));
    tx_start_ = 0;
  }
  return best;
}

double quarter_turn_phase(cplx gain_x, cplx gain_y) {
  const double quarter = kPi / 2.0;
  const double d = std::arg(gain_x * std::conj(gain_y));
  return d - quarter * std::floor(d / quarter + 0.5);
}

void random_channel(std::mt19937_64& rng, bool fold, PlantConfig& cfg) {
  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_real_distribution<double> uniform(0.0, kPi);

  // A unit quaternion with normal components is uniform over SU(2)
  double q[4];
  double norm = 0.0;
  for (double& v : q) {
    v = normal(rng);
    norm += v * v;
  }
  norm = std::sqrt(norm);

  // The folded draw scales by sign / norm and the other divides by norm. Both
  // roundings are kept, because every seed must give the channel it always gave.
  if (fold) {
    const double sign = q[0] < 0.0 ? -1.0 : 1.0;
    for (double& v : q) v *= sign / norm;
  } else {
    for (double& v : q) v /= norm;
  }
  const double axis = std::sqrt(q[1] * q[1] + q[2] * q[2] + q[3] * q[3]);
  cfg.sop_start = 2.0 * std::acos(std::min(1.0, std::max(-1.0, q[0])));
  for (int i = 0; i < 3; ++i) cfg.sop_axis[i] = axis > 0.0 ? q[i + 1] / axis : (i == 1 ? 1.0 : 0.0);
  cfg.pmd_angle = uniform(rng);
}

void random_static_channel(uint64_t seed, PlantConfig& cfg) {
  std::mt19937_64 rng(seed ^ 0x5DEECE66Dull);
  random_channel(rng, true, cfg);
  cfg.sop_rate = 0.0;
  cfg.sop_after_delay = false;
}

std::vector<i64> matched_filter_taps(int taps, double gain) {
  const int span = (taps + 3) / 4;
  const std::vector<double> rrc = rrc_taps(0.2, 2, span);
  const int first = 2 * span - (taps - 1) / 2;
  std::vector<i64> out;
  for (int t = 0; t < taps; ++t) out.push_back(std::llround(rrc[static_cast<size_t>(first + t)] * gain * two_to(20)));
  return out;
}

Carrier::Carrier(uint64_t seed, double freq_offset, double linewidth)
    : rng_(seed ^ 0x9E3779B97F4A7C15ull), freq_offset_(freq_offset), linewidth_(linewidth) {}

void Carrier::apply(const std::vector<cplx> analog[kPols], double scale, std::vector<Ci> smp[kPols]) {
  const double ts = 1.0 / (2.0 * kBaud);
  const size_t count = analog[0].size();
  for (int p = 0; p < kPols; ++p) smp[p].assign(count, Ci{});
  const auto quantize = [&](double x) {
    const double r = std::round(x * scale);
    return static_cast<i64>(std::min(511.0, std::max(-512.0, r)));
  };
  for (size_t i = 0; i < count; ++i) {
    phase_ += 2.0 * kPi * freq_offset_ * ts;
    if (linewidth_ > 0.0) phase_ += std::sqrt(2.0 * kPi * linewidth_ * ts) * normal_(rng_);
    const cplx rot = std::polar(1.0, phase_);
    for (int p = 0; p < kPols; ++p) {
      const cplx a = analog[p][i] * rot;
      smp[p][i] = {quantize(a.real()), quantize(a.imag())};
    }
  }
}

}  // namespace lth_eq
