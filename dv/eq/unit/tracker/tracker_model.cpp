// Beat-level reference of the polarization tracker, the error, the tracker loop
// and the monitors, written from the interface specification
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "svdpi.h"

namespace {

typedef __int128 wide;

constexpr int kRingEntries = 64;
constexpr int kGradLanes = 4;
constexpr int kPhaseLanes = 4;
constexpr int kLoopDelay = 16;

struct Cplx {
  wide re;
  wide im;
};

Cplx add(Cplx x, Cplx y) { return {x.re + y.re, x.im + y.im}; }
Cplx sub(Cplx x, Cplx y) { return {x.re - y.re, x.im - y.im}; }
Cplx mul(Cplx x, Cplx y) { return {x.re * y.re - x.im * y.im, x.re * y.im + x.im * y.re}; }
Cplx conj(Cplx x) { return {x.re, -x.im}; }
Cplx neg(Cplx x) { return {-x.re, -x.im}; }
Cplx scale(Cplx x, wide k) { return {x.re * k, x.im * k}; }
Cplx times_j(Cplx x) { return {-x.im, x.re}; }

// rnd(v, s) = floor((v + 2**(s-1)) / 2**s); the shift of a signed __int128 floors
wide rnd(wide v, int s) {
  if (s == 0) return v;
  return (v + (static_cast<wide>(1) << (s - 1))) >> s;
}

Cplx rnd(Cplx x, int s) { return {rnd(x.re, s), rnd(x.im, s)}; }

wide sat(wide v, int w, bool* clamped) {
  const wide hi = (static_cast<wide>(1) << (w - 1)) - 1;
  const wide lo = -(static_cast<wide>(1) << (w - 1));
  if (v > hi) {
    if (clamped) *clamped = true;
    return hi;
  }
  if (v < lo) {
    if (clamped) *clamped = true;
    return lo;
  }
  return v;
}

Cplx sat(Cplx x, int w, bool* clamped) { return {sat(x.re, w, clamped), sat(x.im, w, clamped)}; }

wide magnitude(wide v) { return v < 0 ? -v : v; }

// Monitor results stop at 2**32 - 1
wide limit(wide v) {
  const wide top = (static_cast<wide>(1) << 32) - 1;
  return v > top ? top : v;
}

struct Config {
  int adapt_j = 0;
  int phase_en = 0;
  int mu_j = 32;
  int mu_p = 14;
  int ring_shift = 0;
  int mon_block = 8;
  long long xcorr_thr = 0xFFFFFFFFLL;
  wide ring[kRingEntries] = {};
};

struct Step {
  Cplx a;
  Cplx b;
};

struct Model {
  int lanes = 4;
  Config cfg;
  long long beat = 0;
  Cplx a{65536, 0};
  Cplx b{0, 0};
  std::vector<Step> steps;
  long long block_count = 0;
  wide acc_pow[2] = {0, 0};
  wide acc_err[2] = {0, 0};
  Cplx acc_xcorr{0, 0};
};

Model model;

int* at(const svOpenArrayHandle h, int i) { return static_cast<int*>(svGetArrElemPtr1(h, i)); }

long long* at_long(const svOpenArrayHandle h, int i) {
  return static_cast<long long*>(svGetArrElemPtr1(h, i));
}

void need(const svOpenArrayHandle h, int count, const char* what) {
  if (svSize(h, 1) < count) {
    std::fprintf(stderr, "tracker_model: %s has %d elements, %d needed\n", what, svSize(h, 1),
                 count);
    std::abort();
  }
}

}  // namespace

