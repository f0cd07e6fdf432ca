// Self-test of the equalizer model against plain transforms and known channels
#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "lth_eq_model.h"

using namespace lth_eq;

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr uint64_t kRegMax = 0xFFFFFFFFu;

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

  void note(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    std::printf("  %s: ", name_.c_str());
    va_list args;
    va_start(args, format);
    std::vprintf(format, args);
    va_end(args);
    std::printf("\n");
  }

 private:
  std::string name_;
  int errors_ = 0;
};

const int kAllLanes[] = {4, 8, 16, 32, 64, 128};

std::vector<Ci> random_block(std::mt19937& rng, int count, int amplitude) {
  std::uniform_int_distribution<int> d(-amplitude, amplitude - 1);
  std::vector<Ci> v(static_cast<size_t>(count));
  for (Ci& c : v) c = {d(rng), d(rng)};
  return v;
}

std::vector<cplx> dft(const std::vector<cplx>& x, int sign) {
  const size_t n = x.size();
  std::vector<cplx> y(n);
  for (size_t k = 0; k < n; ++k) {
    cplx acc = 0.0;
    for (size_t i = 0; i < n; ++i)
      acc += x[i] * std::polar(1.0, sign * 2.0 * kPi * static_cast<double>((k * i) % n) / static_cast<double>(n));
    y[k] = acc;
  }
  return y;
}

// Twiddle constants at the quarter points
void test_twiddles() {
  Case c("twiddle_constants");
  for (int n : {16, 64, 512}) {
    c.expect(tw(0, n).re == 65536 && tw(0, n).im == 0, "TW(0) at N=%d", n);
    c.expect(tw(n / 4, n).re == 0 && tw(n / 4, n).im == -65536, "TW(N/4) at N=%d", n);
    c.expect(tw(n / 2, n).re == -65536 && tw(n / 2, n).im == 0, "TW(N/2) at N=%d", n);
    c.expect(tw(n + 3, n).re == tw(3, n).re && tw(-1, n).im == tw(n - 1, n).im, "TW modulo N at N=%d", n);
  }
  for (int m = 0; m < 512; m += 8) {
    const Ci a = tw(m, 512);
    const Ci b = tw(m / 8, 64);
    c.expect(a.re == b.re && a.im == b.im, "TW(%d) at 512 differs from TW(%d) at 64", m, m / 8);
  }
}

// Forward transform against a plain DFT. The bound allows half an LSB of
// rounding per column and the twiddles' 2**-17 relative error on every term.
void test_forward() {
  Case c("forward_vs_dft");
  std::mt19937 rng(11);
  for (int lanes : kAllLanes) {
    const Geometry g(lanes);
    double worst = 0.0, sq = 0.0;
    int count = 0;
    for (int trial = 0; trial < 4; ++trial) {
      const std::vector<Ci> x = random_block(rng, g.n, 512);
      std::vector<cplx> xr(x.size());
      for (size_t i = 0; i < x.size(); ++i) xr[i] = 16.0 * cplx(x[i].re, x[i].im);
      const std::vector<cplx> ref = dft(xr, -1);
      const std::vector<Ci> got = forward(g, x);
      const double scale = std::ldexp(1.0, -g.fwd_halvings);
      for (int i = 0; i < g.n; ++i) {
        const cplx e = ref[bitrev(i, g.s)] * scale;
        const double err = std::max(std::fabs(e.real() - got[i].re), std::fabs(e.imag() - got[i].im));
        worst = std::max(worst, err);
        sq += std::norm(e - cplx(got[i].re, got[i].im));
        ++count;
      }
    }
    const double bound = 0.5 * g.s + 16.0 * 512.0 * g.n * std::ldexp(1.0, -g.fwd_halvings) * std::ldexp(1.0, -17);
    const double rms = std::sqrt(sq / (2.0 * count));
    c.note("LANES %d: worst %.2f LSB (bound %.1f), rms %.3f", lanes, worst, bound, rms);
    c.expect(worst <= bound, "LANES %d forward worst error %.2f above %.1f", lanes, worst, bound);
  }
}

