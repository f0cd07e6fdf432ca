/* Register header values handed to the testbench over DPI-C */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "lth_eq_regs.h"

enum { ACCESS_RO = 0, ACCESS_RW = 1, ACCESS_W1C = 2 };

struct reg_entry {
  const char *name;
  int index;
  unsigned offset;
  unsigned reset;
  unsigned mask;
  int access;
};

#define MAX_ENTRIES 128

static struct reg_entry entries[MAX_ENTRIES];
static int entry_count;

static void add(const char *name, int index, unsigned offset, unsigned reset, unsigned mask,
                int access) {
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
  entry_count++;
}

/* Build-dependent reset values (BUILD, TIMING, NTAPS, TAP_RE, TAP_IM, J) are
 * left at 0 here and worked out by the testbench. */
static void build_table(void) {
  unsigned i;

  if (entry_count != 0) return;

  /* Fixed, control and status */
  add("ID", 0, LTH_EQ_ID, LTH_EQ_ID_VALUE, 0xFFFFFFFFu, ACCESS_RO);
  add("BUILD", 0, LTH_EQ_BUILD, 0, LTH_EQ_BUILD_LANES_MASK | LTH_EQ_BUILD_TAPS_MAX_MASK,
      ACCESS_RO);
  add("TIMING", 0, LTH_EQ_TIMING, 0,
      LTH_EQ_TIMING_LATENCY_MASK | LTH_EQ_TIMING_D_J_MASK | LTH_EQ_TIMING_U_MASK, ACCESS_RO);
  add("CTRL", 0, LTH_EQ_CTRL, LTH_EQ_CTRL_RESET, LTH_EQ_CTRL_COMMIT_MASK | LTH_EQ_CTRL_INIT_MASK,
      ACCESS_RW);
  add("STATUS", 0, LTH_EQ_STATUS, LTH_EQ_STATUS_RESET,
      LTH_EQ_STATUS_INIT_PENDING_MASK | LTH_EQ_STATUS_COMMIT_PENDING_MASK, ACCESS_RO);
  add("STICKY", 0, LTH_EQ_STICKY, LTH_EQ_STICKY_RESET, LTH_EQ_STICKY_ALL_MASK, ACCESS_W1C);
  add("IRQ_MASK", 0, LTH_EQ_IRQ_MASK, LTH_EQ_IRQ_MASK_RESET, LTH_EQ_STICKY_ALL_MASK, ACCESS_RW);

  /* Shadowed configuration */
  add("ADAPT", 0, LTH_EQ_ADAPT, LTH_EQ_ADAPT_RESET,
      LTH_EQ_ADAPT_ADAPT_H_MASK | LTH_EQ_ADAPT_ADAPT_J_MASK | LTH_EQ_ADAPT_PHASE_EN_MASK,
      ACCESS_RW);
  add("STEP", 0, LTH_EQ_STEP, LTH_EQ_STEP_RESET,
      LTH_EQ_STEP_MU_H_MASK | LTH_EQ_STEP_MU_J_MASK | LTH_EQ_STEP_MU_P_MASK |
          LTH_EQ_STEP_RING_SHIFT_MASK,
      ACCESS_RW);
  add("NTAPS", 0, LTH_EQ_NTAPS, 0, LTH_EQ_NTAPS_NTAPS_MASK, ACCESS_RW);
  add("PERIOD", 0, LTH_EQ_PERIOD, LTH_EQ_PERIOD_RESET, LTH_EQ_PERIOD_UPDATE_PERIOD_MASK,
      ACCESS_RW);
  add("MONITOR", 0, LTH_EQ_MONITOR, LTH_EQ_MONITOR_RESET, LTH_EQ_MONITOR_MON_BLOCK_MASK,
      ACCESS_RW);
  add("XCORR_THR", 0, LTH_EQ_XCORR_THR, LTH_EQ_XCORR_THR_RESET, LTH_EQ_XCORR_THR_VALUE_MASK,
      ACCESS_RW);

  /* Tap window */
  add("TAP_SEL", 0, LTH_EQ_TAP_SEL, LTH_EQ_TAP_SEL_RESET,
      LTH_EQ_TAP_SEL_INDEX_MASK | LTH_EQ_TAP_SEL_FILTER_MASK | LTH_EQ_TAP_SEL_SET_MASK, ACCESS_RW);
  add("TAP_RE", 0, LTH_EQ_TAP_RE, 0, 0xFFFFFFFFu, ACCESS_RW);
  add("TAP_IM", 0, LTH_EQ_TAP_IM, 0, 0xFFFFFFFFu, ACCESS_RW);

  /* Tracker, monitors and counters */
  add("J_A_RE", 0, LTH_EQ_J_A_RE, 0, 0xFFFFFFFFu, ACCESS_RO);
  add("J_A_IM", 0, LTH_EQ_J_A_IM, 0, 0xFFFFFFFFu, ACCESS_RO);
  add("J_B_RE", 0, LTH_EQ_J_B_RE, 0, 0xFFFFFFFFu, ACCESS_RO);
  add("J_B_IM", 0, LTH_EQ_J_B_IM, 0, 0xFFFFFFFFu, ACCESS_RO);
  add("MON_POW_X", 0, LTH_EQ_MON_POW_X, LTH_EQ_MON_RESET, 0xFFFFFFFFu, ACCESS_RO);
  add("MON_POW_Y", 0, LTH_EQ_MON_POW_Y, LTH_EQ_MON_RESET, 0xFFFFFFFFu, ACCESS_RO);
  add("MON_ERR_X", 0, LTH_EQ_MON_ERR_X, LTH_EQ_MON_RESET, 0xFFFFFFFFu, ACCESS_RO);
  add("MON_ERR_Y", 0, LTH_EQ_MON_ERR_Y, LTH_EQ_MON_RESET, 0xFFFFFFFFu, ACCESS_RO);
  add("MON_XCORR", 0, LTH_EQ_MON_XCORR, LTH_EQ_MON_RESET, 0xFFFFFFFFu, ACCESS_RO);
  add("CNT_UPDATES", 0, LTH_EQ_CNT_UPDATES, LTH_EQ_CNT_RESET, 0xFFFFFFFFu, ACCESS_RO);
  add("CNT_SAT_X", 0, LTH_EQ_CNT_SAT_X, LTH_EQ_CNT_RESET, 0xFFFFFFFFu, ACCESS_RO);
  add("CNT_SAT_Y", 0, LTH_EQ_CNT_SAT_Y, LTH_EQ_CNT_RESET, 0xFFFFFFFFu, ACCESS_RO);

  /* Ring table */
  for (i = 0; i < LTH_EQ_RING_ENTRIES; i++)
    add("RING", (int)i, LTH_EQ_RING(i), LTH_EQ_RING_RESET, LTH_EQ_RING_R2_MASK, ACCESS_RW);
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
#define FIELD(n) {#n, (unsigned)(LTH_EQ_##n)}

static const struct {
  const char *name;
  unsigned value;
} fields[] = {
    FIELD(ID_VALUE),
    FIELD(BUILD_LANES_SHIFT),
    FIELD(BUILD_LANES_MASK),
    FIELD(BUILD_TAPS_MAX_SHIFT),
    FIELD(BUILD_TAPS_MAX_MASK),
    FIELD(TIMING_LATENCY_SHIFT),
    FIELD(TIMING_LATENCY_MASK),
    FIELD(TIMING_D_J_SHIFT),
    FIELD(TIMING_D_J_MASK),
    FIELD(TIMING_U_SHIFT),
    FIELD(TIMING_U_MASK),
    FIELD(CTRL_COMMIT_MASK),
    FIELD(CTRL_INIT_MASK),
    FIELD(CTRL_CLEAR_MASK),
    FIELD(STATUS_INIT_PENDING_MASK),
    FIELD(STATUS_COMMIT_PENDING_MASK),
    FIELD(STICKY_TAP_SAT_MASK),
    FIELD(STICKY_XCORR_MASK),
    FIELD(STICKY_OUT_SAT_MASK),
    FIELD(STICKY_J_SAT_MASK),
    FIELD(STICKY_ALL_MASK),
    FIELD(ADAPT_ADAPT_H_MASK),
    FIELD(ADAPT_ADAPT_J_MASK),
    FIELD(ADAPT_PHASE_EN_MASK),
    FIELD(STEP_MU_H_SHIFT),
    FIELD(STEP_MU_H_MASK),
    FIELD(STEP_MU_J_SHIFT),
    FIELD(STEP_MU_J_MASK),
    FIELD(STEP_MU_P_SHIFT),
    FIELD(STEP_MU_P_MASK),
    FIELD(STEP_RING_SHIFT_SHIFT),
    FIELD(STEP_RING_SHIFT_MASK),
    FIELD(NTAPS_NTAPS_MASK),
    FIELD(PERIOD_UPDATE_PERIOD_MASK),
    FIELD(MONITOR_MON_BLOCK_MASK),
    FIELD(TAP_SEL_INDEX_SHIFT),
    FIELD(TAP_SEL_INDEX_MASK),
    FIELD(TAP_SEL_FILTER_SHIFT),
    FIELD(TAP_SEL_FILTER_MASK),
    FIELD(TAP_SEL_SET_MASK),
    FIELD(TAP_VALUE_MASK),
    FIELD(TAP_ONE),
    FIELD(J_VALUE_MASK),
    FIELD(J_ONE),
    FIELD(RING_R2_MASK),
    FIELD(RING_ENTRIES),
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
