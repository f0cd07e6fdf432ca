// Spurious stage-1 unwrap steps of the reference model on 16QAM at a constant carrier
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "lth_model.h"

using namespace lth;

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kQuarter = kPi / 2.0;
constexpr double kSnrDb = 18.4;
constexpr int kSpacing = 1520;
constexpr int kRshift = 5;
constexpr int kPilotPeriod = 64;
constexpr int kWarmupBeats = 4;

struct Options {
  int lanes = 128;
  int n1 = 17;
  std::string table = "a4";
  long long symbols = 1000000;
  long long seed = 1;
  long long runs = 1;
};

[[noreturn]] void fail(const std::string& message) {
  std::fprintf(stderr, "step_rate: %s\n", message.c_str());
  std::exit(1);
}

long long integer(const std::string& name, const char* text, long long lo, long long hi) {
  char* end = nullptr;
  const long long v = std::strtoll(text, &end, 10);
  if (*text == '\0' || *end != '\0' || v < lo || v > hi)
    fail("usage: " + name + " takes an integer from " + std::to_string(lo) + " to " +
         std::to_string(hi) + ", not '" + text + "'");
  return v;
}

Options parse(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; i += 2) {
    const std::string name = argv[i];
    if (i + 1 >= argc) fail("usage: " + name + " needs a value");
    const char* value = argv[i + 1];
    if (name == "--lanes")
      o.lanes = static_cast<int>(integer(name, value, 4, 128));
    else if (name == "--n1")
      o.n1 = static_cast<int>(integer(name, value, 1, 255));
    else if (name == "--table")
      o.table = value;
    else if (name == "--symbols")
      o.symbols = integer(name, value, 1, 1LL << 40);
    else if (name == "--seed")
      o.seed = integer(name, value, 0, 0xffffffffLL);
    else if (name == "--runs")
      o.runs = integer(name, value, 1, 1LL << 30);
    else
      fail("usage: step_rate [--lanes L] [--n1 N] [--table a4|ratio] [--symbols S] [--seed K] "
           "[--runs R], not " + name);
  }
  if ((o.lanes & (o.lanes - 1)) != 0) fail("usage: --lanes takes a power of two");
  if (o.n1 % 2 == 0 || o.n1 > 2 * o.lanes - 1)
    fail("usage: --n1 takes an odd window up to 2 * lanes - 1");
  if (o.table != "a4" && o.table != "ratio") fail("usage: --table takes a4 or ratio");
  return o;
}

// 16QAM source with inner-diagonal pilots
class Source {
 public:
  Source(int lanes, double phase, const int* pilot_seq, std::mt19937_64& rng)
      : lanes_(lanes), pilot_seq_(pilot_seq), rng_(rng) {
    const double grid = kSpacing / 16.0;
    const double es = 10.0 * grid * grid;
    sigma_ = std::sqrt(es / std::pow(10.0, kSnrDb / 10.0) / 2.0);
    carrier_ = std::polar(grid, phase);
  }

  void next(std::vector<int>& sym, std::vector<int>& pilot) {
    sym.resize(static_cast<size_t>(4 * lanes_));
    pilot.resize(static_cast<size_t>(2 * lanes_));
    for (int p = 0; p < kPols; ++p)
      for (int i = 0; i < lanes_; ++i) {
        const long long k = sent_ + i;
        const size_t at = static_cast<size_t>(p * lanes_ + i);
        const bool is_pilot = k % kPilotPeriod == 0;
        cplx level;
        if (is_pilot) {
          const int quad = pilot_seq_[(k / kPilotPeriod) % kPilotSeq];
          level = cplx(quad == 0 || quad == 3 ? 1 : -1, quad < 2 ? 1 : -1);
        } else {
          const uint64_t bits = rng_();
          level = cplx(2 * int(bits & 3) - 3, 2 * int((bits >> 2) & 3) - 3);
        }
        const cplx x = level * carrier_ + sigma_ * cplx(gauss_(rng_), gauss_(rng_));
        sym[2 * at] = quantize(x.real());
        sym[2 * at + 1] = quantize(x.imag());
        pilot[at] = is_pilot;
      }
    sent_ += lanes_;
  }

 private:
  static int quantize(double v) { return int(std::clamp(std::lround(v), -512L, 511L)); }

  int lanes_;
  const int* pilot_seq_;
  std::mt19937_64& rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  double sigma_ = 0.0;
  cplx carrier_;
  long long sent_ = 0;
};

struct Tally {
  long long symbols = 0;
  long long steps[kPols] = {};
  long long half_turns = 0;
  long long warmup_steps = 0;
  long long undone = 0;
  long long soonest_undone = -1;
  double square_error = 0.0;
};

// Quarter-turn offset of one polarization's unwrapped phase against the carrier
struct Offset {
  bool started = false;
  int quarters = 0;
  int last_step = 0;
  long long last_at = 0;
};

