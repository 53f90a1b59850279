/* C side of the aq_qcu testbench: register map lookups and the host memory */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "../../sw/aq_regs.h"

/* Trace averaging registers by the register map of the specification. Where the header carries
   them it must agree, so a wrong header address fails the build here. */
#define TB_TRACE_CTRL 0x100u
#define TB_TRACE_STATUS 0x104u
#define TB_TRACE_BIN(b, offset) (0x110u + 0x10u * (unsigned)(b) + (offset))
#define TB_TRACE_WINDOW(b, n, word) (0x38000u + 0x2000u * (unsigned)(b) + 8u * (unsigned)(n) + 4u * (word))
#if defined(AQ_REG_TRACE_CTRL) && AQ_REG_TRACE_CTRL != TB_TRACE_CTRL
#error "the register header places TRACE_CTRL elsewhere than the specification"
#endif
#if defined(AQ_REG_TRACE_STATUS) && AQ_REG_TRACE_STATUS != TB_TRACE_STATUS
#error "the register header places TRACE_STATUS elsewhere than the specification"
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* Register addresses by name */

typedef struct {
  const char *name;
  int kind;
  unsigned offset;
} reg_entry_t;

enum { GLOBAL, QCFG, QCFG_BOUNDARY_AB, QCFG_BOUNDARY_C, QCFG_REF_I, QCFG_REF_Q, GROUP, COUNTER,
       QSTATUS, INSTR_LO, INSTR_HI, KERNEL, FF, FF_ENTRY, TRACK, SNAP_CENTROID_I, SNAP_CENTROID_Q,
       SNAP_BOUNDARY_AB, SNAP_BOUNDARY_C, TRACE_BIN, TRACE_I, TRACE_Q };