// Real forward and inverse paths equal the plain DFT to double precision
void test_real_transforms() {
  Case c("real_transforms_vs_dft");
  std::mt19937 rng(12);
  for (int lanes : kAllLanes) {
    const Geometry g(lanes);
    const std::vector<Ci> x = random_block(rng, g.n, 512);
    std::vector<cplx> xr(x.size()), x16(x.size());
    for (size_t i = 0; i < x.size(); ++i) {
      xr[i] = cplx(x[i].re, x[i].im);
      x16[i] = 16.0 * xr[i];
    }
    const std::vector<cplx> ref = dft(x16, -1);
    const std::vector<cplx> got = forward_real(g, xr);
    double worst = 0.0;
    for (int i = 0; i < g.n; ++i)
      worst = std::max(worst, std::abs(ref[bitrev(i, g.s)] * std::ldexp(1.0, -g.fwd_halvings) - got[i]));
    c.expect(worst < 1e-6, "LANES %d real forward error %.3g", lanes, worst);

    const int m = g.n / 2;
    std::vector<cplx> in_natural(static_cast<size_t>(m)), in_rev(static_cast<size_t>(m));
    for (int i = 0; i < m; ++i) in_natural[i] = xr[i];
    for (int i = 0; i < m; ++i) in_rev[i] = in_natural[bitrev(i, g.s - 1)];
    const std::vector<cplx> iref = dft(in_natural, 1);
    const std::vector<cplx> igot = inverse_real(g, in_rev);
    worst = 0.0;
    for (int i = 0; i < m; ++i) worst = std::max(worst, std::abs(iref[i] * std::ldexp(1.0, -g.inv_scaled) - igot[i]));
    c.expect(worst < 1e-6, "LANES %d real inverse error %.3g", lanes, worst);
  }
}

// Inverse transform against a plain inverse DFT, bit-reversed input
void test_inverse() {
  Case c("inverse_vs_dft");
  std::mt19937 rng(13);
  for (int lanes : kAllLanes) {
    const Geometry g(lanes);
    const int m = g.n / 2;
    double worst = 0.0;
    for (int trial = 0; trial < 4; ++trial) {
      // Inputs small enough that the unscaled columns cannot clamp
      const std::vector<Ci> x = random_block(rng, m, 1 << (19 - (g.s - 1 - g.inv_scaled) - 1));
      std::vector<cplx> natural(static_cast<size_t>(m));
      std::vector<Ci> rev(static_cast<size_t>(m));
      for (int i = 0; i < m; ++i) natural[i] = cplx(x[i].re, x[i].im);
      for (int i = 0; i < m; ++i) rev[i] = x[bitrev(i, g.s - 1)];
      const std::vector<cplx> ref = dft(natural, 1);
      const std::vector<Ci> got = inverse(g, rev);
      for (int i = 0; i < m; ++i) {
        const cplx e = ref[i] * std::ldexp(1.0, -g.inv_scaled);
        worst = std::max(worst, std::max(std::fabs(e.real() - got[i].re), std::fabs(e.imag() - got[i].im)));
      }
    }
    const double amplitude = static_cast<double>(1 << (19 - (g.s - 1 - g.inv_scaled) - 1));
    const double bound = 0.5 * (g.s - 1) + amplitude * m * std::ldexp(1.0, -g.inv_scaled) * std::ldexp(1.0, -17) * 2.0;
    c.note("LANES %d: worst %.2f LSB (bound %.1f)", lanes, worst, bound);
    c.expect(worst <= bound, "LANES %d inverse worst error %.2f above %.1f", lanes, worst, bound);
  }
}

