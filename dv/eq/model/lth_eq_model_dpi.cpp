#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "lth_eq_model.h"
#include "svdpi.h"

namespace {

std::unique_ptr<lth_eq::Model> model;
std::unique_ptr<lth_eq::Plant> plant;
std::unique_ptr<lth_eq::SnrMeter> meter;
lth_eq::Beat last;
int plant_lanes = 0;

lth_eq::Model& get() {
  if (!model) model = std::make_unique<lth_eq::Model>(128);
  return *model;
}

// A short array would write past the caller's storage, so we stop the simulation instead
void need(const svOpenArrayHandle h, int count, const char* what) {
  if (svSize(h, 1) < count) {
    std::fprintf(stderr, "lth_eq_model: %s has %d elements, %d needed\n", what, svSize(h, 1), count);
    std::abort();
  }
}

int* int_at(const svOpenArrayHandle h, int i) { return static_cast<int*>(svGetArrElemPtr1(h, i)); }

double* real_at(const svOpenArrayHandle h, int i) { return static_cast<double*>(svGetArrElemPtr1(h, i)); }

// Configuration from its register images
lth_eq::Config config_of(const svOpenArrayHandle words) {
  need(words, 70, "configuration");
  lth_eq::Config c;
  const int adapt = *int_at(words, 0);
  const int step = *int_at(words, 1);
  c.adapt_h = adapt & 1;
  c.adapt_j = (adapt >> 1) & 1;
  c.phase_en = (adapt >> 2) & 1;
  c.mu_h = step & 0x3F;
  c.mu_j = (step >> 8) & 0x3F;
  c.mu_p = (step >> 16) & 0x1F;
  c.ring_shift = (step >> 24) & 0xF;
  c.ntaps = *int_at(words, 2) & 0x3F;
  c.period = *int_at(words, 3) & 0xFFFF;
  c.mon_block = *int_at(words, 4) & 0xF;
  c.xcorr_thr = static_cast<uint32_t>(*int_at(words, 5));
  for (int i = 0; i < lth_eq::kRingEntries; ++i) c.ring[static_cast<size_t>(i)] = *int_at(words, 6 + i) & 0xFFFFF;
  return c;
}

// Plant fields that every set-up takes from its arguments
lth_eq::PlantConfig plant_config(int lanes, int modulation, int seed, double dgd, double esn0_db, double scale) {
  lth_eq::PlantConfig c;
  c.lanes = lanes;
  c.modulation = modulation;
  c.seed = static_cast<uint64_t>(seed);
  c.dgd = dgd;
  c.noise = esn0_db < 99.0;
  c.esn0_db = esn0_db;
  c.scale = scale;
  return c;
}

// A plant whose principal axes and rotation come from the caller
lth_eq::PlantConfig rotating_plant(int lanes, int modulation, int seed, double dgd, double pmd_angle,
                                   double sop_rate, double sop_start, int sop_after_delay, double esn0_db,
                                   double scale) {
  lth_eq::PlantConfig c = plant_config(lanes, modulation, seed, dgd, esn0_db, scale);
  c.pmd_angle = pmd_angle;
  c.sop_rate = sop_rate;
  c.sop_start = sop_start;
  c.sop_after_delay = sop_after_delay != 0;
  return c;
}

// The shared plant and its SNR meter
void start_plant(const lth_eq::PlantConfig& c) {
  plant = std::make_unique<lth_eq::Plant>(c);
  meter = std::make_unique<lth_eq::SnrMeter>();
  plant_lanes = c.lanes;
}

}  // namespace