static const reg_entry_t reg_table[] = {
    {"REG_ID", GLOBAL, AQ_REG_ID},
    {"REG_VERSION", GLOBAL, AQ_REG_VERSION},
    {"REG_CONFIG", GLOBAL, AQ_REG_CONFIG},
    {"REG_SCRATCH", GLOBAL, AQ_REG_SCRATCH},
    {"REG_CMD", GLOBAL, AQ_REG_CMD},
    {"REG_TB_SOURCE", GLOBAL, AQ_REG_TB_SOURCE},
    {"REG_TB_PERIOD", GLOBAL, AQ_REG_TB_PERIOD},
    {"REG_TB_REPEAT", GLOBAL, AQ_REG_TB_REPEAT},
    {"REG_TB_CMD", GLOBAL, AQ_REG_TB_CMD},
    {"REG_TB_STATUS", GLOBAL, AQ_REG_TB_STATUS},
    {"REG_NOW_LO", GLOBAL, AQ_REG_NOW_LO},
    {"REG_NOW_HI", GLOBAL, AQ_REG_NOW_HI},
    {"REG_SHOT_NUMBER", GLOBAL, AQ_REG_SHOT_NUMBER},
    {"REG_ROTATION", GLOBAL, AQ_REG_ROTATION},
    {"REG_STREAM_CTRL", GLOBAL, AQ_REG_STREAM_CTRL},
    {"REG_RING_BASE_LO", GLOBAL, AQ_REG_RING_BASE_LO},
    {"REG_RING_BASE_HI", GLOBAL, AQ_REG_RING_BASE_HI},
    {"REG_RING_SIZE", GLOBAL, AQ_REG_RING_SIZE},
    {"REG_STREAM_HEAD", GLOBAL, AQ_REG_STREAM_HEAD},
    {"REG_STREAM_TAIL", GLOBAL, AQ_REG_STREAM_TAIL},
    {"REG_STREAM_STATUS", GLOBAL, AQ_REG_STREAM_STATUS},
    {"REG_DROP_COUNT", GLOBAL, AQ_REG_DROP_COUNT},
    {"REG_ERROR_CAUSE", GLOBAL, AQ_REG_ERROR_CAUSE},
    {"REG_ERROR_QUBIT", GLOBAL, AQ_REG_ERROR_QUBIT},
    {"REG_INT_STATUS", GLOBAL, AQ_REG_INT_STATUS},
    {"REG_INT_ENABLE", GLOBAL, AQ_REG_INT_ENABLE},
    {"REG_GROUP_HALTED", GLOBAL, AQ_REG_GROUP_HALTED},
    {"REG_QUBIT_IDLE", GLOBAL, AQ_REG_QUBIT_IDLE},
    {"DEC_CTRL", GLOBAL, AQ_REG_DEC_CTRL},
    {"DEC_MASK", GLOBAL, AQ_REG_DEC_MASK},
    {"DEC_HERALD", GLOBAL, AQ_REG_DEC_HERALD},
    {"DEC_DROP_COUNT", GLOBAL, AQ_REG_DEC_DROP_COUNT},
    {"DEC_SEQ", GLOBAL, AQ_REG_DEC_SEQ},
    {"DEC_STATUS", GLOBAL, AQ_REG_DEC_STATUS},
    {"QCFG_NCO_FREQ", QCFG, AQ_QCFG_NCO_FREQ},
    {"QCFG_NCO_PHASE", QCFG, AQ_QCFG_NCO_PHASE},
    {"QCFG_SHIFT", QCFG, AQ_QCFG_SHIFT},
    {"QCFG_PULSE", QCFG, AQ_QCFG_PULSE},
    {"QCFG_BOUNDARY_AB", QCFG_BOUNDARY_AB, 0},
    {"QCFG_BOUNDARY_C", QCFG_BOUNDARY_C, 0},
    {"QCFG_TIMING", QCFG, AQ_QCFG_TIMING},
    {"QCFG_HERALD", QCFG, AQ_QCFG_HERALD},
    {"QCFG_RETRY", QCFG, AQ_QCFG_RETRY},
    {"QCFG_GROUP", QCFG, AQ_QCFG_GROUP},
    {"QCFG_APPLY", QCFG, AQ_QCFG_APPLY},
    {"QCFG_APPLIED_SHOT", QCFG, AQ_QCFG_APPLIED_SHOT},
    {"QCFG_FF_PULSE", QCFG, AQ_QCFG_FF_PULSE},
    {"QCFG_TRACK_CTRL", QCFG, AQ_QCFG_TRACK_CTRL},
    {"QCFG_TRACK_LIMIT_I", QCFG, AQ_QCFG_TRACK_LIMIT_I},
    {"QCFG_TRACK_LIMIT_Q", QCFG, AQ_QCFG_TRACK_LIMIT_Q},
    {"QCFG_TRACK_MARGIN01", QCFG, AQ_QCFG_TRACK_MARGIN01},
    {"QCFG_TRACK_MARGIN2", QCFG, AQ_QCFG_TRACK_MARGIN2},
    {"QCFG_REF_I", QCFG_REF_I, 0},
    {"QCFG_REF_Q", QCFG_REF_Q, 0},
    {"QCFG_DEPLETION", QCFG, AQ_QCFG_DEPLETION},
    {"QCFG_SHELVE", QCFG, AQ_QCFG_SHELVE},
    {"GROUP_CMD", GROUP, AQ_GROUP_CMD},
    {"GROUP_STATUS", GROUP, AQ_GROUP_STATUS},
    {"GROUP_WATCHDOG", GROUP, AQ_GROUP_WATCHDOG},
    {"COUNTER_ATTEMPTS", COUNTER, AQ_COUNTER_ATTEMPTS},
    {"COUNTER_HERALD_FAIL", COUNTER, AQ_COUNTER_HERALD_FAIL},
    {"COUNTER_LEAKAGE", COUNTER, AQ_COUNTER_LEAKAGE},
    {"COUNTER_DISCARD", COUNTER, AQ_COUNTER_DISCARD},
    {"COUNTER_LRU", COUNTER, AQ_COUNTER_LRU},
    {"QSTATUS_ERROR", QSTATUS, AQ_QSTATUS_ERROR},
    {"QSTATUS_LANE", QSTATUS, AQ_QSTATUS_LANE},
    {"QSTATUS_TRACK", QSTATUS, AQ_QSTATUS_TRACK},
    {"TRACK_SNAP", TRACK, AQ_TRACK_SNAP},
    {"SNAP_STATUS", TRACK, AQ_SNAP_STATUS},
    {"SNAP_TIME", TRACK, AQ_SNAP_TIME},
    {"SNAP_CENTROID_I", SNAP_CENTROID_I, 0},
    {"SNAP_CENTROID_Q", SNAP_CENTROID_Q, 0},
    {"SNAP_BOUNDARY_AB", SNAP_BOUNDARY_AB, 0},
    {"SNAP_BOUNDARY_C", SNAP_BOUNDARY_C, 0},
    {"INSTR_LO", INSTR_LO, 0},
    {"INSTR_HI", INSTR_HI, 0},
    {"KERNEL", KERNEL, 0},
    {"FF_CTRL", FF, AQ_FF_CTRL},
    {"FF_MASK", FF, AQ_FF_MASK},
    {"FF_STATES", FF, AQ_FF_STATES},
    {"FF_STATUS", FF, AQ_FF_STATUS},
    {"FF_ENTRY", FF_ENTRY, 0},
    {"TRACE_CTRL", GLOBAL, TB_TRACE_CTRL},
    {"TRACE_STATUS", GLOBAL, TB_TRACE_STATUS},
    {"TRACE_COUNT", TRACE_BIN, 0x0},
    {"TRACE_TAINTED", TRACE_BIN, 0x4},
    {"TRACE_SKIPPED", TRACE_BIN, 0x8},
    {"TRACE_MISMATCH", TRACE_BIN, 0xC},
    {"TRACE_I", TRACE_I, 0},
    {"TRACE_Q", TRACE_Q, 0},
};