// The identity filter gives output symbol L = block sample N/2 + 2L - C
void test_identity() {
  Case c("identity_even_samples");
  std::mt19937 rng(14);
  for (int lanes : kAllLanes) {
    Model model(lanes);
    const Geometry& g = model.geometry();
    std::vector<Ci> prev[kPols];
    for (int p = 0; p < kPols; ++p) prev[p].assign(2 * lanes, Ci{});
    int mismatches = 0;
    double worst_real = 0.0;
    for (int beat = 0; beat < 12; ++beat) {
      std::vector<Ci> smp[kPols];
      for (int p = 0; p < kPols; ++p) smp[p] = random_block(rng, 2 * lanes, beat == 5 ? 2 : 512);
      if (beat == 7)
        for (int p = 0; p < kPols; ++p)
          for (Ci& s : smp[p]) s = {-512, -512};
      const Beat out = model.push(smp);
      for (int p = 0; p < kPols; ++p) {
        for (int l = 0; l < lanes; ++l) {
          const int i = g.n / 2 + 2 * l - g.c;
          const Ci want = i < g.n / 2 ? prev[p][i] : smp[p][i - g.n / 2];
          if (out.sym[p][l].re != want.re || out.sym[p][l].im != want.im) {
            if (mismatches < 3)
              c.expect(false, "LANES %d beat %d pol %d lane %d: got (%lld,%lld) want (%lld,%lld)", lanes, beat, p, l,
                       static_cast<long long>(out.sym[p][l].re), static_cast<long long>(out.sym[p][l].im),
                       static_cast<long long>(want.re), static_cast<long long>(want.im));
            ++mismatches;
          }
          worst_real = std::max(worst_real, std::abs(out.sym_real[p][l] - cplx(want.re, want.im)));
        }
      }
      for (int p = 0; p < kPols; ++p) prev[p] = smp[p];
    }
    c.expect(mismatches == 0, "LANES %d: %d mismatching symbols", lanes, mismatches);
    c.expect(worst_real < 1e-6, "LANES %d: real path off by %.3g", lanes, worst_real);
  }
}

// A static channel through loaded taps: the bit-true output stays within a
// small error of the real path, which has no rounding at all
void test_static_channel() {
  Case c("bit_true_vs_real_static");
  for (int lanes : {4, 8, 16, 32}) {
    Model model(lanes);
    const Geometry& g = model.geometry();
    PlantConfig pc;
    pc.lanes = lanes;
    pc.modulation = kQam16;
    pc.dgd = 0.3;
    pc.pmd_angle = 0.4;
    pc.sop_start = 0.7;
    pc.scale = 160.0;
    pc.seed = 5;
    Plant plant(pc);

    // A mixing filter spread over three taps
    const int taps[3] = {g.c - 1, g.c, g.c + 1};
    const double weights[3] = {-0.08, 0.9, 0.12};
    for (int f = 0; f < kFilters; ++f) {
      const double mix = f == 0 || f == 3 ? 0.8 : (f == 1 ? 0.5 : -0.5);
      for (int t = 0; t < 3; ++t) {
        const double v = mix * weights[t] * std::ldexp(1.0, 20);
        model.load_tap(f, taps[t], static_cast<i64>(std::lround(v)), f == 1 ? static_cast<i64>(std::lround(v / 4)) : 0);
      }
    }
    Config cfg;
    cfg.period = g.u;
    model.commit(cfg, true);

    double sq = 0.0, worst = 0.0;
    int count = 0;
    const int beats = 3 * g.u + 50;
    for (int beat = 0; beat < beats; ++beat) {
      std::vector<Ci> smp[kPols];
      plant.beat(smp);
      const Beat out = model.push(smp);
      if (beat < 2 * g.u + 2) continue;
      for (int p = 0; p < kPols; ++p)
        for (int l = 0; l < lanes; ++l) {
          const cplx e = out.sym_real[p][l] - cplx(out.sym[p][l].re, out.sym[p][l].im);
          worst = std::max(worst, std::max(std::fabs(e.real()), std::fabs(e.imag())));
          sq += std::norm(e);
          count += 2;
        }
    }
    const double rms = std::sqrt(sq / count);
    c.note("LANES %d: rms %.3f LSB, worst %.3f LSB", lanes, rms, worst);
    c.expect(model.state().init_pending == false, "LANES %d: initialization not served", lanes);
    c.expect(std::fabs(static_cast<double>(model.working_tap(0, g.c).re) - std::lround(0.8 * 0.9 * (1 << 20))) < 1,
             "LANES %d: working tap not loaded", lanes);
    // Output rounding alone gives 0.29 LSB rms and 0.5 LSB at worst
    c.expect(rms < 0.35, "LANES %d: rms error %.3f LSB", lanes, rms);
    c.expect(worst < 1.0, "LANES %d: worst error %.3f LSB", lanes, worst);
  }
}