extern "C" {

void tracker_model_reset(int lanes) {
  model = Model();
  model.lanes = lanes;
}

// cfg: adapt_j, phase_en, mu_j, mu_p, ring_shift, mon_block, then ring[0..63]
void tracker_model_config(const svOpenArrayHandle cfg, long long xcorr_thr) {
  need(cfg, 6 + kRingEntries, "cfg");
  Config& c = model.cfg;
  c.adapt_j = *at(cfg, 0);
  c.phase_en = *at(cfg, 1);
  c.mu_j = *at(cfg, 2);
  c.mu_p = *at(cfg, 3);
  c.ring_shift = *at(cfg, 4);
  c.mon_block = *at(cfg, 5);
  c.xcorr_thr = xcorr_thr;
  for (int i = 0; i < kRingEntries; i++) c.ring[i] = static_cast<unsigned>(*at(cfg, 6 + i));
}

// z and y: [(p * lanes + L) * 2 + 0] real, + 1 imaginary.
// beat_out: [0..1] saturated symbols of x and y, [2] any saturated, [3] J clamped,
// [4..7] re(a), im(a), re(b), im(b) of J_k, [8 + (p * 4 + n) * 2 + 0/1] e of lane n,
// [24] block end. mon: MON_POW_X, MON_POW_Y, MON_ERR_X, MON_ERR_Y, MON_XCORR, above threshold.
void tracker_model_beat(const svOpenArrayHandle z_in, const svOpenArrayHandle y_out,
                        const svOpenArrayHandle beat_out, const svOpenArrayHandle mon_out) {
  Model& m = model;
  const Config& c = m.cfg;
  const int lanes = m.lanes;
  need(z_in, 4 * lanes, "z");
  need(y_out, 4 * lanes, "y");
  need(beat_out, 25, "beat");
  need(mon_out, 6, "mon");

  // Tracker loop: J_k from J_(k-1) and the step of beat k - D_J
  bool j_clamped = false;
  if (m.beat > 0) {
    Step step{{0, 0}, {0, 0}};
    if (m.beat - kLoopDelay >= 0) step = m.steps[m.beat - kLoopDelay];
    m.a = sat(add(m.a, step.a), 18, &j_clamped);
    m.b = sat(add(m.b, step.b), 18, &j_clamped);
  }
  const Cplx a = m.a;
  const Cplx b = m.b;

  std::vector<Cplx> zx(lanes), zy(lanes), yx(lanes), yy(lanes), ex(lanes), ey(lanes);
  std::vector<wide> pwx(lanes), pwy(lanes), dx(lanes), dy(lanes);
  int sat_count[2] = {0, 0};

  auto error = [&](Cplx y, wide* pw_out, wide* d_out) {
    const wide pw = y.re * y.re + y.im * y.im;
    wide index = pw >> c.ring_shift;
    if (index > kRingEntries - 1) index = kRingEntries - 1;
    const wide d = pw - c.ring[static_cast<int>(index)];
    *pw_out = pw;
    *d_out = d;
    return sat(rnd(scale(y, d), 12), 18, nullptr);
  };

  for (int lane = 0; lane < lanes; lane++) {
    zx[lane] = {*at(z_in, (0 * lanes + lane) * 2), *at(z_in, (0 * lanes + lane) * 2 + 1)};
    zy[lane] = {*at(z_in, (1 * lanes + lane) * 2), *at(z_in, (1 * lanes + lane) * 2 + 1)};
    const Cplx wx = add(mul(a, zx[lane]), mul(b, zy[lane]));
    const Cplx wy = add(mul(neg(conj(b)), zx[lane]), mul(conj(a), zy[lane]));
    bool clamped_x = false;
    bool clamped_y = false;
    yx[lane] = sat(rnd(wx, 20), 10, &clamped_x);
    yy[lane] = sat(rnd(wy, 20), 10, &clamped_y);
    sat_count[0] += clamped_x;
    sat_count[1] += clamped_y;
    ex[lane] = error(yx[lane], &pwx[lane], &dx[lane]);
    ey[lane] = error(yy[lane], &pwy[lane], &dy[lane]);
    *at(y_out, (0 * lanes + lane) * 2) = static_cast<int>(yx[lane].re);
    *at(y_out, (0 * lanes + lane) * 2 + 1) = static_cast<int>(yx[lane].im);
    *at(y_out, (1 * lanes + lane) * 2) = static_cast<int>(yy[lane].re);
    *at(y_out, (1 * lanes + lane) * 2 + 1) = static_cast<int>(yy[lane].im);
  }

  // Gradient
  Cplx ga{0, 0};
  Cplx gb{0, 0};
  for (int lane = 0; lane < lanes; lane++) {
    ga = add(ga, add(mul(ex[lane], conj(zx[lane])), mul(conj(ey[lane]), zy[lane])));
    gb = add(gb, sub(mul(ex[lane], conj(zy[lane])), mul(conj(ey[lane]), zx[lane])));
  }
  Cplx da{0, 0};
  Cplx db{0, 0};
  if (c.adapt_j) {
    da = neg(rnd(ga, c.mu_j));
    db = neg(rnd(gb, c.mu_j));
  }

  // Norm
  const wide pj = a.re * a.re + a.im * a.im + b.re * b.re + b.im * b.im;
  const wide ne = sat(rnd(pj - (static_cast<wide>(1) << 32), 16), 20, nullptr);
  const Cplx na = neg(rnd(scale(a, ne), 21));
  const Cplx nb = neg(rnd(scale(b, ne), 21));

  // Relative phase
  wide q = 0;
  for (int lane = 0; lane < kPhaseLanes && lane < lanes; lane++) {
    const Cplx ux = rnd(mul(yx[lane], yx[lane]), 8);
    const Cplx uy = rnd(mul(yy[lane], yy[lane]), 8);
    const Cplx vx = rnd(mul(ux, ux), 12);
    const Cplx vy = rnd(mul(uy, uy), 12);
    q += mul(vx, conj(vy)).im;
  }
  wide r = 0;
  if (c.phase_en) r = q > 0 ? -1 : (q < 0 ? 1 : 0);
  const Cplx pa = scale(times_j(rnd(a, c.mu_p)), r);
  const Cplx pb = scale(times_j(rnd(b, c.mu_p)), r);

  Step step;
  step.a = sat(add(add(da, na), pa), 18, nullptr);
  step.b = sat(add(add(db, nb), pb), 18, nullptr);
  m.steps.push_back(step);

  // Monitors
  for (int lane = 0; lane < lanes; lane++) {
    m.acc_pow[0] += pwx[lane];
    m.acc_pow[1] += pwy[lane];
    m.acc_err[0] += dx[lane] * dx[lane];
    m.acc_err[1] += dy[lane] * dy[lane];
    m.acc_xcorr = add(m.acc_xcorr, mul(yx[lane], conj(yy[lane])));
  }
  int block_end = 0;
  for (int i = 0; i < 6; i++) *at_long(mon_out, i) = 0;
  if (m.block_count + 1 >= (1LL << c.mon_block)) {
    const int blk = c.mon_block;
    const wide xcorr = limit((magnitude(m.acc_xcorr.re) + magnitude(m.acc_xcorr.im)) >> blk);
    *at_long(mon_out, 0) = static_cast<long long>(limit(m.acc_pow[0] >> blk));
    *at_long(mon_out, 1) = static_cast<long long>(limit(m.acc_pow[1] >> blk));
    *at_long(mon_out, 2) = static_cast<long long>(limit(m.acc_err[0] >> (blk + 16)));
    *at_long(mon_out, 3) = static_cast<long long>(limit(m.acc_err[1] >> (blk + 16)));
    *at_long(mon_out, 4) = static_cast<long long>(xcorr);
    *at_long(mon_out, 5) = xcorr > c.xcorr_thr;
    block_end = 1;
    m.block_count = 0;
    m.acc_pow[0] = m.acc_pow[1] = 0;
    m.acc_err[0] = m.acc_err[1] = 0;
    m.acc_xcorr = {0, 0};
  } else {
    m.block_count++;
  }

  *at(beat_out, 0) = sat_count[0];
  *at(beat_out, 1) = sat_count[1];
  *at(beat_out, 2) = (sat_count[0] + sat_count[1]) > 0;
  *at(beat_out, 3) = j_clamped;
  *at(beat_out, 4) = static_cast<int>(a.re);
  *at(beat_out, 5) = static_cast<int>(a.im);
  *at(beat_out, 6) = static_cast<int>(b.re);
  *at(beat_out, 7) = static_cast<int>(b.im);
  for (int pol = 0; pol < 2; pol++) {
    for (int n = 0; n < kGradLanes; n++) {
      const Cplx e = pol == 0 ? ex[n] : ey[n];
      *at(beat_out, 8 + (pol * kGradLanes + n) * 2) = static_cast<int>(e.re);
      *at(beat_out, 8 + (pol * kGradLanes + n) * 2 + 1) = static_cast<int>(e.im);
    }
  }
  *at(beat_out, 24) = block_end;
  m.beat++;
}

}  // extern "C"
