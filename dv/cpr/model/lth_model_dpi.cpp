#include <cstdio>
#include <cstdlib>
#include <memory>
#include <vector>

#include "lth_model.h"
#include "svdpi.h"

namespace {

std::unique_ptr<lth::Model> model;
lth::Output last;
bool last_valid = false;

lth::Model& get() {
  if (!model) model = std::make_unique<lth::Model>(128, true, true, true);
  return *model;
}

// A short array would write past the caller's storage, so we stop the simulation instead
void need(const svOpenArrayHandle h, int count, const char* what) {
  if (svSize(h, 1) < count) {
    std::fprintf(stderr, "lth_model: %s has %d elements, %d needed\n", what, svSize(h, 1), count);
    std::abort();
  }
}

int* int_at(const svOpenArrayHandle h, int i) { return static_cast<int*>(svGetArrElemPtr1(h, i)); }

std::vector<int> read_ints(const svOpenArrayHandle h, int count) {
  need(h, count, "input array");
  std::vector<int> v(static_cast<size_t>(count), 0);
  for (int i = 0; i < count; ++i) v[static_cast<size_t>(i)] = *int_at(h, i);
  return v;
}

void write_ints(const svOpenArrayHandle h, const std::vector<int>& v) {
  need(h, static_cast<int>(v.size()), "output array");
  for (size_t i = 0; i < v.size(); ++i) *int_at(h, static_cast<int>(i)) = v[i];
}

}  // namespace

extern "C" {

void lth_model_init(int lanes, int has_ml, int has_cross, int has_tracker) {
  model = std::make_unique<lth::Model>(lanes, has_ml != 0, has_cross != 0, has_tracker != 0);
  last_valid = false;
}

void lth_model_config(const svOpenArrayHandle cfg) {
  get().config(read_ints(cfg, lth::kConfigWords).data());
}

void lth_model_push(const svOpenArrayHandle sym, const svOpenArrayHandle pilot, int frame_start) {
  lth::Model& m = get();
  const std::vector<int> s = read_ints(sym, 4 * m.lanes());
  const std::vector<int> p = read_ints(pilot, 2 * m.lanes());
  m.push(s.data(), p.data(), frame_start != 0);
}

int lth_model_pop(const svOpenArrayHandle sym, const svOpenArrayHandle dec,
                  const svOpenArrayHandle phase, const svOpenArrayHandle pilot, int* frame_start) {
  if (!get().pop(last)) return 0;
  last_valid = true;
  write_ints(sym, last.sym);
  write_ints(dec, last.dec);
  write_ints(phase, last.phase);
  write_ints(pilot, last.pilot);
  *frame_start = last.frame_start;
  return 1;
}

int lth_model_pop_real(const svOpenArrayHandle dec, const svOpenArrayHandle phase) {
  if (!last_valid) return 0;
  write_ints(dec, last.dec_real);
  need(phase, static_cast<int>(last.phase_real.size()), "phase array");
  for (size_t i = 0; i < last.phase_real.size(); ++i)
    *static_cast<double*>(svGetArrElemPtr1(phase, static_cast<int>(i))) = last.phase_real[i];
  return 1;
}

void lth_model_regs(const svOpenArrayHandle regs) {
  std::vector<int> r(16, 0);
  get().regs(r.data());
  write_ints(regs, r);
}

void lth_model_clear_stats() { get().clear_stats(); }

void lth_model_clear_status(int mask) { get().clear_status(mask); }

void lth_model_set_var_log2(int var_log2) { get().set_var_log2(var_log2); }

void lth_model_weights(int mod_, double snr_db, int spacing, int rshift, int has_ml, int phase_noise,
                       const svOpenArrayHandle w) {
  std::vector<int> table(lth::kWeights, 0);
  lth::link_weights(mod_, snr_db, spacing, rshift, has_ml != 0, phase_noise != 0, table.data());
  write_ints(w, table);
}
}