// Blind acquisition on a static channel: both paths converge, and the bit-true
// path's output SNR stays within a small loss of the real path's
void test_acquisition() {
  Case c("acquisition_bit_true_vs_real");
  for (int lanes : {8, 16}) {
    Model model(lanes);
    PlantConfig pc;
    pc.lanes = lanes;
    pc.modulation = kQam16;
    pc.dgd = 0.3;
    pc.pmd_angle = 0.5;
    pc.sop_start = 1.0;
    pc.noise = true;
    pc.esn0_db = 24.0;
    pc.scale = 180.0;
    pc.seed = 9;
    Plant plant(pc);
    SnrMeter meter_bits;
    SnrMeter meter_real;
    Config cfg;
    cfg.adapt_h = true;
    cfg.adapt_j = true;
    cfg.mu_h = 9;
    cfg.mu_j = 18;
    cfg.ring_shift = 9;
    cfg.period = model.geometry().u;
    cfg.ring = ring_cma(kQam16, 128.0, 9);
    model.commit(cfg, false);
    SnrResult bits, real;
    for (int beat = 0; beat < 10000; ++beat) {
      if (beat == 6000) {
        cfg.ring = ring_rd(kQam16, 128.0, 9);
        model.commit(cfg, false);
      }
      std::vector<Ci> smp[kPols];
      plant.beat(smp);
      const std::vector<cplx> sent[kPols] = {plant.sent(0), plant.sent(1)};
      meter_bits.sent(sent);
      meter_real.sent(sent);
      const Beat out = model.push(smp);
      std::vector<cplx> rx[kPols];
      for (int p = 0; p < kPols; ++p)
        for (const Ci& y : out.sym[p]) rx[p].emplace_back(y.re, y.im);
      meter_bits.received(rx);
      meter_real.received(out.sym_real);
      for (SnrResult r; (r = meter_bits.next_block()).valid;) bits = r;
      for (SnrResult r; (r = meter_real.next_block()).valid;) real = r;
    }
    c.note("LANES %d: bit-true %.2f dB, real %.2f dB", lanes, bits.snr_db, real.snr_db);
    c.expect(real.valid && real.snr_db > 20.0, "LANES %d: real path reached %.2f dB", lanes, real.snr_db);
    c.expect(bits.valid && bits.snr_db > real.snr_db - 1.0, "LANES %d: bit-true path %.2f dB against %.2f dB",
             lanes, bits.snr_db, real.snr_db);
  }
}

// SNR meter on AWGN
constexpr int kSnrBlocks = 256;
constexpr double kSnrBlockSymbols = 1024.0;

// One block's SNR spreads by 10 / ln 10 times the relative spread of its ratio, which is 1 / sqrt(2 x 1,023) for the
// residual of 2 x 1,024 complex samples less two fitted gains, with var|s|^2 / 2,048 and 1 / (1,024 SNR) added.
double block_snr_sd(int modulation, double esn0_db) {
  double power_variance = 0.0;
  const std::vector<cplx> pts = constellation(modulation);
  for (const cplx& s : pts) power_variance += (std::norm(s) - 1.0) * (std::norm(s) - 1.0);
  power_variance /= static_cast<double>(pts.size());
  const double n = kSnrBlockSymbols;
  const double relative = 1.0 / (2.0 * (n - 1.0)) + power_variance / (2.0 * n) +
                          1.0 / (n * std::pow(10.0, esn0_db / 10.0));
  return 10.0 / std::log(10.0) * std::sqrt(relative);
}

// The mean of 256 blocks must lie within 4 standard errors of Es/N0 (0.028 dB
// for 16QAM at 15 dB), so a bias of 0.05 dB fails each part with probability
// 0.99. Each block must lie within 5 standard deviations or 0.5 dB, whichever
// is less.
void check_snr_blocks(Case& c, const char* label, const std::vector<double>& snr_db, double esn0, double sd) {
  const double block_bound = std::min(5.0 * sd, 0.5);
  const double mean_bound = 4.0 * sd / std::sqrt(static_cast<double>(kSnrBlocks));
  double sum_db = 0.0, sum_square = 0.0, sum_ratio = 0.0, worst = 0.0;
  for (double x : snr_db) {
    sum_db += x;
    sum_square += (x - esn0) * (x - esn0);
    sum_ratio += std::pow(10.0, -x / 10.0);
    worst = std::max(worst, std::fabs(x - esn0));
  }
  const double count = static_cast<double>(snr_db.size());
  const double mean_db = sum_db / count;
  const double ratio_db = -10.0 * std::log10(sum_ratio / count);
  c.note("%s: %zu blocks, mean of dB %.4f, mean of noise ratios %.4f, rms %.4f dB (expected %.4f), worst %.3f dB",
         label, snr_db.size(), mean_db, ratio_db, std::sqrt(sum_square / count), sd, worst);
  c.expect(snr_db.size() == kSnrBlocks, "%s: %zu blocks", label, snr_db.size());
  c.expect(worst < block_bound, "%s: a block %.3f dB from %.1f dB, bound %.3f", label, worst, esn0, block_bound);
  c.expect(std::fabs(mean_db - esn0) < mean_bound, "%s: mean of dB %.4f against %.1f, bound %.4f", label, mean_db,
           esn0, mean_bound);
  c.expect(std::fabs(ratio_db - esn0) < mean_bound, "%s: mean of noise ratios %.4f against %.1f, bound %.4f", label,
           ratio_db, esn0, mean_bound);
}