void run(const Options& o, const int* weight, long long beats, std::mt19937_64& rng,
         Tally& tally) {
  Config s;
  s.n1 = o.n1;
  // N2 keeps its reset value, which stage 1 never reads
  s.n2 = std::min({15, o.n1, 2 * o.lanes - 1});
  s.spacing = kSpacing;
  s.rshift = kRshift;
  std::copy(weight, weight + kWeights, s.weight);
  for (int& quad : s.pilot_seq) quad = int(rng() & 3);
  const double phase = std::uniform_real_distribution<double>(0.0, 2.0 * kPi)(rng);

  Model model(o.lanes, true, true, true);
  model.config(s.words().data());
  Source source(o.lanes, phase, s.pilot_seq, rng);
  std::vector<int> sym, pilot;
  Output out;
  Offset offset[kPols];

  for (long long b = 0; b < beats; ++b) {
    source.next(sym, pilot);
    model.push(sym.data(), pilot.data(), b == 0);

    // Stage 1 of a beat is filled in when the next one is pushed
    const Beat* done = b >= 1 ? model.beat(b - 1) : nullptr;
    if (b >= 1 && !done) fail("beat " + std::to_string(b - 1) + " left the model early");
    const bool counted = b - 1 >= kWarmupBeats;
    if (done && counted) tally.symbols += 2 * o.lanes;

    // A carrier near an eighth turn makes m step back and forth with the unwrapped phase
    // continuous, so we follow the offset of the unwrapped phase instead of m. The offset
    // moves once the phase comes within pi/8 of another quarter turn.
    for (int p = 0; done && p < kPols; ++p)
      for (int i = 0; i < o.lanes; ++i) {
        const Symbol& s = done->sym[p][static_cast<size_t>(i)];
        const long long at = (b - 1) * o.lanes + i;
        Offset& f = offset[p];
        const double estimate =
            2.0 * kPi * (double(s.unwrapped) / double(1 << 18) + double(s.nco) / double(1 << 24));
        if (!f.started) {
          f.started = true;
          f.quarters = int(std::lround((estimate - phase) / kQuarter)) & 3;
        }
        const double error = std::remainder(estimate - phase - f.quarters * kQuarter, 2.0 * kPi);
        const int near = int(std::lround(error / kQuarter));
        if (counted) tally.square_error += error * error;
        if (near == 0 || std::fabs(error - near * kQuarter) >= kQuarter / 4.0) continue;

        f.quarters = (f.quarters + near) & 3;
        if (!counted) {
          ++tally.warmup_steps;
          continue;
        }
        ++tally.steps[p];
        if (std::abs(near) == 2) ++tally.half_turns;
        if (f.last_step == -near) {
          ++tally.undone;
          if (tally.soonest_undone < 0 || at - f.last_at < tally.soonest_undone)
            tally.soonest_undone = at - f.last_at;
        }
        f.last_step = near;
        f.last_at = at;
      }

    while (model.pop(out)) {
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  const Options o = parse(argc, argv);
  const auto start = std::chrono::steady_clock::now();

  int weight[kWeights];
  if (o.table == "a4")
    a4_weights(0, kSnrDb, kSpacing, kRshift, weight);
  else
    radius_weights(0, kSnrDb, kSpacing, kRshift, weight);

  // Every run rounds up to whole beats and pushes one more to finish stage 1 of the last
  const long long per_run = (o.symbols + o.runs - 1) / o.runs;
  const long long beats = kWarmupBeats + (per_run + 2 * o.lanes - 1) / (2 * o.lanes) + 1;
  std::seed_seq seeds{o.seed, (long long)o.lanes, (long long)o.n1, (long long)(o.table == "a4")};
  std::mt19937_64 rng(seeds);
  Tally tally;
  for (long long r = 0; r < o.runs; ++r) run(o, weight, beats, rng, tally);

  // A stage-1 error this large means the counting above follows noise, not steps
  const double rms = std::sqrt(tally.square_error / double(tally.symbols));
  if (!(rms < kQuarter / 8.0))
    fail("stage-1 rms error " + std::to_string(rms) + " rad is too large to count steps");

  const long long steps = tally.steps[0] + tally.steps[1];
  std::string undone = std::to_string(tally.undone) + " undone";
  if (tally.undone > 0)
    undone += " (soonest after " + std::to_string(tally.soonest_undone) + " symbols)";
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("step-rate %s N1=%d LANES=%d: %lld symbols in %lld runs, steps %lld + %lld = %lld, "
              "%.3f per million symbols, %lld half turns, %s, %lld in warm-up, "
              "rms error %.4f rad, %.0f s\n",
              o.table.c_str(), o.n1, o.lanes, tally.symbols, o.runs, tally.steps[0],
              tally.steps[1], steps, 1e6 * double(steps) / double(tally.symbols),
              tally.half_turns, undone.c_str(), tally.warmup_steps, rms, seconds);
  return 0;
}
