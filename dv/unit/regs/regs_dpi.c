/* Register map of sw/aq_regs.h as seen by the register testbench */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../../sw/aq_regs.h"

/* Software written against the old cause name must see the same bit */
#if AQ_CAUSE_DRIVE_MASK != AQ_CAUSE_CHANNEL_MASK || AQ_CAUSE_DRIVE_SHIFT != AQ_CAUSE_CHANNEL_SHIFT
#error "AQ_CAUSE_DRIVE is not an alias of AQ_CAUSE_CHANNEL"
#endif

/* The simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Access kinds, mirrored in the testbench */
enum {
  ACCESS_RO = 0,
  ACCESS_RW = 1,
  ACCESS_W1C = 2,
  ACCESS_WO = 3,
  ACCESS_W1S = 4
};

struct reg_entry {
  const char *name;
  int index;
  uint32_t addr;
  uint32_t reset;
  int access;
  uint32_t mask;
  uint32_t test_value;
};

#define MAX_ENTRIES 1024

static struct reg_entry table[MAX_ENTRIES];
static int table_size;

static void add(const char *name, int index, uint32_t addr, uint32_t reset, int access,
                uint32_t mask, uint32_t test_value) {
  if (table_size >= MAX_ENTRIES) {
    fprintf(stderr, "regs_dpi: register table full\n");
    exit(1);
  }
  struct reg_entry *entry = &table[table_size++];
  entry->name = name;
  entry->index = index;
  entry->addr = addr;
  entry->reset = reset;
  entry->access = access;
  entry->mask = mask;
  entry->test_value = test_value;
}

static const char *const boundary_ab_names[3] = {"QCFG_BOUNDARY0_AB", "QCFG_BOUNDARY1_AB",
                                                 "QCFG_BOUNDARY2_AB"};
static const char *const boundary_c_names[3] = {"QCFG_BOUNDARY0_C", "QCFG_BOUNDARY1_C",
                                                "QCFG_BOUNDARY2_C"};

static const char *const ref_i_names[3] = {"QCFG_REF_GROUND_I", "QCFG_REF_EXCITED_I",
                                           "QCFG_REF_LEAKAGE_I"};
static const char *const ref_q_names[3] = {"QCFG_REF_GROUND_Q", "QCFG_REF_EXCITED_Q",
                                           "QCFG_REF_LEAKAGE_Q"};
static const char *const snap_i_names[3] = {"SNAP_GROUND_I", "SNAP_EXCITED_I", "SNAP_LEAKAGE_I"};
static const char *const snap_q_names[3] = {"SNAP_GROUND_Q", "SNAP_EXCITED_Q", "SNAP_LEAKAGE_Q"};
static const char *const snap_ab_names[3] = {"SNAP_B0_AB", "SNAP_B1_AB", "SNAP_B2_AB"};
static const char *const snap_c_names[3] = {"SNAP_B0_C", "SNAP_B1_C", "SNAP_B2_C"};
static const char *const trace_count_names[2] = {"TRACE_COUNT0", "TRACE_COUNT1"};
static const char *const trace_tainted_names[2] = {"TRACE_TAINTED0", "TRACE_TAINTED1"};
static const char *const trace_skipped_names[2] = {"TRACE_SKIPPED0", "TRACE_SKIPPED1"};
static const char *const trace_mismatch_names[2] = {"TRACE_MISMATCH0", "TRACE_MISMATCH1"};

/* Eight sources each, the most a mask may name */
static const uint32_t ff_mask_values[AQ_FF_TABLES] = {0xFFFF5A5Au, 0xFFFFA5A5u, 0xFFFF0FF0u,
                                                      0xFFFFFF00u};

/* Status inputs are held at zero while the reset values are read, except that the testbench's
   feedforward tables report open while they are disabled. The snapshot registers show the
   testbench's tracker, which holds zeros until the first snapshot and after every reset. */