// First symbols with added noise, then the plant's own noise through a matched
// filter. Both meters fit every block, and each series is averaged as the static
// tests do (mean of dB) and as the tracking tests do (mean of noise ratios).
void test_snr() {
  Case c("snr_known_awgn");
  std::mt19937_64 rng(21);
  std::normal_distribution<double> normal(0.0, 1.0);
  const double esn0 = 15.0;
  const int total = (kSnrBlocks + 1) * static_cast<int>(kSnrBlockSymbols);
  {
    SnrMeter meter;
    BlockMeter block_meter;
    const std::vector<cplx> pts = constellation(kQam16);
    std::uniform_int_distribution<int> pick(0, static_cast<int>(pts.size()) - 1);
    std::vector<cplx> tx[kPols], rx[kPols];
    const int delay = 37;
    const double sigma = std::sqrt(std::pow(10.0, -esn0 / 10.0) / 2.0);
    std::vector<cplx> hist[kPols];
    for (int i = 0; i < total + delay; ++i)
      for (int p = 0; p < kPols; ++p) hist[p].push_back(pts[pick(rng)]);
    for (int p = 0; p < kPols; ++p) {
      tx[p] = hist[p];
      for (int i = 0; i < total; ++i) {
        const cplx s = i >= delay ? hist[1 - p][i - delay] : 0.0;
        rx[p].push_back(cplx(0.0, 2.0) * s + sigma * 2.0 * cplx(normal(rng), normal(rng)));
      }
    }
    meter.sent(tx);
    meter.received(rx);
    block_meter.sent(tx);
    block_meter.received(rx);
    meter.next_block();
    block_meter.next_block();
    std::vector<double> snr_db, block_snr_db;
    for (int b = 1; b <= kSnrBlocks; ++b) {
      const SnrResult r = meter.next_block();
      const BlockFit f = block_meter.next_block();
      c.expect(r.valid && f.valid, "block %d: no fit", b);
      c.expect(r.delay == delay && r.swapped, "block %d: delay %d swapped %d", b, r.delay, r.swapped);
      c.expect(f.delay == delay && f.swapped, "block %d: block meter delay %d swapped %d", b, f.delay, f.swapped);
      snr_db.push_back(r.snr_db);
      block_snr_db.push_back(f.snr_db);
    }
    const double sd = block_snr_sd(kQam16, esn0);
    check_snr_blocks(c, "16QAM SnrMeter", snr_db, esn0, sd);
    check_snr_blocks(c, "16QAM BlockMeter", block_snr_db, esn0, sd);
  }
  {
    PlantConfig pc;
    pc.lanes = 16;
    pc.modulation = kQpsk;
    pc.noise = true;
    pc.esn0_db = esn0;
    pc.scale = 1e6;  // quantizer out of the way
    Plant plant(pc);
    SnrMeter meter;
    BlockMeter block_meter;
    std::vector<double> rrc;
    {
      const double beta = 0.2;
      double e = 0.0;
      for (int i = -32; i <= 32; ++i) {
        const double t = i / 2.0;
        double v;
        if (i == 0)
          v = 1.0 - beta + 4.0 * beta / kPi;
        else if (std::fabs(std::fabs(t) - 1.0 / (4.0 * beta)) < 1e-12)
          v = beta / std::sqrt(2.0) *
              ((1.0 + 2.0 / kPi) * std::sin(kPi / (4.0 * beta)) + (1.0 - 2.0 / kPi) * std::cos(kPi / (4.0 * beta)));
        else
          v = (std::sin(kPi * t * (1.0 - beta)) + 4.0 * beta * t * std::cos(kPi * t * (1.0 + beta))) /
              (kPi * t * (1.0 - 16.0 * beta * beta * t * t));
        rrc.push_back(v);
        e += v * v;
      }
      for (double& v : rrc) v /= std::sqrt(e);
    }
    std::vector<cplx> analog[kPols];
    const int beats = (total + static_cast<int>(rrc.size())) / pc.lanes + 1;
    for (int beat = 0; beat < beats; ++beat) {
      std::vector<Ci> smp[kPols];
      plant.beat(smp);
      std::vector<cplx> sent[kPols] = {plant.sent(0), plant.sent(1)};
      meter.sent(sent);
      block_meter.sent(sent);
      for (int p = 0; p < kPols; ++p) analog[p].insert(analog[p].end(), plant.analog(p).begin(), plant.analog(p).end());
    }
    std::vector<cplx> rx[kPols];
    for (int p = 0; p < kPols; ++p)
      for (size_t n = 0; n + rrc.size() <= analog[p].size(); n += 2) {
        cplx acc = 0.0;
        for (size_t t = 0; t < rrc.size(); ++t) acc += rrc[t] * analog[p][n + rrc.size() - 1 - t];
        rx[p].push_back(acc);
      }
    meter.received(rx);
    block_meter.received(rx);
    meter.next_block();
    block_meter.next_block();
    std::vector<double> snr_db, block_snr_db;
    for (int b = 1; b <= kSnrBlocks; ++b) {
      const SnrResult r = meter.next_block();
      const BlockFit f = block_meter.next_block();
      c.expect(r.valid && f.valid, "plant block %d: no fit", b);
      c.expect(!r.swapped, "plant block %d: polarizations swapped", b);
      c.expect(!f.swapped, "plant block %d: block meter swapped the polarizations", b);
      snr_db.push_back(r.snr_db);
      block_snr_db.push_back(f.snr_db);
    }
    const double sd = block_snr_sd(kQpsk, esn0);
    check_snr_blocks(c, "QPSK plant SnrMeter", snr_db, esn0, sd);
    check_snr_blocks(c, "QPSK plant BlockMeter", block_snr_db, esn0, sd);
  }
}