extern "C" {

void lth_eq_model_init(int lanes) {
  model = std::make_unique<lth_eq::Model>(lanes);
}

// words: ADAPT, STEP, NTAPS, PERIOD, MONITOR, XCORR_THR, RING[0..63] as register images
void lth_eq_model_commit(const svOpenArrayHandle words, int init) { get().commit(config_of(words), init != 0); }

// smp[((p * 2 * LANES) + i) * 2 + 0] = re, + 1 = im; sym likewise with LANES a polarization
void lth_eq_model_push(const svOpenArrayHandle smp, const svOpenArrayHandle sym) {
  lth_eq::Model& m = get();
  const int lanes = m.geometry().lanes;
  need(smp, 8 * lanes, "sample array");
  need(sym, 4 * lanes, "symbol array");
  std::vector<lth_eq::Ci> in[lth_eq::kPols];
  for (int p = 0; p < lth_eq::kPols; ++p) {
    in[p].resize(static_cast<size_t>(2 * lanes));
    for (int i = 0; i < 2 * lanes; ++i)
      in[p][i] = {*int_at(smp, (p * 2 * lanes + i) * 2), *int_at(smp, (p * 2 * lanes + i) * 2 + 1)};
  }
  last = m.push(in);
  for (int p = 0; p < lth_eq::kPols; ++p)
    for (int l = 0; l < lanes; ++l) {
      *int_at(sym, (p * lanes + l) * 2) = static_cast<int>(last.sym[p][l].re);
      *int_at(sym, (p * lanes + l) * 2 + 1) = static_cast<int>(last.sym[p][l].im);
    }
}

// The real path's symbols of the last pushed beat, same layout
void lth_eq_model_last_real(const svOpenArrayHandle sym) {
  const int lanes = get().geometry().lanes;
  need(sym, 4 * lanes, "real symbol array");
  for (int p = 0; p < lth_eq::kPols; ++p)
    for (int l = 0; l < lanes && l < static_cast<int>(last.sym_real[p].size()); ++l) {
      *real_at(sym, (p * lanes + l) * 2) = last.sym_real[p][l].real();
      *real_at(sym, (p * lanes + l) * 2 + 1) = last.sym_real[p][l].imag();
    }
}

// regs: J_A_RE, J_A_IM, J_B_RE, J_B_IM, MON_POW_X, MON_POW_Y, MON_ERR_X, MON_ERR_Y,
// MON_XCORR, CNT_UPDATES, CNT_SAT_X, CNT_SAT_Y, STICKY, INIT_PENDING, beats
void lth_eq_model_regs(const svOpenArrayHandle regs) {
  need(regs, 15, "register array");
  const lth_eq::State& s = get().state();
  const int v[15] = {static_cast<int>(s.ja.re), static_cast<int>(s.ja.im), static_cast<int>(s.jb.re),
                     static_cast<int>(s.jb.im), static_cast<int>(s.mon_pow[0]), static_cast<int>(s.mon_pow[1]),
                     static_cast<int>(s.mon_err[0]), static_cast<int>(s.mon_err[1]),
                     static_cast<int>(s.mon_xcorr), static_cast<int>(s.cnt_updates),
                     static_cast<int>(s.cnt_sat[0]), static_cast<int>(s.cnt_sat[1]), static_cast<int>(s.sticky),
                     s.init_pending ? 1 : 0, static_cast<int>(s.beats)};
  for (int i = 0; i < 15; ++i) *int_at(regs, i) = v[i];
}

void lth_eq_model_load_tap(int filter, int index, int re, int im) { get().load_tap(filter, index, re, im); }

// set 0 the working taps, 1 the load set
void lth_eq_model_tap(int set, int filter, int index, int* re, int* im) {
  const lth_eq::Ci t = set ? get().load_tap_value(filter, index) : get().working_tap(filter, index);
  *re = static_cast<int>(t.re);
  *im = static_cast<int>(t.im);
}

void lth_eq_model_clear_counters() { get().clear_counters(); }

void lth_eq_model_clear_sticky(int mask) { get().clear_sticky(static_cast<uint32_t>(mask)); }

// Plant with its SNR meter
void lth_eq_plant_init(int lanes, int modulation, int seed, double dgd, double pmd_angle, double sop_rate,
                       double sop_start, int sop_after_delay, double freq_offset, double linewidth,
                       double esn0_db, double scale) {
  lth_eq::PlantConfig c =
      rotating_plant(lanes, modulation, seed, dgd, pmd_angle, sop_rate, sop_start, sop_after_delay, esn0_db, scale);
  c.freq_offset = freq_offset;
  c.linewidth = linewidth;
  start_plant(c);
}

void lth_eq_plant_beat(const svOpenArrayHandle smp) {
  if (!plant) {
    std::fprintf(stderr, "lth_eq_plant_beat: no plant\n");
    std::abort();
  }
  need(smp, 8 * plant_lanes, "sample array");
  std::vector<lth_eq::Ci> out[lth_eq::kPols];
  plant->beat(out);
  const std::vector<lth_eq::cplx> sent[lth_eq::kPols] = {plant->sent(0), plant->sent(1)};
  meter->sent(sent);
  for (int p = 0; p < lth_eq::kPols; ++p)
    for (int i = 0; i < 2 * plant_lanes; ++i) {
      *int_at(smp, (p * 2 * plant_lanes + i) * 2) = static_cast<int>(out[p][i].re);
      *int_at(smp, (p * 2 * plant_lanes + i) * 2 + 1) = static_cast<int>(out[p][i].im);
    }
}

// Output symbols in beat order, layout of lth_eq_model_push
void lth_eq_snr_received(const svOpenArrayHandle sym) {
  if (!meter) return;
  need(sym, 4 * plant_lanes, "symbol array");
  std::vector<lth_eq::cplx> rx[lth_eq::kPols];
  for (int p = 0; p < lth_eq::kPols; ++p)
    for (int l = 0; l < plant_lanes; ++l)
      rx[p].emplace_back(*int_at(sym, (p * plant_lanes + l) * 2), *int_at(sym, (p * plant_lanes + l) * 2 + 1));
  meter->received(rx);
}

// SNR of the next complete block in dB; returns 0 when none is ready
int lth_eq_snr_block(double* snr_db) {
  if (!meter) return 0;
  const lth_eq::SnrResult r = meter->next_block();
  if (!r.valid) return 0;
  *snr_db = r.snr_db;
  return 1;
}

// kind 0 constant modulus, 1 radius directed
void lth_eq_ring(int kind, int modulation, double scale, int ring_shift, const svOpenArrayHandle ring) {
  need(ring, lth_eq::kRingEntries, "ring array");
  const auto table = kind == 0 ? lth_eq::ring_cma(modulation, scale, ring_shift)
                               : lth_eq::ring_rd(modulation, scale, ring_shift);
  for (int i = 0; i < lth_eq::kRingEntries; ++i) *int_at(ring, i) = table[static_cast<size_t>(i)];
}

// Acquisition channel: a random state of polarization ahead of the delay, uniform over all
// rotations, and random principal axes, drawn from the seed. The outputs are scalars because
// real open arrays written here did not read back in the testbench.
void lth_eq_perf_acq_plant_init(int lanes, int modulation, int seed, double dgd, double esn0_db, double scale,
                                double* sop_angle, double* sop_axis_1, double* sop_axis_2, double* sop_axis_3,
                                double* pmd_angle) {
  lth_eq::PlantConfig c = plant_config(lanes, modulation, seed, dgd, esn0_db, scale);
  std::mt19937_64 draw(static_cast<uint64_t>(seed) * 0x9E3779B97F4A7C15ull + 0x5EEDull);
  lth_eq::random_channel(draw, false, c);
  start_plant(c);

  *sop_angle = c.sop_start;
  *sop_axis_1 = c.sop_axis[0];
  *sop_axis_2 = c.sop_axis[1];
  *sop_axis_3 = c.sop_axis[2];
  *pmd_angle = c.pmd_angle;
}

// The next complete block's fit, SNRs in dB. Returns 0 when no block is ready.
int lth_eq_perf_acq_snr_block(double* snr_db, double* snr_x_db, double* snr_y_db, int* delay, int* swapped) {
  if (!meter) return 0;
  const lth_eq::SnrResult r = meter->next_block();
  if (!r.valid) return 0;
  *snr_db = r.snr_db;
  *snr_x_db = r.snr_pol_db[0];
  *snr_y_db = r.snr_pol_db[1];
  *delay = r.delay;
  *swapped = r.swapped ? 1 : 0;
  return 1;
}
}

