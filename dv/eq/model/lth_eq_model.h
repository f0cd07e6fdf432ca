// Louth-EQ transaction-level reference model, bit-true and real-arithmetic paths, and the plant
#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace lth_eq {

using i64 = int64_t;
using cplx = std::complex<double>;

constexpr int kPols = 2;
constexpr int kFilters = 4;
constexpr int kGradLanes = 4;
constexpr int kPhaseLanes = 4;
constexpr int kDj = 16;
constexpr int kRingEntries = 64;

enum StickyBit { kTapSat = 0, kXcorr = 1, kOutSat = 2, kJSat = 3 };

struct Ci {
  i64 re = 0;
  i64 im = 0;
};

// Exact integer helpers
i64 rnd(i64 v, int s);
i64 sat(i64 v, int w, bool* clamped = nullptr);
Ci rnd(Ci v, int s);
Ci sat(Ci v, int w, bool* clamped = nullptr);
Ci add(Ci a, Ci b);
Ci sub(Ci a, Ci b);
Ci mul(Ci a, Ci b);
Ci conj(Ci a);
Ci neg(Ci a);
Ci times_j(Ci a);
int bitrev(int v, int bits);

// Geometry of a build
struct Geometry {
  int lanes = 0;
  int n = 0;
  int s = 0;
  int taps_max = 0;
  int c = 0;
  int latency = 0;
  int u = 0;
  int filter_shift = 0;
  int inv_scaled = 0;
  int fwd_halvings = 0;
  explicit Geometry(int lanes_in);
};

// Twiddle of an N-point transform as the specification rounds it, and its exact value
Ci tw(int m, int n);
cplx tw_exact(int m, int n);

// Transforms on one polarization; forward output in bit-reversed order
std::vector<Ci> forward(const Geometry& g, const std::vector<Ci>& block);
std::vector<Ci> inverse(const Geometry& g, const std::vector<Ci>& bins);
std::vector<cplx> forward_real(const Geometry& g, const std::vector<cplx>& block);
std::vector<cplx> inverse_real(const Geometry& g, const std::vector<cplx>& bins);

struct Config {
  bool adapt_h = false;
  bool adapt_j = false;
  bool phase_en = false;
  int mu_h = 24;
  int mu_j = 32;
  int mu_p = 14;
  int ring_shift = 0;
  int ntaps = 0;  // 0 stands for TAPS_MAX
  int period = 1024;
  int mon_block = 8;
  uint32_t xcorr_thr = 0xFFFFFFFFu;
  std::array<int, kRingEntries> ring{};
};

// Register-visible state after a beat
struct State {
  Ci ja;
  Ci jb;
  uint32_t mon_pow[kPols] = {};
  uint32_t mon_err[kPols] = {};
  uint32_t mon_xcorr = 0;
  uint32_t cnt_updates = 0;
  uint32_t cnt_sat[kPols] = {};
  uint32_t sticky = 0;
  bool init_pending = false;
  i64 beats = 0;
};

struct Beat {
  // sym[p][l], 10-bit components
  std::vector<Ci> sym[kPols];
  std::vector<cplx> sym_real[kPols];
  std::vector<Ci> z[kPols];
};

class Model {
 public:
  explicit Model(int lanes);

  const Geometry& geometry() const { return g_; }

  // The next pushed beat is the commit's marked beat
  void commit(const Config& cfg, bool init);

  // smp[p][i], i = 0 .. 2*LANES-1
  Beat push(const std::vector<Ci> smp[kPols]);

  void load_tap(int filter, int index, i64 re, i64 im);
  Ci working_tap(int filter, int index) const;
  Ci load_tap_value(int filter, int index) const;
  Ci bank_tap(int filter, int bin) const;  // bank in use for the next beat
  // Real path's working taps and J (0 for a, 1 for b), from which software can load a filter
  cplx working_tap_real(int filter, int index) const { return taps_real_[filter][index]; }
  cplx j_real(int which) const { return which == 0 ? a_real_ : b_real_; }
  const State& state() const { return st_; }
  const Config& config() const { return cfg_; }
  void clear_counters();
  void clear_sticky(uint32_t mask);

 private:
  struct Step {
    Ci a;
    Ci b;
  };
  struct StepReal {
    cplx a;
    cplx b;
  };
  struct Bank {
    i64 from = 0;
    std::vector<Ci> h[kFilters];
    std::vector<cplx> h_real[kFilters];
  };

  void period_end(i64 k);
  void transform_taps(i64 from);
  void monitor(const Beat& out);
  int ntaps() const { return cfg_.ntaps == 0 ? g_.taps_max : cfg_.ntaps; }

  Geometry g_;
  Config cfg_;
  Config pending_cfg_;
  bool pending_init_ = false;
  bool commit_pending_ = false;
  State st_;
  i64 k_ = 0;
  bool history_ = false;
  std::vector<Ci> prev_[kPols];

  // tracker
  Ci a_;
  Ci b_;
  std::deque<Step> queue_;
  cplx a_real_;
  cplx b_real_;
  std::deque<StepReal> queue_real_;

  // engine
  int period_count_ = 0;
  std::vector<Ci> taps_[kFilters];
  std::vector<Ci> load_[kFilters];
  std::vector<Ci> acc_[kFilters];
  std::vector<cplx> taps_real_[kFilters];
  std::vector<cplx> acc_real_[kFilters];
  std::vector<Bank> banks_;

  // monitors
  int mon_count_ = 0;
  uint64_t sum_pw_[kPols] = {};
  uint64_t sum_d2_[kPols] = {};
  Ci sum_c_;
};

