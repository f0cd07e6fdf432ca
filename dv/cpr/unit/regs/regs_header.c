/* Register header values handed to the testbench over DPI-C */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "lth_cpr_regs.h"

enum { ACCESS_RO = 0, ACCESS_RW = 1, ACCESS_W1C = 2 };

struct reg_entry {
  const char *name;
  int index;
  unsigned offset;
  unsigned reset;
  unsigned mask;
  int access;
  int tracker_only;
};

#define MAX_ENTRIES 128

static struct reg_entry entries[MAX_ENTRIES];
static int entry_count;

static void add(const char *name, int index, unsigned offset, unsigned reset, unsigned mask,
                int access, int tracker_only) {
  if (entry_count == MAX_ENTRIES) {
    fprintf(stderr, "regs_header: table full\n");
    exit(2);
  }
  entries[entry_count].name = name;
  entries[entry_count].index = index;
  entries[entry_count].offset = offset;
  entries[entry_count].reset = reset;
  entries[entry_count].mask = mask;
  entries[entry_count].access = access;
  entries[entry_count].tracker_only = tracker_only;
  entry_count++;
}

static void build_table(void) {
  unsigned i;

  if (entry_count != 0) return;

  /* Fixed and control registers */
  add("ID", 0, LTH_CPR_ID, LTH_CPR_ID_VALUE, 0, ACCESS_RO, 0);
  add("BUILD", 0, LTH_CPR_BUILD, 0, 0, ACCESS_RO, 0);
  add("TIMING", 0, LTH_CPR_TIMING, LTH_CPR_TIMING_VALUE, 0, ACCESS_RO, 0);
  add("CTRL", 0, LTH_CPR_CTRL, LTH_CPR_CTRL_RESET,
      LTH_CPR_CTRL_COMMIT_MASK | LTH_CPR_CTRL_PRELOAD_MASK, ACCESS_RW, 0);
  add("MODE", 0, LTH_CPR_MODE, LTH_CPR_MODE_RESET,
      LTH_CPR_MODE_MOD_MASK | LTH_CPR_MODE_JOINT_MASK | LTH_CPR_MODE_TRK_EN_MASK, ACCESS_RW, 0);
  add("WINDOW", 0, LTH_CPR_WINDOW, LTH_CPR_WINDOW_RESET,
      LTH_CPR_WINDOW_N1_MASK | LTH_CPR_WINDOW_N2_MASK, ACCESS_RW, 0);
  add("SLICER", 0, LTH_CPR_SLICER, LTH_CPR_SLICER_RESET,
      LTH_CPR_SLICER_SPACING_MASK | LTH_CPR_SLICER_RSHIFT_MASK, ACCESS_RW, 0);
  add("LOOP", 0, LTH_CPR_LOOP, LTH_CPR_LOOP_RESET, LTH_CPR_LOOP_KI_MASK | LTH_CPR_LOOP_KP_MASK,
      ACCESS_RW, 1);
  add("PRELOAD", 0, LTH_CPR_PRELOAD, LTH_CPR_PRELOAD_RESET, LTH_CPR_PRELOAD_VALUE_MASK, ACCESS_RW,
      1);
  add("LOCK_THR", 0, LTH_CPR_LOCK_THR, LTH_CPR_LOCK_THR_RESET, LTH_CPR_LOCK_THR_VALUE_MASK,
      ACCESS_RW, 1);
  add("VOTE", 0, LTH_CPR_VOTE, LTH_CPR_VOTE_RESET, LTH_CPR_VOTE_VALUE_MASK, ACCESS_RW, 0);
  add("STATUS", 0, LTH_CPR_STATUS, LTH_CPR_STATUS_RESET, LTH_CPR_STATUS_ALL_MASK, ACCESS_W1C, 0);
  add("IRQ_MASK", 0, LTH_CPR_IRQ_MASK, LTH_CPR_IRQ_MASK_RESET, LTH_CPR_STATUS_ALL_MASK,
      ACCESS_RW, 0);
  add("VAR_CTRL", 0, LTH_CPR_VAR_CTRL, LTH_CPR_VAR_CTRL_RESET, LTH_CPR_VAR_CTRL_VAR_LOG2_MASK,
      ACCESS_RW, 0);
  add("FREQ", 0, LTH_CPR_FREQ, LTH_CPR_FREQ_RESET, LTH_CPR_FREQ_W_MASK | LTH_CPR_FREQ_LOCK_MASK,
      ACCESS_RO, 1);

  /* Tables */
  for (i = 0; i < LTH_CPR_WEIGHTS; i++)
    add("WEIGHT", (int)i, LTH_CPR_WEIGHT(i), LTH_CPR_WEIGHT_RESET, LTH_CPR_WEIGHT_VALUE_MASK,
        ACCESS_RW, 0);
  for (i = 0; i < LTH_CPR_PILOT_SEQ_LEN; i++)
    add("PILOT_SEQ", (int)i, LTH_CPR_PILOT_SEQ(i), LTH_CPR_PILOT_SEQ_RESET,
        LTH_CPR_PILOT_SEQ_VALUE_MASK, ACCESS_RW, 0);

  /* Statistics */
  for (i = 0; i < LTH_CPR_POLS; i++) {
    add("SLIP_CNT", (int)i, LTH_CPR_SLIP_CNT(i), LTH_CPR_STATS_RESET, 0xFFFFFFFFu, ACCESS_RO, 0);
    add("PILOT_CNT", (int)i, LTH_CPR_PILOT_CNT(i), LTH_CPR_STATS_RESET, 0xFFFFFFFFu, ACCESS_RO, 0);
    add("PILOT_ERR", (int)i, LTH_CPR_PILOT_ERR(i), LTH_CPR_STATS_RESET, 0xFFFFFFFFu, ACCESS_RO, 0);
    add("VAR", (int)i, LTH_CPR_VAR(i), LTH_CPR_STATS_RESET, 0xFFFFFFFFu, ACCESS_RO, 0);
  }
}