// Target measurements: a drawn static channel with its own carrier, and block
// fits of the RTL's output and of the model's real path
namespace {

std::unique_ptr<lth_eq::Carrier> perf_carrier;
std::unique_ptr<lth_eq::BlockMeter> perf_meter[2];
double perf_scale = 1.0;
bool perf_carrier_on = false;
long long perf_seen_beats = 0;
std::array<double, 5> perf_channel{};

}  // namespace

extern "C" {

void lth_eq_perf_plant_init(int lanes, int modulation, int seed, double dgd, double esn0_db, double scale,
                            double freq_offset, double linewidth) {
  lth_eq::PlantConfig c = plant_config(lanes, modulation, seed, dgd, esn0_db, scale);
  lth_eq::random_static_channel(c.seed, c);
  start_plant(c);
  perf_carrier = std::make_unique<lth_eq::Carrier>(c.seed, freq_offset, linewidth);
  perf_carrier_on = freq_offset != 0.0 || linewidth > 0.0;
  perf_scale = scale;
  for (auto& m : perf_meter) m = std::make_unique<lth_eq::BlockMeter>();
  perf_seen_beats = get().state().beats;
  perf_channel = {c.sop_start, c.sop_axis[0], c.sop_axis[1], c.sop_axis[2], c.pmd_angle};
}

// index 0 the angle of the state of polarization, 1 to 3 its Stokes axis, 4 the principal axis angle
double lth_eq_perf_channel(int index) {
  return index >= 0 && index < 5 ? perf_channel[static_cast<size_t>(index)] : 0.0;
}

void lth_eq_perf_plant_beat(const svOpenArrayHandle smp) {
  if (!plant || !perf_carrier) {
    std::fprintf(stderr, "lth_eq_perf_plant_beat: no plant\n");
    std::abort();
  }
  need(smp, 8 * plant_lanes, "sample array");
  std::vector<lth_eq::Ci> out[lth_eq::kPols];
  plant->beat(out);
  if (perf_carrier_on) {
    const std::vector<lth_eq::cplx> analog[lth_eq::kPols] = {plant->analog(0), plant->analog(1)};
    perf_carrier->apply(analog, perf_scale, out);
  }
  const std::vector<lth_eq::cplx> sent[lth_eq::kPols] = {plant->sent(0), plant->sent(1)};
  for (auto& m : perf_meter) m->sent(sent);
  for (int p = 0; p < lth_eq::kPols; ++p)
    for (int i = 0; i < 2 * plant_lanes; ++i) {
      *int_at(smp, (p * 2 * plant_lanes + i) * 2) = static_cast<int>(out[p][i].re);
      *int_at(smp, (p * 2 * plant_lanes + i) * 2 + 1) = static_cast<int>(out[p][i].im);
    }
}

// Output symbols of the RTL in beat order, layout of lth_eq_model_push
void lth_eq_perf_received(const svOpenArrayHandle sym) {
  if (!perf_meter[0]) return;
  need(sym, 4 * plant_lanes, "symbol array");
  std::vector<lth_eq::cplx> rx[lth_eq::kPols];
  for (int p = 0; p < lth_eq::kPols; ++p)
    for (int l = 0; l < plant_lanes; ++l)
      rx[p].emplace_back(*int_at(sym, (p * plant_lanes + l) * 2), *int_at(sym, (p * plant_lanes + l) * 2 + 1));
  perf_meter[0]->received(rx);
}

// The real path's symbols of a newly pushed beat; a call must follow every push
void lth_eq_perf_take_real() {
  const long long beats = get().state().beats;
  if (beats < perf_seen_beats) perf_seen_beats = beats;  // model restarted by reset
  if (beats == perf_seen_beats) return;
  if (beats != perf_seen_beats + 1) {
    std::fprintf(stderr, "lth_eq_perf_take_real: %lld beats pushed since the last call\n", beats - perf_seen_beats);
    std::abort();
  }
  perf_seen_beats = beats;
  if (perf_meter[1]) perf_meter[1]->received(last.sym_real);
}

// path 0 the RTL's output, 1 the real path. Returns 0 when no block is ready.
int lth_eq_perf_block(int path, double* snr_db, double* rel_phase) {
  if (path < 0 || path > 1 || !perf_meter[path]) return 0;
  const lth_eq::BlockFit r = perf_meter[path]->next_block();
  if (!r.valid) return 0;
  *snr_db = r.snr_db;
  *rel_phase = lth_eq::quarter_turn_phase(r.gain[0], r.gain[1]);
  return 1;
}

void lth_eq_perf_matched_filter(int taps, double gain, const svOpenArrayHandle tap) {
  need(tap, taps, "tap array");
  const std::vector<lth_eq::i64> v = lth_eq::matched_filter_taps(taps, gain);
  for (int t = 0; t < taps; ++t) *int_at(tap, t) = static_cast<int>(v[static_cast<size_t>(t)]);
}
}