// Plant: transmitter, channel and receiver front end at two samples a symbol
enum Modulation { kQpsk = 0, kQam16 = 1, kQam64 = 2 };

struct PlantConfig {
  int lanes = 16;
  int modulation = kQpsk;
  uint64_t seed = 1;
  double dgd = 0.0;            // symbols
  double pmd_angle = 0.0;      // principal state, radians on the x-y mixing
  double sop_rate = 0.0;       // rad/s at 61.44 GBaud
  double sop_axis[3] = {0.0, 1.0, 0.0};  // Stokes axis of the rotation
  bool sop_after_delay = false;
  double sop_start = 0.0;      // initial rotation angle
  double freq_offset = 0.0;    // Hz
  double linewidth = 0.0;      // Hz
  double esn0_db = 100.0;
  bool noise = false;
  double scale = 128.0;        // quantizer LSBs per unit of symbol amplitude
};

// Mean |c|^2 of the unit-spaced constellation, and its symbols
std::vector<cplx> constellation(int modulation);

class Plant {
 public:
  explicit Plant(const PlantConfig& cfg);

  // One beat of quantized samples: smp[p][i], i = 0 .. 2*LANES-1
  void beat(std::vector<Ci> smp[kPols]);
  // The same beat before quantization
  const std::vector<cplx>& analog(int p) const { return analog_[p]; }
  const std::vector<cplx>& sent(int p) const { return sent_[p]; }
  double symbol_scale() const { return amplitude_; }

 private:
  cplx next_symbol(int p);
  void sop(cplx& x, cplx& y, double t);

  PlantConfig cfg_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  uint32_t prbs_[kPols] = {};
  std::vector<cplx> points_;
  double amplitude_ = 1.0;
  std::vector<double> rrc_;
  std::vector<double> delay_taps_[kPols];
  std::deque<cplx> shaped_[kPols];  // RRC input at 2 samples a symbol
  std::deque<cplx> delay_line_[kPols];
  i64 sample_ = 0;
  double phase_ = 0.0;
  std::vector<cplx> analog_[kPols];
  std::vector<cplx> sent_[kPols];
};

// Output SNR per block of 1,024 symbols against the transmitted symbols
struct SnrResult {
  bool valid = false;
  double snr_db = 0.0;
  double snr_pol_db[kPols] = {};
  int delay = 0;
  bool swapped = false;
};

class SnrMeter {
 public:
  explicit SnrMeter(int max_delay = 256) : max_delay_(max_delay) {}
  void sent(const std::vector<cplx> sym[kPols]);
  void received(const std::vector<cplx> sym[kPols]);
  // Fits the next complete block; returns an invalid result if none is ready
  SnrResult next_block();

 private:
  int max_delay_;
  std::vector<cplx> tx_[kPols];
  std::vector<cplx> rx_[kPols];
  size_t next_ = 0;
};

// Ring tables in the output scale for symbols of amplitude scale
std::array<int, kRingEntries> ring_cma(int modulation, double scale, int ring_shift);
std::array<int, kRingEntries> ring_rd(int modulation, double scale, int ring_shift);

// Target measurements

// One block of 1,024 symbols fitted with one complex gain per polarization
struct BlockFit {
  bool valid = false;
  double snr_db = 0.0;
  cplx gain[kPols];
  int delay = 0;
  bool swapped = false;
};

// The SnrMeter's fit that also returns the gains and forgets the symbols it has
// fitted, so that it can run for hundreds of thousands of beats
class BlockMeter {
 public:
  explicit BlockMeter(int max_delay = 256) : max_delay_(max_delay) {}
  void sent(const std::vector<cplx> sym[kPols]);
  void received(const std::vector<cplx> sym[kPols]);
  BlockFit next_block();

 private:
  int max_delay_;
  std::vector<cplx> tx_[kPols];
  std::vector<cplx> rx_[kPols];
  size_t tx_start_ = 0;  // first sent symbol still kept
  size_t rx_start_ = 0;  // first received symbol not yet fitted
  i64 tx_first_ = 0;     // symbol index of tx_[p][tx_start_]
  i64 next_ = 0;         // symbol index of rx_[p][rx_start_]
};

// Phase of x against y modulo a quarter turn, in [-pi/4, pi/4)
double quarter_turn_phase(cplx gain_x, cplx gain_y);

// A state of polarization drawn uniformly over SU(2) and a principal axis
// angle drawn uniformly over [0, pi), both from rng. With fold the rotation
// angle stays within [0, pi].
void random_channel(std::mt19937_64& rng, bool fold, PlantConfig& cfg);

// The folded draw from seed, with the rotation stopped
void random_static_channel(uint64_t seed, PlantConfig& cfg);

// Taps of the transmitter's root-raised-cosine pulse as a matched filter, at
// two samples a symbol, centred on tap (taps - 1) / 2, with gain times 2**20
// the tap scale
std::vector<i64> matched_filter_taps(int taps, double gain);

// Laser frequency offset and phase noise on the plant's analog samples, with
// its own generator, so that a run with and a run without see the same data
// and the same noise
class Carrier {
 public:
  Carrier(uint64_t seed, double freq_offset, double linewidth);
  // analog[p] samples in, quantized samples out, as the plant's quantizer
  void apply(const std::vector<cplx> analog[kPols], double scale, std::vector<Ci> smp[kPols]);
  double phase() const { return phase_; }

 private:
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  double freq_offset_;
  double linewidth_;
  double phase_ = 0.0;
};

}  // namespace lth_eq