// Commit: the marked beat and later use the new configuration
void test_commit_mark() {
  Case c("commit_at_marked_beat");
  Model model(8);
  std::mt19937 rng(30);
  std::vector<Ci> smp[kPols];
  for (int beat = 0; beat < 3; ++beat) {
    for (int p = 0; p < kPols; ++p) smp[p] = random_block(rng, 16, 512);
    model.push(smp);
  }
  c.expect(model.config().mon_block == 8, "reset MON_BLOCK");
  Config cfg;
  cfg.mon_block = 1;
  model.commit(cfg, false);
  c.expect(model.config().mon_block == 8, "commit applied before its marked beat");
  model.push(smp);
  c.expect(model.config().mon_block == 1, "commit not applied at its marked beat");
  model.push(smp);
  c.expect(model.state().mon_pow[0] != 0, "two-beat block gave no power");
}

// One block long enough that every monitor sum passes 2**32, then a block of
// one beat. Full-scale samples pass the identity filter unchanged, J stays at
// the identity and the ring is zero, so the test knows every output symbol and
// d = pw.
void test_monitor_saturation() {
  Case c("monitor_saturation");
  const auto rule = [](uint64_t sum, int shift) { return std::min<uint64_t>(sum >> shift, kRegMax); };
  const Ci full = {-512, -512};

  for (int lanes : {4, 128}) {
    for (uint32_t threshold : {0xFFFFFFFFu, 0xFFFFFFFEu}) {
      Model model(lanes);
      const Geometry& g = model.geometry();
      std::vector<Ci> smp[kPols];
      for (int p = 0; p < kPols; ++p) smp[p].assign(static_cast<size_t>(2 * lanes), full);
      const int long_beats = (1 << 14) / lanes + 1;

      Config cfg;
      cfg.mon_block = 15;
      cfg.xcorr_thr = threshold;
      model.commit(cfg, false);

      uint64_t sum_pw[kPols] = {};
      uint64_t sum_d2[kPols] = {};
      i64 sum_c_re = 0;
      i64 sum_c_im = 0;
      int wrong_symbols = 0;
      bool sticky_rule = false;
      for (int beat = 0; beat <= long_beats + 1; ++beat) {
        // The long block ends at the first beat with MON_BLOCK 0
        if (beat == long_beats) {
          cfg.mon_block = 0;
          model.commit(cfg, false);
        }
        if (beat == long_beats + 1) {
          for (int p = 0; p < kPols; ++p) sum_pw[p] = sum_d2[p] = 0;
          sum_c_re = sum_c_im = 0;
        }
        const Beat out = model.push(smp);

        // Identity filter: symbol L is block sample N/2 + 2L - C, and the samples before beat 0 are zero
        Ci y[kPols][128];
        for (int p = 0; p < kPols; ++p)
          for (int l = 0; l < lanes; ++l) {
            const bool history = g.n / 2 + 2 * l - g.c < g.n / 2;
            y[p][l] = beat == 0 && history ? Ci{} : full;
            if (out.sym[p][l].re != y[p][l].re || out.sym[p][l].im != y[p][l].im) ++wrong_symbols;
            const i64 pw = y[p][l].re * y[p][l].re + y[p][l].im * y[p][l].im;
            sum_pw[p] += static_cast<uint64_t>(pw);
            sum_d2[p] += static_cast<uint64_t>(pw * pw);
          }
        for (int l = 0; l < lanes; ++l) {
          sum_c_re += y[0][l].re * y[1][l].re + y[0][l].im * y[1][l].im;
          sum_c_im += y[0][l].im * y[1][l].re - y[0][l].re * y[1][l].im;
        }

        const State& st = model.state();
        const uint64_t xc = static_cast<uint64_t>(std::llabs(sum_c_re) + std::llabs(sum_c_im));
        if (beat == long_beats - 1) {
          c.expect(st.mon_pow[0] == 0 && st.mon_err[0] == 0 && st.mon_xcorr == 0,
                   "LANES %d: a monitor changed before the long block ended", lanes);
        } else if (beat == long_beats) {
          c.expect(sum_pw[0] > kRegMax && sum_d2[0] >> 16 > kRegMax && xc > kRegMax,
                   "LANES %d: the long block does not pass 2**32", lanes);
        }
        if (beat < long_beats) continue;

        const char* block = beat == long_beats ? "long block" : "one-beat block";
        for (int p = 0; p < kPols; ++p) {
          c.expect(st.mon_pow[p] == rule(sum_pw[p], 0), "LANES %d %s: MON_POW %d %u, rule %llu", lanes, block, p,
                   st.mon_pow[p], static_cast<unsigned long long>(rule(sum_pw[p], 0)));
          c.expect(st.mon_err[p] == rule(sum_d2[p], 16), "LANES %d %s: MON_ERR %d %u, rule %llu", lanes, block, p,
                   st.mon_err[p], static_cast<unsigned long long>(rule(sum_d2[p], 16)));
        }
        c.expect(st.mon_xcorr == rule(xc, 0), "LANES %d %s: MON_XCORR %u, rule %llu", lanes, block, st.mon_xcorr,
                 static_cast<unsigned long long>(rule(xc, 0)));

        // STICKY.XCORR from the held value
        sticky_rule = sticky_rule || rule(xc, 0) > threshold;
        const bool sticky = (st.sticky >> kXcorr) & 1u;
        c.expect(sticky == sticky_rule, "LANES %d %s, XCORR_THR 0x%08x: STICKY.XCORR %d", lanes, block, threshold,
                 sticky);
      }
      c.expect(wrong_symbols == 0, "LANES %d: %d output symbols differ from the identity filter", lanes,
               wrong_symbols);
    }
  }
}

}  // namespace

int main() {
  test_twiddles();
  test_forward();
  test_inverse();
  test_real_transforms();
  test_identity();
  test_static_channel();
  test_acquisition();
  test_snr();
  test_commit_mark();
  test_monitor_saturation();
  std::printf("model: %d passed, %d failed\n", cases_passed, cases_failed);
  return cases_failed == 0 ? 0 : 1;
}