int aq_reg_build(int feedlines, int per_feedline) {
  int qubits = feedlines * per_feedline;
  uint32_t rotation_mask = (feedlines >= 16) ? 0xFFFFFFFFu : ((1u << (2 * feedlines)) - 1u);
  uint32_t qubit_mask = (qubits >= 32) ? 0xFFFFFFFFu : ((1u << qubits) - 1u);

  table_size = 0;

  add("ID", 0, AQ_REG_ID, AQ_REG_ID_RESET, ACCESS_RO, 0, 0);
  add("VERSION", 0, AQ_REG_VERSION, AQ_REG_VERSION_RESET, ACCESS_RO, 0, 0);
  add("CONFIG", 0, AQ_REG_CONFIG, AQ_CONFIG_VALUE(feedlines, per_feedline), ACCESS_RO, 0, 0);
  add("SCRATCH", 0, AQ_REG_SCRATCH, AQ_REG_SCRATCH_RESET, ACCESS_RW, 0xFFFFFFFFu, 0xA5C30F96u);
  add("CMD", 0, AQ_REG_CMD, 0, ACCESS_WO, AQ_CMD_COUNTER_CLEAR_MASK | AQ_CMD_ERROR_CLEAR_MASK, 0);

  add("TB_SOURCE", 0, AQ_REG_TB_SOURCE, AQ_REG_TB_SOURCE_RESET, ACCESS_RW, AQ_TB_SOURCE_MASK,
      AQ_TB_SOURCE_PERIODIC);
  add("TB_PERIOD", 0, AQ_REG_TB_PERIOD, AQ_REG_TB_PERIOD_RESET, ACCESS_RW, 0xFFFFFFFFu,
      0x12345678u);
  add("TB_REPEAT", 0, AQ_REG_TB_REPEAT, AQ_REG_TB_REPEAT_RESET, ACCESS_RW, 0xFFFFFFFFu,
      0x87654321u);
  add("TB_CMD", 0, AQ_REG_TB_CMD, 0, ACCESS_WO,
      AQ_TB_CMD_START_MASK | AQ_TB_CMD_STOP_MASK | AQ_TB_CMD_SOFT_SHOT_MASK, 0);
  add("TB_STATUS", 0, AQ_REG_TB_STATUS, 0, ACCESS_RO, 0, 0);
  add("NOW_LO", 0, AQ_REG_NOW_LO, 0, ACCESS_RO, 0, 0);
  add("NOW_HI", 0, AQ_REG_NOW_HI, 0, ACCESS_RO, 0, 0);
  add("SHOT_NUMBER", 0, AQ_REG_SHOT_NUMBER, 0, ACCESS_RO, 0, 0);
  add("ROTATION", 0, AQ_REG_ROTATION, AQ_REG_ROTATION_RESET, ACCESS_RW, rotation_mask,
      0xFFFFFFFFu);

  add("STREAM_CTRL", 0, AQ_REG_STREAM_CTRL, AQ_REG_STREAM_CTRL_RESET, ACCESS_RW,
      AQ_STREAM_CTRL_ENABLE_MASK | AQ_STREAM_CTRL_FULL_MODE_MASK, AQ_STREAM_CTRL_FULL_MODE_MASK);
  add("RING_BASE_LO", 0, AQ_REG_RING_BASE_LO, AQ_REG_RING_BASE_LO_RESET, ACCESS_RW,
      AQ_RING_BASE_LO_MASK, 0xDEADBEEFu);
  add("RING_BASE_HI", 0, AQ_REG_RING_BASE_HI, AQ_REG_RING_BASE_HI_RESET, ACCESS_RW,
      AQ_RING_BASE_HI_MASK, 0xFFFFFF5Au);
  add("RING_SIZE", 0, AQ_REG_RING_SIZE, AQ_REG_RING_SIZE_RESET, ACCESS_RW, AQ_RING_SIZE_MASK,
      AQ_RING_SIZE_MAX);
  add("STREAM_HEAD", 0, AQ_REG_STREAM_HEAD, 0, ACCESS_RO, 0, 0);
  add("STREAM_TAIL", 0, AQ_REG_STREAM_TAIL, AQ_REG_STREAM_TAIL_RESET, ACCESS_RW, 0xFFFFFFFFu,
      0x0BADF00Du);
  add("STREAM_STATUS", 0, AQ_REG_STREAM_STATUS, 0, ACCESS_RO, 0, 0);
  add("DROP_COUNT", 0, AQ_REG_DROP_COUNT, AQ_REG_DROP_COUNT_RESET, ACCESS_RW, 0xFFFFFFFFu,
      0x00001234u);

  add("ERROR_CAUSE", 0, AQ_REG_ERROR_CAUSE, AQ_REG_ERROR_CAUSE_RESET, ACCESS_W1C,
      AQ_CAUSE_ALL_MASK, 0);
  add("ERROR_QUBIT", 0, AQ_REG_ERROR_QUBIT, AQ_REG_ERROR_QUBIT_RESET, ACCESS_RO, qubit_mask, 0);
  add("INT_STATUS", 0, AQ_REG_INT_STATUS, AQ_REG_INT_STATUS_RESET, ACCESS_W1C, AQ_INT_ALL_MASK,
      0);
  add("INT_ENABLE", 0, AQ_REG_INT_ENABLE, AQ_REG_INT_ENABLE_RESET, ACCESS_RW, AQ_INT_ALL_MASK,
      0xFFFFFFFFu);
  add("GROUP_HALTED", 0, AQ_REG_GROUP_HALTED, 0, ACCESS_RO, qubit_mask, 0);
  add("QUBIT_IDLE", 0, AQ_REG_QUBIT_IDLE, 0, ACCESS_RO, qubit_mask, 0);

  add("DEC_CTRL", 0, AQ_REG_DEC_CTRL, AQ_REG_DEC_CTRL_RESET, ACCESS_RW, AQ_DEC_CTRL_ENABLE_MASK,
      0xFFFFFFFFu);
  add("DEC_MASK", 0, AQ_REG_DEC_MASK, AQ_REG_DEC_MASK_RESET, ACCESS_RW,
      AQ_DEC_MASK_MASK & qubit_mask, 0xFFFFFFFFu);
  add("DEC_HERALD", 0, AQ_REG_DEC_HERALD, AQ_REG_DEC_HERALD_RESET, ACCESS_RW,
      AQ_DEC_HERALD_MASK & qubit_mask, 0xFFFFA5A5u);
  add("DEC_DROP_COUNT", 0, AQ_REG_DEC_DROP_COUNT, AQ_REG_DEC_DROP_COUNT_RESET, ACCESS_RW,
      0xFFFFFFFFu, 0x00005678u);
  add("DEC_SEQ", 0, AQ_REG_DEC_SEQ, AQ_REG_DEC_SEQ_RESET, ACCESS_RW, AQ_DEC_SEQ_MASK, 0xFFFFBEEFu);
  add("DEC_STATUS", 0, AQ_REG_DEC_STATUS, 0, ACCESS_RO,
      AQ_DEC_STATUS_WAITING_MASK | AQ_DEC_STATUS_HELD_MASK, 0);

  /* The test value leaves ARM clear, so writing the reset value back is not a disarm, and names
     the last qubit of the build and the largest N */
  add("TRACE_CTRL", 0, AQ_REG_TRACE_CTRL, AQ_REG_TRACE_CTRL_RESET, ACCESS_RW,
      AQ_TRACE_CTRL_ARM_MASK | AQ_TRACE_CTRL_TWO_BINS_MASK | AQ_TRACE_CTRL_QUBIT_MASK |
          AQ_TRACE_CTRL_SKIP_MASK | AQ_TRACE_CTRL_WINDOWS_MASK,
      0x8000FF0Eu | (AQ_TRACE_WINDOWS_MAX << AQ_TRACE_CTRL_WINDOWS_SHIFT) |
          ((uint32_t)(qubits - 1) << AQ_TRACE_CTRL_QUBIT_SHIFT));
  add("TRACE_STATUS", 0, AQ_REG_TRACE_STATUS, 0, ACCESS_RO,
      AQ_TRACE_STATUS_ARMED_MASK | AQ_TRACE_STATUS_BUSY_MASK | AQ_TRACE_STATUS_DONE_MASK, 0);
  for (int b = 0; b < (int)AQ_TRACE_BINS; b++) {
    add(trace_count_names[b], 0, AQ_REG_TRACE_COUNT(b), 0, ACCESS_RO,
        AQ_TRACE_COUNT_WINDOWS_MASK | AQ_TRACE_COUNT_LENGTH_MASK | AQ_TRACE_COUNT_INVALID_MASK, 0);
    add(trace_tainted_names[b], 0, AQ_REG_TRACE_TAINTED(b), 0, ACCESS_RO, AQ_TRACE_EVENT_MASK, 0);
    add(trace_skipped_names[b], 0, AQ_REG_TRACE_SKIPPED(b), 0, ACCESS_RO, AQ_TRACE_EVENT_MASK, 0);
    add(trace_mismatch_names[b], 0, AQ_REG_TRACE_MISMATCH(b), 0, ACCESS_RO, AQ_TRACE_EVENT_MASK,
        0);
  }

  for (int q = 0; q < qubits; q++) {
    add("QCFG_NCO_FREQ", q, AQ_QCFG(q, AQ_QCFG_NCO_FREQ), AQ_QCFG_RESET, ACCESS_RW, 0xFFFFFFFFu,
        0x13579BDFu + (uint32_t)q);
    add("QCFG_NCO_PHASE", q, AQ_QCFG(q, AQ_QCFG_NCO_PHASE), AQ_QCFG_RESET, ACCESS_RW,
        0xFFFFFFFFu, 0x2468ACE0u ^ (uint32_t)q);
    add("QCFG_SHIFT", q, AQ_QCFG(q, AQ_QCFG_SHIFT), AQ_QCFG_RESET, ACCESS_RW,
        AQ_SHIFT_INTEG_MASK | AQ_SHIFT_DISC_MASK, 0xFFFFFFFFu);
    add("QCFG_PULSE", q, AQ_QCFG(q, AQ_QCFG_PULSE), AQ_QCFG_RESET, ACCESS_RW,
        AQ_PULSE_PI_MASK | AQ_PULSE_IDENTITY_MASK | AQ_PULSE_LRU_MASK | AQ_PULSE_DEPLETION_MASK,
        0x96C3A55Au ^ ((uint32_t)q << 24));
    for (int k = 0; k < 3; k++) {
      add(boundary_ab_names[k], q, AQ_QCFG(q, AQ_QCFG_BOUNDARY_AB(k)), AQ_QCFG_RESET, ACCESS_RW,
          AQ_BOUNDARY_A_MASK | AQ_BOUNDARY_B_MASK, 0x80017FFEu + (uint32_t)k);
      add(boundary_c_names[k], q, AQ_QCFG(q, AQ_QCFG_BOUNDARY_C(k)), AQ_QCFG_RESET, ACCESS_RW,
          AQ_BOUNDARY_C_MASK, 0xFFFF8000u + (uint32_t)k);
    }
    add("QCFG_TIMING", q, AQ_QCFG(q, AQ_QCFG_TIMING), AQ_QCFG_RESET, ACCESS_RW,
        AQ_TIMING_PULSE_SLOT_MASK | AQ_TIMING_SETTLE_MASK, 0xCAFE0042u);
    add("QCFG_HERALD", q, AQ_QCFG(q, AQ_QCFG_HERALD), AQ_QCFG_RESET, ACCESS_RW,
        AQ_HERALD_LENGTH_MASK | AQ_HERALD_ENABLE_MASK, 0xFFFFFFFFu);
    add("QCFG_RETRY", q, AQ_QCFG(q, AQ_QCFG_RETRY), AQ_QCFG_RESET, ACCESS_RW,
        AQ_RETRY_LIMIT_MASK, 0xFFFFFFFFu);
    add("QCFG_GROUP", q, AQ_QCFG(q, AQ_QCFG_GROUP), AQ_QCFG_GROUP_RESET(q), ACCESS_RW,
        AQ_GROUP_ID_MASK, 0xFFFFFFF0u | (uint32_t)((q + 1) % qubits));
    add("QCFG_APPLY", q, AQ_QCFG(q, AQ_QCFG_APPLY), AQ_QCFG_RESET, ACCESS_W1S, AQ_APPLY_MASK, 0);
    add("QCFG_APPLIED_SHOT", q, AQ_QCFG(q, AQ_QCFG_APPLIED_SHOT), AQ_QCFG_RESET, ACCESS_RO, 0, 0);
    add("QCFG_FF_PULSE", q, AQ_QCFG(q, AQ_QCFG_FF_PULSE), AQ_QCFG_RESET, ACCESS_RW,
        AQ_FF_PULSE_FF1_MASK | AQ_FF_PULSE_FF2_MASK | AQ_FF_PULSE_FF3_MASK, 0xFF3CC3A5u ^ (uint32_t)q);
    add("QCFG_TRACK_CTRL", q, AQ_QCFG(q, AQ_QCFG_TRACK_CTRL), AQ_QCFG_RESET, ACCESS_RW,
        AQ_TRACK_CTRL_ENABLE_MASK | AQ_TRACK_CTRL_SHIFT_MASK | AQ_TRACK_CTRL_LENGTH_MASK,
        0xFD5A5A5Bu ^ ((uint32_t)q << 4));
    add("QCFG_TRACK_LIMIT_I", q, AQ_QCFG(q, AQ_QCFG_TRACK_LIMIT_I), AQ_QCFG_RESET, ACCESS_RW,
        0xFFFFFFFFu, 0x89ABCDEFu + (uint32_t)q);
    add("QCFG_TRACK_LIMIT_Q", q, AQ_QCFG(q, AQ_QCFG_TRACK_LIMIT_Q), AQ_QCFG_RESET, ACCESS_RW,
        0xFFFFFFFFu, 0x76543210u ^ (uint32_t)q);
    add("QCFG_TRACK_MARGIN01", q, AQ_QCFG(q, AQ_QCFG_TRACK_MARGIN01), AQ_QCFG_RESET, ACCESS_RW,
        AQ_TRACK_MARGIN_EVEN_MASK | AQ_TRACK_MARGIN_ODD_MASK, 0x8001FFFEu - (uint32_t)q);
    add("QCFG_TRACK_MARGIN2", q, AQ_QCFG(q, AQ_QCFG_TRACK_MARGIN2), AQ_QCFG_RESET, ACCESS_RW,
        AQ_TRACK_MARGIN_EVEN_MASK, 0xFFFF8001u + (uint32_t)q);
    for (int j = 0; j < 3; j++) {
      add(ref_i_names[j], q, AQ_QCFG(q, AQ_QCFG_REF_I(j)), AQ_QCFG_RESET, ACCESS_RW, 0xFFFFFFFFu,
          0xC0000001u + 0x01010101u * (uint32_t)j + ((uint32_t)q << 8));
      add(ref_q_names[j], q, AQ_QCFG(q, AQ_QCFG_REF_Q(j)), AQ_QCFG_RESET, ACCESS_RW, 0xFFFFFFFFu,
          0x3FFFFFFEu - 0x01010101u * (uint32_t)j - ((uint32_t)q << 16));
    }
    add("QCFG_DEPLETION", q, AQ_QCFG(q, AQ_QCFG_DEPLETION), AQ_QCFG_RESET, ACCESS_RW,
        AQ_DEPLETION_DELAY_MASK, 0xA5A5A5C3u ^ (uint32_t)q);
    add("QCFG_SHELVE", q, AQ_QCFG(q, AQ_QCFG_SHELVE), AQ_QCFG_SHELVE_RESET, ACCESS_RW,
        AQ_SHELVE_PULSE_MASK | AQ_SHELVE_PI_MASK | AQ_SHELVE_LEAD_MASK | AQ_SHELVE_MAP_MASK,
        0x4BE1963Cu ^ (uint32_t)q);

    add("COUNTER_ATTEMPTS", q, AQ_COUNTER(q, AQ_COUNTER_ATTEMPTS), AQ_COUNTER_RESET, ACCESS_RW,
        0xFFFFFFFFu, 0x00000100u + (uint32_t)q);
    add("COUNTER_HERALD_FAIL", q, AQ_COUNTER(q, AQ_COUNTER_HERALD_FAIL), AQ_COUNTER_RESET,
        ACCESS_RW, 0xFFFFFFFFu, 0x00000200u + (uint32_t)q);
    add("COUNTER_LEAKAGE", q, AQ_COUNTER(q, AQ_COUNTER_LEAKAGE), AQ_COUNTER_RESET, ACCESS_RW,
        0xFFFFFFFFu, 0x00000300u + (uint32_t)q);
    add("COUNTER_DISCARD", q, AQ_COUNTER(q, AQ_COUNTER_DISCARD), AQ_COUNTER_RESET, ACCESS_RW,
        0xFFFFFFFFu, 0x00000400u + (uint32_t)q);
    add("COUNTER_LRU", q, AQ_COUNTER(q, AQ_COUNTER_LRU), AQ_COUNTER_RESET, ACCESS_RW, 0xFFFFFFFFu,
        0x00000500u + (uint32_t)q);

    add("QSTATUS_ERROR", q, AQ_QSTATUS(q, AQ_QSTATUS_ERROR), AQ_QSTATUS_ERROR_RESET, ACCESS_W1C,
        AQ_CAUSE_ALL_MASK, 0);
    add("QSTATUS_LANE", q, AQ_QSTATUS(q, AQ_QSTATUS_LANE), 0, ACCESS_RO, 0, 0);
    add("QSTATUS_TRACK", q, AQ_QSTATUS(q, AQ_QSTATUS_TRACK), 0, ACCESS_RO, 0, 0);

    add("GROUP_CMD", q, AQ_GROUP(q, AQ_GROUP_CMD), 0, ACCESS_WO,
        AQ_GROUP_CMD_RUN_MASK | AQ_GROUP_CMD_STOP_MASK | AQ_GROUP_CMD_RESTART_MASK, 0);
    add("GROUP_STATUS", q, AQ_GROUP(q, AQ_GROUP_STATUS), 0, ACCESS_RO, 0, 0);
    add("GROUP_WATCHDOG", q, AQ_GROUP(q, AQ_GROUP_WATCHDOG), AQ_GROUP_WATCHDOG_RESET, ACCESS_RW,
        AQ_GROUP_WATCHDOG_MASK, 0xFFFFFFFFu - (uint32_t)q);
  }

  /* Every build has all the tables */
  for (int t = 0; t < (int)AQ_FF_TABLES; t++) {
    add("FF_CTRL", t, AQ_FF(t, AQ_FF_CTRL), AQ_FF_CTRL_RESET, ACCESS_RW, AQ_FF_CTRL_ENABLE_MASK,
        0xFFFFFFFFu);
    add("FF_MASK", t, AQ_FF(t, AQ_FF_MASK), AQ_FF_MASK_RESET, ACCESS_RW, AQ_FF_MASK_SOURCES_MASK,
        ff_mask_values[t]);
    add("FF_STATES", t, AQ_FF(t, AQ_FF_STATES), AQ_FF_STATES_RESET, ACCESS_RW,
        AQ_FF_STATES_SET_MASK, 0xFFFFFFF0u | (uint32_t)(0x5u << (t % 2)));
    add("FF_STATUS", t, AQ_FF(t, AQ_FF_STATUS), AQ_FF_STATUS_OPEN_MASK, ACCESS_RO, 0, 0);
  }

  /* The snapshot's qubit reads back as written, through the testbench's tracker */
  add("TRACK_SNAP", 0, AQ_TRACK(AQ_TRACK_SNAP), AQ_TRACK_SNAP_RESET, ACCESS_RW,
      AQ_TRACK_SNAP_QUBIT_MASK, 0xFFFFFFF0u | (uint32_t)(qubits - 1));
  add("SNAP_STATUS", 0, AQ_TRACK(AQ_SNAP_STATUS), AQ_SNAP_RESET, ACCESS_RO, 0, 0);
  add("SNAP_TIME", 0, AQ_TRACK(AQ_SNAP_TIME), AQ_SNAP_RESET, ACCESS_RO, 0, 0);
  for (int j = 0; j < 3; j++) {
    add(snap_i_names[j], 0, AQ_TRACK(AQ_SNAP_CENTROID_I(j)), AQ_SNAP_RESET, ACCESS_RO, 0, 0);
    add(snap_q_names[j], 0, AQ_TRACK(AQ_SNAP_CENTROID_Q(j)), AQ_SNAP_RESET, ACCESS_RO, 0, 0);
  }
  for (int k = 0; k < 3; k++) {
    add(snap_ab_names[k], 0, AQ_TRACK(AQ_SNAP_BOUNDARY_AB(k)), AQ_SNAP_RESET, ACCESS_RO, 0, 0);
    add(snap_c_names[k], 0, AQ_TRACK(AQ_SNAP_BOUNDARY_C(k)), AQ_SNAP_RESET, ACCESS_RO, 0, 0);
  }
  return table_size;
}