static const struct reg_entry *entry(int i) {
  build_table();
  if (i < 0 || i >= entry_count) {
    fprintf(stderr, "regs_header: no entry %d\n", i);
    exit(2);
  }
  return &entries[i];
}

/* Field constants by name */
#define FIELD(n) {#n, (unsigned)(LTH_CPR_##n)}

static const struct {
  const char *name;
  unsigned value;
} fields[] = {
    FIELD(ID_VALUE),
    FIELD(BUILD_HAS_ML_SHIFT),
    FIELD(BUILD_HAS_CROSS_SHIFT),
    FIELD(BUILD_HAS_TRACKER_SHIFT),
    FIELD(BUILD_LANES_SHIFT),
    FIELD(TIMING_LATENCY_MASK),
    FIELD(TIMING_D_SHIFT),
    FIELD(TIMING_D_MASK),
    FIELD(CTRL_COMMIT_MASK),
    FIELD(CTRL_PRELOAD_MASK),
    FIELD(CTRL_CLEAR_STATS_MASK),
    FIELD(MODE_MOD_SHIFT),
    FIELD(MODE_MOD_MASK),
    FIELD(MODE_JOINT_MASK),
    FIELD(MODE_TRK_EN_MASK),
    FIELD(WINDOW_N1_SHIFT),
    FIELD(WINDOW_N1_MASK),
    FIELD(WINDOW_N2_SHIFT),
    FIELD(WINDOW_N2_MASK),
    FIELD(SLICER_SPACING_SHIFT),
    FIELD(SLICER_SPACING_MASK),
    FIELD(SLICER_RSHIFT_SHIFT),
    FIELD(SLICER_RSHIFT_MASK),
    FIELD(SLICER_SPACING_MIN),
    FIELD(LOOP_KI_SHIFT),
    FIELD(LOOP_KI_MASK),
    FIELD(LOOP_KP_SHIFT),
    FIELD(LOOP_KP_MASK),
    FIELD(LOOP_SHIFT_MAX),
    FIELD(PRELOAD_VALUE_MASK),
    FIELD(LOCK_THR_VALUE_MASK),
    FIELD(VOTE_VALUE_MASK),
    FIELD(VOTE_MIN),
    FIELD(VOTE_MAX),
    FIELD(STATUS_SLIP_MASK),
    FIELD(STATUS_TRK_SAT_MASK),
    FIELD(STATUS_TRK_UNLOCK_MASK),
    FIELD(STATUS_CNT_SAT_MASK),
    FIELD(STATUS_PILOT_DENSE_MASK),
    FIELD(STATUS_ALL_MASK),
    FIELD(VAR_CTRL_VAR_LOG2_MASK),
    FIELD(VAR_CTRL_VAR_LOG2_MAX),
    FIELD(FREQ_W_MASK),
    FIELD(FREQ_LOCK_SHIFT),
    FIELD(FREQ_LOCK_MASK),
    FIELD(WEIGHT_VALUE_MASK),
    FIELD(PILOT_SEQ_VALUE_MASK),
};

/* Verilator builds this file as C++, so the imports need C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* Register table */
int hdr_count(void) {
  build_table();
  return entry_count;
}

const char *hdr_name(int i) { return entry(i)->name; }
int hdr_index(int i) { return entry(i)->index; }
int hdr_offset(int i) { return (int)entry(i)->offset; }
int hdr_reset(int i) { return (int)entry(i)->reset; }
int hdr_mask(int i) { return (int)entry(i)->mask; }
int hdr_access(int i) { return entry(i)->access; }
int hdr_tracker_only(int i) { return entry(i)->tracker_only; }

/* An unknown name stops the run, so a typo can never pass as a zero. */
int hdr_field(const char *name) {
  size_t i;
  for (i = 0; i < sizeof(fields) / sizeof(fields[0]); i++)
    if (strcmp(fields[i].name, name) == 0) return (int)fields[i].value;
  fprintf(stderr, "regs_header: unknown field %s\n", name);
  exit(2);
}

#ifdef __cplusplus
}
#endif