/* Returns the byte address of a register, or -1 for an unknown name */
long long tb_reg_addr(const char *name, int index, int element) {
  for (size_t n = 0; n < sizeof(reg_table) / sizeof(reg_table[0]); n++) {
    const reg_entry_t *entry = &reg_table[n];
    if (strcmp(entry->name, name) != 0) continue;
    switch (entry->kind) {
      case GLOBAL: return AQ_GLOBAL_BASE + entry->offset;
      case QCFG: return AQ_QCFG(index, entry->offset);
      case QCFG_BOUNDARY_AB: return AQ_QCFG(index, AQ_QCFG_BOUNDARY_AB(element));
      case QCFG_BOUNDARY_C: return AQ_QCFG(index, AQ_QCFG_BOUNDARY_C(element));
      case QCFG_REF_I: return AQ_QCFG(index, AQ_QCFG_REF_I(element));
      case QCFG_REF_Q: return AQ_QCFG(index, AQ_QCFG_REF_Q(element));
      case GROUP: return AQ_GROUP(index, entry->offset);
      case COUNTER: return AQ_COUNTER(index, entry->offset);
      case QSTATUS: return AQ_QSTATUS(index, entry->offset);
      case INSTR_LO: return AQ_INSTR_LO(index, element);
      case INSTR_HI: return AQ_INSTR_HI(index, element);
      case KERNEL: return AQ_KERNEL(index, element);
      case FF: return AQ_FF(index, entry->offset);
      case FF_ENTRY: return AQ_FF_ENTRY(index, element);
      case TRACK: return AQ_TRACK(entry->offset);
      case SNAP_CENTROID_I: return AQ_TRACK(AQ_SNAP_CENTROID_I(element));
      case SNAP_CENTROID_Q: return AQ_TRACK(AQ_SNAP_CENTROID_Q(element));
      case SNAP_BOUNDARY_AB: return AQ_TRACK(AQ_SNAP_BOUNDARY_AB(element));
      case SNAP_BOUNDARY_C: return AQ_TRACK(AQ_SNAP_BOUNDARY_C(element));
      case TRACE_BIN: return AQ_GLOBAL_BASE + TB_TRACE_BIN(index, entry->offset);
      case TRACE_I: return TB_TRACE_WINDOW(index, element, 0);
      case TRACE_Q: return TB_TRACE_WINDOW(index, element, 1);
      default: return -1;
    }
  }
  return -1;
}

/* Reset value of a qubit's SHELVE register */
int tb_shelve_reset(void) { return (int)AQ_QCFG_SHELVE_RESET; }

/* Host memory, sparse, in 16-byte lines */

typedef struct {
  uint64_t line;
  uint32_t word[4];
  int used;
} mem_line_t;

static mem_line_t *mem_table;
static size_t mem_slots;
static size_t mem_count;

static size_t mem_hash(uint64_t line) { return (size_t)((line * 0x9E3779B97F4A7C15ull) >> 20); }

static mem_line_t *mem_find(uint64_t line, int create) {
  if (create && 2 * (mem_count + 1) > mem_slots) {
    mem_line_t *old = mem_table;
    size_t old_slots = mem_slots;
    mem_slots = mem_slots ? 2 * mem_slots : 4096;
    mem_table = (mem_line_t *)calloc(mem_slots, sizeof(mem_line_t));
    mem_count = 0;
    for (size_t n = 0; n < old_slots; n++) {
      if (!old[n].used) continue;
      mem_line_t *moved = mem_find(old[n].line, 1);
      memcpy(moved->word, old[n].word, sizeof(moved->word));
    }
    free(old);
  }
  if (!mem_slots) return NULL;
  for (size_t slot = mem_hash(line) & (mem_slots - 1);; slot = (slot + 1) & (mem_slots - 1)) {
    mem_line_t *entry = &mem_table[slot];
    if (entry->used && entry->line == line) return entry;
    if (!entry->used) {
      if (!create) return NULL;
      entry->used = 1;
      entry->line = line;
      memset(entry->word, 0, sizeof(entry->word));
      mem_count++;
      return entry;
    }
  }
}

void tb_mem_clear(void) {
  free(mem_table);
  mem_table = NULL;
  mem_slots = 0;
  mem_count = 0;
}

void tb_mem_write(long long addr, const svBitVecVal *data) {
  mem_line_t *entry = mem_find((uint64_t)addr >> 4, 1);
  for (int n = 0; n < 4; n++) entry->word[n] = data[n];
}

/* Returns 0 where nothing was ever written, and then reads zeros */
int tb_mem_read(long long addr, svBitVecVal *data) {
  mem_line_t *entry = mem_find((uint64_t)addr >> 4, 0);
  for (int n = 0; n < 4; n++) data[n] = entry ? entry->word[n] : 0;
  return entry != NULL;
}

#ifdef __cplusplus
}
#endif