int aq_reg_addr(int i) { return (i < table_size) ? (int)table[i].addr : -1; }
int aq_reg_reset(int i) { return (i < table_size) ? (int)table[i].reset : 0; }
int aq_reg_access(int i) { return (i < table_size) ? table[i].access : -1; }
int aq_reg_mask(int i) { return (i < table_size) ? (int)table[i].mask : 0; }
int aq_reg_test_value(int i) { return (i < table_size) ? (int)table[i].test_value : 0; }
int aq_reg_index(int i) { return (i < table_size) ? table[i].index : -1; }
const char *aq_reg_name(int i) { return (i < table_size) ? table[i].name : "?"; }

/* Address of register NAME of qubit or group INDEX. A name the table lacks is a testbench bug,
   so we stop the run with an error status rather than hand back an address. */
int aq_addr(const char *name, int index) {
  for (int i = 0; i < table_size; i++) {
    if (table[i].index == index && strcmp(table[i].name, name) == 0) {
      return (int)table[i].addr;
    }
  }
  fprintf(stderr, "regs_dpi: no register %s[%d]\n", name, index);
  exit(1);
}

int aq_instr_lo(int q, int i) { return (int)AQ_INSTR_LO(q, i); }
int aq_instr_hi(int q, int i) { return (int)AQ_INSTR_HI(q, i); }
int aq_kernel(int q, int i) { return (int)AQ_KERNEL(q, i); }
int aq_ff_entry(int t, int e) { return (int)AQ_FF_ENTRY(t, e); }
int aq_trace_i(int b, int n) { return (int)AQ_TRACE_I(b, n); }
int aq_trace_q(int b, int n) { return (int)AQ_TRACE_Q(b, n); }

