// Louth-CPR transaction-level reference model, bit-true and real-arithmetic paths
#pragma once

#include <complex>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

namespace lth {

using i64 = int64_t;
using cplx = std::complex<double>;

constexpr int kPols = 2;
constexpr int kDelay = 32;
constexpr int kLockBlock = 256;
constexpr int kWeights = 32;
constexpr int kPilotSeq = 64;
constexpr int kConfigWords = 13 + kWeights + kPilotSeq;

enum StatusBit { kSlip = 0, kTrkSat = 1, kTrkUnlock = 2, kCntSat = 3, kPilotDense = 4 };

struct Vec2 {
  i64 x = 0;
  i64 y = 0;
};

// Exact integer helpers
i64 asr(i64 a, int s);
i64 floor_mod(i64 a, i64 m);
i64 wrap(i64 a, int bits);
int sb(i64 v);
Vec2 turn(Vec2 v, int quarter_turns);
Vec2 conj_mul(Vec2 d, Vec2 y);

// CORDIC and normalization
extern const i64 kAtan[16];
double cordic_gain(int n);

struct Polar {
  i64 angle = 0;
  i64 mag = 0;
  bool fold = false;
  uint32_t dirs = 0;  // bit i set where iteration i took y >= 0
};

Polar vec(i64 x_in, i64 y_in, int n, int g);
Vec2 rot(i64 x_in, i64 y_in, i64 t, int n, int g, bool fold);
Vec2 paired_turn(Vec2 v, const Polar& p, int n, int g);
Vec2 norm(i64 x_in, i64 y_in, int b);

// Stage-1 (C, S) of a fourth-harmonic angle h, 2*pi = 2**22
Vec2 harmonic_point(i64 h);

// Slicers, modulation 0..3 as MOD
int mod_lmax(int mod);
Vec2 slice(Vec2 v, i64 ds, int mod);
void slice_real(cplx v, double ds, int mod, int& re, int& im);
int quadrant(i64 re, i64 im);

// Serial quarter-turn unwrapper on A18 angles
struct Unwrapper {
  i64 prev = 0;
  int m = 0;
  int step(i64 theta);
};

struct UnwrapperReal {
  double prev = 0.0;
  int m = 0;
  int step(double theta);
};

struct Config {
  int mod = 0;
  int joint = 0;
  int trk_en = 0;
  int preload_request = 0;
  int n1 = 17;
  int n2 = 15;
  int spacing = 1024;
  int rshift = 4;
  int ki = 10;
  int kp = 0;
  int preload = 0;
  int lock_thr = 30000;
  int vote = 2;
  int weight[kWeights] = {};
  int pilot_seq[kPilotSeq] = {};

  // Register words in the order of the DPI configuration array
  std::vector<int> words() const;
};

struct Symbol {
  int in_i = 0;
  int in_q = 0;
  bool pilot = false;
  i64 nco = 0;

  // bit-true
  Vec2 term1;
  Vec2 prefix1;
  Vec2 sum1;
  i64 theta1 = 0;
  int m = 0;
  i64 unwrapped = 0;
  Vec2 y;
  Vec2 x1;
  Vec2 d;
  Vec2 term2;
  Vec2 prefix2;
  Vec2 sum2;
  Vec2 x2;
  i64 phase_p = 0;

  // real arithmetic
  cplx term1_real;
  double theta1_real = 0.0;
  int m_real = 0;
  cplx y_real;
  cplx x1_real;
  cplx d_real;
  cplx term2_real;
  cplx x2_real;
  double phase_p_real = 0.0;
};

struct Beat {
  i64 index = 0;
  std::shared_ptr<const Config> cfg;
  bool frame_start = false;
  bool preload = false;
  i64 base = 0;
  i64 w = 0;
  std::vector<Symbol> sym[kPols];
};

struct Output {
  int frame_start = 0;
  std::vector<int> sym;
  std::vector<int> dec;
  std::vector<int> phase;
  std::vector<int> pilot;
  std::vector<int> dec_real;
  std::vector<double> phase_real;
};

struct SlipState {
  bool frame_seen = false;
  int s = 0;
  int run_length = 0;
  int run_value = 0;
  i64 index = 0;
};

struct PolStats {
  uint32_t slip_cnt = 0;
  uint32_t pilot_cnt = 0;
  uint32_t pilot_err = 0;
  uint32_t var = 0;
  i64 accumulator = 0;
};

class Model {
 public:
  Model(int lanes, bool has_ml, bool has_cross, bool has_tracker);

  void config(const int* cfg);
  void push(const int* sym, const int* pilot, bool frame_start);
  bool pop(Output& out);
  void regs(int* out) const;
  void clear_stats();
  void clear_status(int mask);
  void set_var_log2(int var_log2);

  int lanes() const { return lanes_; }
  i64 pushed() const { return pushed_; }
  const Beat* beat(i64 index) const;
  i64 delta(i64 k) const;
  uint32_t status() const { return status_; }

 private:
  const Symbol* symbol(int pol, i64 k) const;
  Vec2 prefix(int pol, i64 k, bool second) const;
  int half_window(int length, int limit) const;
  Vec2 window(int pol, i64 n, int length, bool second) const;
  cplx window_real(int pol, i64 n, int length, bool second) const;

  void tracker(Beat& b);
  void stage1_terms(Beat& b);
  void stage1_phase(Beat& b);
  void stage2_terms(Beat& b);
  void stage2_phase(Beat& b);
  void output(Beat& b, Output& out);
  void count(uint32_t& counter);

  int lanes_;
  bool has_ml_;
  bool has_cross_;
  bool has_tracker_;

  std::shared_ptr<const Config> active_;
  bool preload_pending_ = false;

  std::deque<Beat> beats_;
  i64 pushed_ = 0;
  i64 popped_ = 0;

  // tracker
  std::vector<i64> delta_;
  i64 integrator_ = 0;
  i64 next_base_ = 0;
  i64 last_w_ = 0;
  i64 lock_sum_ = 0;
  int lock_count_ = 0;
  bool lock_ = false;

  Unwrapper unwrap_[kPols];
  UnwrapperReal unwrap_real_[kPols];
  SlipState slip_[kPols];
  SlipState slip_real_[kPols];
  PolStats stats_[kPols];
  i64 var_count_ = 0;
  int var_log2_ = 10;
  uint32_t status_ = 0;
};

// Weight tables, scaled to +/-127
constexpr double kWeightSnrCapDb = 40.0;
constexpr double kWeightMassFloor = 1e-3;
double weight_snr_db(double snr_db);
void a4_weights(int mod, double snr_db, int spacing, int rshift, int* w);
void radius_weights(int mod, double snr_db, int spacing, int rshift, int* w);

// A4 table for 16QAM, ratio table for the other formats. Without the ML stage, 16QAM takes
// the ratio table too unless the link has phase noise and noise below the cap.
void link_weights(int mod, double snr_db, int spacing, int rshift, bool has_ml, bool phase_noise,
                  int* w);

}  // namespace lth