// Polarization tracking measurements

namespace {

// A real open array reads the same element at every index under Verilator 5.052,
// so the axis comes as three scalars. A non-unit axis would give the plant a gain.
lth_eq::PlantConfig perf_track_plant(int lanes, int modulation, int seed, double dgd, double pmd_angle,
                                     double sop_rate, double sop_start, int sop_after_delay, double axis_1,
                                     double axis_2, double axis_3, double esn0_db, double scale) {
  if (std::fabs(axis_1 * axis_1 + axis_2 * axis_2 + axis_3 * axis_3 - 1.0) > 1e-9) {
    std::fprintf(stderr, "lth_eq_perf_track: axis (%g, %g, %g) is not a unit vector\n", axis_1, axis_2, axis_3);
    std::abort();
  }
  lth_eq::PlantConfig c =
      rotating_plant(lanes, modulation, seed, dgd, pmd_angle, sop_rate, sop_start, sop_after_delay, esn0_db, scale);
  c.sop_axis[0] = axis_1;
  c.sop_axis[1] = axis_2;
  c.sop_axis[2] = axis_3;
  return c;
}

}  // namespace

extern "C" {

// The plant of lth_eq_plant_init with the rotation about a unit Stokes vector
void lth_eq_perf_track_plant_init(int lanes, int modulation, int seed, double dgd, double pmd_angle,
                                  double sop_rate, double sop_start, int sop_after_delay, double axis_1,
                                  double axis_2, double axis_3, double esn0_db, double scale) {
  start_plant(perf_track_plant(lanes, modulation, seed, dgd, pmd_angle, sop_rate, sop_start, sop_after_delay, axis_1,
                               axis_2, axis_3, esn0_db, scale));
}

// Rotation axis, uniform on the sphere, and an angle in [0, 2 pi), from the seed alone
void lth_eq_perf_track_draw(int seed, double* axis_1, double* axis_2, double* axis_3, double* angle) {
  std::mt19937_64 rng(0x9E3779B97F4A7C15ull ^ static_cast<uint64_t>(seed));
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double pi = 3.14159265358979323846;
  const double height = 2.0 * unit(rng) - 1.0;
  const double azimuth = 2.0 * pi * unit(rng);
  const double radius = std::sqrt(1.0 - height * height);
  *axis_1 = radius * std::cos(azimuth);
  *axis_2 = radius * std::sin(azimuth);
  *axis_3 = height;
  *angle = 2.0 * pi * unit(rng);
}

// The meter's next block with its fitted mapping; returns 0 when none is ready
int lth_eq_perf_track_snr_block(double* snr_db, int* swapped, int* delay) {
  if (!meter) return 0;
  const lth_eq::SnrResult r = meter->next_block();
  if (!r.valid) return 0;
  *snr_db = r.snr_db;
  *swapped = r.swapped ? 1 : 0;
  *delay = r.delay;
  return 1;
}

// Runs a model of its own on the plant with the rotation stopped at sop_start:
// first_beats with the configuration first, then second_beats with second. The
// real path's working taps, with its J folded in, go to
// taps[((filter * TAPS_MAX) + index) * 2 + 0/1]. The shared model, plant and
// meter are left alone.
void lth_eq_perf_track_train(int lanes, int modulation, int seed, double dgd, double pmd_angle, double sop_start,
                             int sop_after_delay, double axis_1, double axis_2, double axis_3, double esn0_db,
                             double scale, double matched_gain, const svOpenArrayHandle first, int first_beats,
                             const svOpenArrayHandle second, int second_beats, const svOpenArrayHandle taps) {
  lth_eq::Plant source(perf_track_plant(lanes, modulation, seed, dgd, pmd_angle, 0.0, sop_start, sop_after_delay,
                                        axis_1, axis_2, axis_3, esn0_db, scale));
  lth_eq::Model trainee(lanes);
  const int taps_max = trainee.geometry().taps_max;
  need(taps, 8 * taps_max, "tap array");

  // Training starts from the matched filter, as the static runs do. From the
  // identity filter the taps still pass a quarter of the out-of-band noise at
  // the end of training.
  const std::vector<lth_eq::i64> matched = lth_eq::matched_filter_taps(taps_max, matched_gain);
  for (int t = 0; t < taps_max; ++t) {
    trainee.load_tap(0, t, matched[static_cast<size_t>(t)], 0);
    trainee.load_tap(1, t, 0, 0);
    trainee.load_tap(2, t, 0, 0);
    trainee.load_tap(3, t, matched[static_cast<size_t>(t)], 0);
  }
  trainee.commit(config_of(first), true);
  for (int k = 0; k < first_beats + second_beats; ++k) {
    if (k == first_beats) trainee.commit(config_of(second), false);
    std::vector<lth_eq::Ci> smp[lth_eq::kPols];
    source.beat(smp);
    trainee.push(smp);
  }

  // J = [a b; -conj(b) conj(a)] moved ahead of the filter
  const lth_eq::cplx a = trainee.j_real(0) / 65536.0;
  const lth_eq::cplx b = trainee.j_real(1) / 65536.0;
  for (int q = 0; q < lth_eq::kPols; ++q)
    for (int t = 0; t < taps_max; ++t) {
      const lth_eq::cplx hx = trainee.working_tap_real(q, t);
      const lth_eq::cplx hy = trainee.working_tap_real(2 + q, t);
      const lth_eq::cplx folded[lth_eq::kPols] = {a * hx + b * hy, -std::conj(b) * hx + std::conj(a) * hy};
      for (int p = 0; p < lth_eq::kPols; ++p) {
        const int f = 2 * p + q;
        *int_at(taps, (f * taps_max + t) * 2) = static_cast<int>(std::lround(folded[p].real()));
        *int_at(taps, (f * taps_max + t) * 2 + 1) = static_cast<int>(std::lround(folded[p].imag()));
      }
    }
}
}