struct named_const {
  const char *name;
  uint32_t value;
};

static const struct named_const constants[] = {
    {"RESP_OKAY", AQ_RESP_OKAY},
    {"RESP_SLVERR", AQ_RESP_SLVERR},
    {"RESP_DECERR", AQ_RESP_DECERR},
    {"CMD_COUNTER_CLEAR", AQ_CMD_COUNTER_CLEAR_MASK},
    {"CMD_ERROR_CLEAR", AQ_CMD_ERROR_CLEAR_MASK},
    {"TB_CMD_START", AQ_TB_CMD_START_MASK},
    {"TB_CMD_STOP", AQ_TB_CMD_STOP_MASK},
    {"TB_CMD_SOFT_SHOT", AQ_TB_CMD_SOFT_SHOT_MASK},
    {"TB_STATUS_RUNNING", AQ_TB_STATUS_RUNNING_MASK},
    {"TB_STATUS_DONE", AQ_TB_STATUS_DONE_MASK},
    {"STREAM_ENABLE", AQ_STREAM_CTRL_ENABLE_MASK},
    {"STREAM_FULL_MODE", AQ_STREAM_CTRL_FULL_MODE_MASK},
    {"STREAM_STATUS_ERROR", AQ_STREAM_STATUS_ERROR_MASK},
    {"STREAM_STATUS_BUSY", AQ_STREAM_STATUS_BUSY_MASK},
    {"STREAM_STATUS_TAIL_ERROR", AQ_STREAM_STATUS_TAIL_ERROR_MASK},
    {"DEC_CTRL_ENABLE", AQ_DEC_CTRL_ENABLE_MASK},
    {"DEC_STATUS_WAITING", AQ_DEC_STATUS_WAITING_MASK},
    {"DEC_STATUS_HELD", AQ_DEC_STATUS_HELD_MASK},
    {"RING_SIZE_MIN", AQ_RING_SIZE_MIN},
    {"RING_SIZE_MAX", AQ_RING_SIZE_MAX},
    {"CAUSE_ADC", AQ_CAUSE_ADC_MASK},
    {"CAUSE_TIMEOUT", AQ_CAUSE_TIMEOUT_MASK},
    {"CAUSE_STATE", AQ_CAUSE_STATE_MASK},
    {"CAUSE_CHANNEL", AQ_CAUSE_CHANNEL_MASK},
    {"CAUSE_LATE", AQ_CAUSE_LATE_MASK},
    {"CAUSE_HALT", AQ_CAUSE_HALT_MASK},
    {"CAUSE_EXHAUSTED", AQ_CAUSE_EXHAUSTED_MASK},
    {"CAUSE_OVERFLOW", AQ_CAUSE_OVERFLOW_MASK},
    {"CAUSE_TRACK", AQ_CAUSE_TRACK_MASK},
    {"INT_ERROR", AQ_INT_ERROR_MASK},
    {"INT_GROUP_HALT", AQ_INT_GROUP_HALT_MASK},
    {"INT_STREAM_ERROR", AQ_INT_STREAM_ERROR_MASK},
    {"INT_TIMEBASE_DONE", AQ_INT_TIMEBASE_DONE_MASK},
    {"INT_TRACE_DONE", AQ_INT_TRACE_DONE_MASK},
    {"TRACE_CTRL_RESET", AQ_REG_TRACE_CTRL_RESET},
    {"TRACE_CTRL_ARM", AQ_TRACE_CTRL_ARM_MASK},
    {"TRACE_CTRL_TWO_BINS", AQ_TRACE_CTRL_TWO_BINS_MASK},
    {"TRACE_CTRL_QUBIT_SHIFT", AQ_TRACE_CTRL_QUBIT_SHIFT},
    {"TRACE_CTRL_SKIP_SHIFT", AQ_TRACE_CTRL_SKIP_SHIFT},
    {"TRACE_CTRL_WINDOWS_SHIFT", AQ_TRACE_CTRL_WINDOWS_SHIFT},
    {"TRACE_WINDOWS_MAX", AQ_TRACE_WINDOWS_MAX},
    {"TRACE_STATUS_ARMED", AQ_TRACE_STATUS_ARMED_MASK},
    {"TRACE_STATUS_BUSY", AQ_TRACE_STATUS_BUSY_MASK},
    {"TRACE_STATUS_DONE", AQ_TRACE_STATUS_DONE_MASK},
    {"TRACE_COUNT_LENGTH_SHIFT", AQ_TRACE_COUNT_LENGTH_SHIFT},
    {"TRACE_COUNT_INVALID_SHIFT", AQ_TRACE_COUNT_INVALID_SHIFT},
    {"TRACE_ENTRIES", AQ_TRACE_ENTRIES},
    {"SHIFT_INTEG_SHIFT", AQ_SHIFT_INTEG_SHIFT},
    {"SHIFT_DISC_SHIFT", AQ_SHIFT_DISC_SHIFT},
    {"PULSE_PI_SHIFT", AQ_PULSE_PI_SHIFT},
    {"PULSE_IDENTITY_SHIFT", AQ_PULSE_IDENTITY_SHIFT},
    {"PULSE_LRU_SHIFT", AQ_PULSE_LRU_SHIFT},
    {"PULSE_DEPLETION_SHIFT", AQ_PULSE_DEPLETION_SHIFT},
    {"PULSE_DEPLETION_MASK", AQ_PULSE_DEPLETION_MASK},
    {"DEPLETION_DELAY_SHIFT", AQ_DEPLETION_DELAY_SHIFT},
    {"DEPLETION_DELAY_MASK", AQ_DEPLETION_DELAY_MASK},
    {"SHELVE_PULSE_SHIFT", AQ_SHELVE_PULSE_SHIFT},
    {"SHELVE_PULSE_MASK", AQ_SHELVE_PULSE_MASK},
    {"SHELVE_PI_SHIFT", AQ_SHELVE_PI_SHIFT},
    {"SHELVE_PI_MASK", AQ_SHELVE_PI_MASK},
    {"SHELVE_LEAD_SHIFT", AQ_SHELVE_LEAD_SHIFT},
    {"SHELVE_LEAD_MASK", AQ_SHELVE_LEAD_MASK},
    {"SHELVE_MAP_SHIFT", AQ_SHELVE_MAP_SHIFT},
    {"SHELVE_MAP_MASK", AQ_SHELVE_MAP_MASK},
    {"SHELVE_MAP_ENTRY_SHIFT_0", AQ_SHELVE_MAP_ENTRY_SHIFT(0)},
    {"SHELVE_MAP_ENTRY_SHIFT_1", AQ_SHELVE_MAP_ENTRY_SHIFT(1)},
    {"SHELVE_MAP_ENTRY_SHIFT_2", AQ_SHELVE_MAP_ENTRY_SHIFT(2)},
    {"SHELVE_MAP_ENTRY_SHIFT_3", AQ_SHELVE_MAP_ENTRY_SHIFT(3)},
    {"SHELVE_MAP_ENTRY_MASK_3", AQ_SHELVE_MAP_ENTRY_MASK(3)},
    {"SHELVE_LEAD_MIN", AQ_SHELVE_LEAD_MIN},
    {"SHELVE_RESET", AQ_QCFG_SHELVE_RESET},
    {"COUNTER_STRIDE", AQ_COUNTER_STRIDE},
    {"BOUNDARY_A_SHIFT", AQ_BOUNDARY_A_SHIFT},
    {"BOUNDARY_B_SHIFT", AQ_BOUNDARY_B_SHIFT},
    {"BOUNDARY_C_SHIFT", AQ_BOUNDARY_C_SHIFT},
    {"TIMING_PULSE_SLOT_SHIFT", AQ_TIMING_PULSE_SLOT_SHIFT},
    {"TIMING_SETTLE_SHIFT", AQ_TIMING_SETTLE_SHIFT},
    {"HERALD_LENGTH_SHIFT", AQ_HERALD_LENGTH_SHIFT},
    {"HERALD_ENABLE_SHIFT", AQ_HERALD_ENABLE_SHIFT},
    {"RETRY_LIMIT_SHIFT", AQ_RETRY_LIMIT_SHIFT},
    {"GROUP_ID_SHIFT", AQ_GROUP_ID_SHIFT},
    {"APPLY", AQ_APPLY_MASK},
    {"GROUP_CMD_RUN", AQ_GROUP_CMD_RUN_MASK},
    {"GROUP_CMD_STOP", AQ_GROUP_CMD_STOP_MASK},
    {"GROUP_CMD_RESTART", AQ_GROUP_CMD_RESTART_MASK},
    {"GROUP_STATUS_HALTED_SHIFT", AQ_GROUP_STATUS_HALTED_SHIFT},
    {"GROUP_STATUS_CAUSE_SHIFT", AQ_GROUP_STATUS_CAUSE_SHIFT},
    {"GROUP_STATUS_LANE_SHIFT", AQ_GROUP_STATUS_LANE_SHIFT},
    {"GROUP_STATUS_PC_SHIFT", AQ_GROUP_STATUS_PC_SHIFT},
    {"LANE_RUNNING_SHIFT", AQ_LANE_RUNNING_SHIFT},
    {"LANE_HALTED_SHIFT", AQ_LANE_HALTED_SHIFT},
    {"LANE_IDLE_SHIFT", AQ_LANE_IDLE_SHIFT},
    {"LANE_PC_SHIFT", AQ_LANE_PC_SHIFT},
    {"KERNEL_Q_SHIFT", AQ_KERNEL_Q_SHIFT},
    {"INSTR_HI_MASK", AQ_INSTR_HI_MASK},
    {"COUNTER_MAX", AQ_COUNTER_MAX},
    {"QCFG_STRIDE", AQ_QCFG_STRIDE},
    {"FF_PULSE_FF1_SHIFT", AQ_FF_PULSE_FF1_SHIFT},
    {"FF_PULSE_FF2_SHIFT", AQ_FF_PULSE_FF2_SHIFT},
    {"FF_PULSE_FF3_SHIFT", AQ_FF_PULSE_FF3_SHIFT},
    {"FF_TABLES", AQ_FF_TABLES},
    {"FF_MAX_SOURCES", AQ_FF_MAX_SOURCES},
    {"FF_CTRL_ENABLE", AQ_FF_CTRL_ENABLE_MASK},
    {"FF_MASK_SOURCES_MASK", AQ_FF_MASK_SOURCES_MASK},
    {"FF_STATES_SET_MASK", AQ_FF_STATES_SET_MASK},
    {"FF_STATUS_OPEN", AQ_FF_STATUS_OPEN_MASK},
    {"FF_ENTRY_DEPTH", AQ_FF_ENTRY_DEPTH},
    {"STATE_EXCITED", AQ_STATE_EXCITED},
    {"STATE_GROUND", AQ_STATE_GROUND},
    {"TRACK_CTRL_ENABLE_SHIFT", AQ_TRACK_CTRL_ENABLE_SHIFT},
    {"TRACK_CTRL_SHIFT_SHIFT", AQ_TRACK_CTRL_SHIFT_SHIFT},
    {"TRACK_CTRL_LENGTH_SHIFT", AQ_TRACK_CTRL_LENGTH_SHIFT},
    {"TRACK_MARGIN_EVEN_SHIFT", AQ_TRACK_MARGIN_EVEN_SHIFT},
    {"TRACK_MARGIN_ODD_SHIFT", AQ_TRACK_MARGIN_ODD_SHIFT},
    {"TRACK_RUNNING_SHIFT", AQ_TRACK_RUNNING_SHIFT},
    {"TRACK_ALARM_SHIFT", AQ_TRACK_ALARM_SHIFT},
    {"TRACK_DRIFT_I_SHIFT", AQ_TRACK_DRIFT_I_SHIFT},
    {"TRACK_DRIFT_Q_SHIFT", AQ_TRACK_DRIFT_Q_SHIFT},
    {"TRACK_SATURATE_SHIFT", AQ_TRACK_SATURATE_SHIFT},
    {"TRACK_EPOCH_SHIFT", AQ_TRACK_EPOCH_SHIFT},
    {"TRACK_GENERATION_SHIFT", AQ_TRACK_GENERATION_SHIFT},
    {"TRACK_SNAP_QUBIT_MASK", AQ_TRACK_SNAP_QUBIT_MASK},
    {"STATE_LEAKAGE", AQ_STATE_LEAKAGE},
};

/* Named constant of the header, stopping the run on an unknown name */
int aq_const(const char *name) {
  for (size_t i = 0; i < sizeof(constants) / sizeof(constants[0]); i++) {
    if (strcmp(constants[i].name, name) == 0) {
      return (int)constants[i].value;
    }
  }
  fprintf(stderr, "regs_dpi: no constant %s\n", name);
  exit(1);
}

#ifdef __cplusplus
}
#endif
