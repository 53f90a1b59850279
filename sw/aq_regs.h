/* Autun-QCU host register map: byte addresses on the AXI4-Lite slave, fields and reset values */

#ifndef AQ_REGS_H
#define AQ_REGS_H

/* Bus responses */
#define AQ_RESP_OKAY 0x0u
#define AQ_RESP_SLVERR 0x2u
#define AQ_RESP_DECERR 0x3u

/* Blocks */
#define AQ_GLOBAL_BASE 0x00000u
#define AQ_QCFG_BASE 0x01000u
#define AQ_QCFG_STRIDE 0x100u
#define AQ_GROUP_BASE 0x03000u
#define AQ_GROUP_STRIDE 0x20u
#define AQ_COUNTER_BASE 0x04000u
#define AQ_COUNTER_STRIDE 0x20u
#define AQ_QSTATUS_BASE 0x05000u
#define AQ_QSTATUS_STRIDE 0x10u
#define AQ_FF_BASE 0x06000u
#define AQ_FF_STRIDE 0x10u
#define AQ_TRACK_BASE 0x07000u
#define AQ_INSTR_BASE 0x10000u
#define AQ_INSTR_STRIDE 0x1000u
#define AQ_KERNEL_BASE 0x20000u
#define AQ_KERNEL_STRIDE 0x1000u
#define AQ_FF_ENTRY_BASE 0x30000u
#define AQ_FF_ENTRY_STRIDE 0x400u
#define AQ_TRACE_BASE 0x38000u
#define AQ_TRACE_BIN_STRIDE 0x2000u

/* Identification */
#define AQ_REG_ID 0x000u
#define AQ_REG_ID_RESET 0x41514355u
#define AQ_REG_VERSION 0x004u
#define AQ_REG_VERSION_RESET 0x00010007u
#define AQ_VERSION_MINOR_SHIFT 0
#define AQ_VERSION_MINOR_MASK 0x0000FFFFu
#define AQ_VERSION_MAJOR_SHIFT 16
#define AQ_VERSION_MAJOR_MASK 0xFFFF0000u
#define AQ_REG_CONFIG 0x008u
#define AQ_CONFIG_FEEDLINES_SHIFT 0
#define AQ_CONFIG_FEEDLINES_MASK 0x000000FFu
#define AQ_CONFIG_QUBITS_PER_FEEDLINE_SHIFT 8
#define AQ_CONFIG_QUBITS_PER_FEEDLINE_MASK 0x0000FF00u
#define AQ_CONFIG_QUBITS_SHIFT 16
#define AQ_CONFIG_QUBITS_MASK 0x00FF0000u
#define AQ_CONFIG_VALUE(feedlines, per_feedline)                     \
  (((unsigned)(feedlines) << AQ_CONFIG_FEEDLINES_SHIFT) |            \
   ((unsigned)(per_feedline) << AQ_CONFIG_QUBITS_PER_FEEDLINE_SHIFT) | \
   ((unsigned)((feedlines) * (per_feedline)) << AQ_CONFIG_QUBITS_SHIFT))
#define AQ_REG_CONFIG_RESET AQ_CONFIG_VALUE(2, 8)
#define AQ_REG_SCRATCH 0x00Cu
#define AQ_REG_SCRATCH_RESET 0x00000000u

/* Global commands, write only */
#define AQ_REG_CMD 0x010u
#define AQ_CMD_COUNTER_CLEAR_SHIFT 0
#define AQ_CMD_COUNTER_CLEAR_MASK 0x1u
#define AQ_CMD_ERROR_CLEAR_SHIFT 1
#define AQ_CMD_ERROR_CLEAR_MASK 0x2u

/* Timebase */
#define AQ_REG_TB_SOURCE 0x020u
#define AQ_REG_TB_SOURCE_RESET 0x00000000u
#define AQ_TB_SOURCE_SHIFT 0
#define AQ_TB_SOURCE_MASK 0x3u
#define AQ_TB_SOURCE_SOFTWARE 0x0u
#define AQ_TB_SOURCE_EXTERNAL 0x1u
#define AQ_TB_SOURCE_PERIODIC 0x2u
#define AQ_REG_TB_PERIOD 0x024u
#define AQ_REG_TB_PERIOD_RESET 0x00000000u
#define AQ_REG_TB_REPEAT 0x028u
#define AQ_REG_TB_REPEAT_RESET 0x00000000u
#define AQ_REG_TB_CMD 0x02Cu
#define AQ_TB_CMD_START_SHIFT 0
#define AQ_TB_CMD_START_MASK 0x1u
#define AQ_TB_CMD_STOP_SHIFT 1
#define AQ_TB_CMD_STOP_MASK 0x2u
#define AQ_TB_CMD_SOFT_SHOT_SHIFT 2
#define AQ_TB_CMD_SOFT_SHOT_MASK 0x4u
#define AQ_REG_TB_STATUS 0x030u
#define AQ_TB_STATUS_RUNNING_SHIFT 0
#define AQ_TB_STATUS_RUNNING_MASK 0x1u
#define AQ_TB_STATUS_DONE_SHIFT 1
#define AQ_TB_STATUS_DONE_MASK 0x2u
#define AQ_REG_NOW_LO 0x034u
#define AQ_REG_NOW_HI 0x038u
#define AQ_NOW_HI_MASK 0x0000FFFFu
#define AQ_REG_SHOT_NUMBER 0x03Cu
#define AQ_REG_ROTATION 0x040u
#define AQ_REG_ROTATION_RESET 0x00000000u
#define AQ_ROTATION_SHIFT(feedline) (2 * (feedline))
#define AQ_ROTATION_MASK(feedline) (0x3u << AQ_ROTATION_SHIFT(feedline))

/* Result stream */
#define AQ_REG_STREAM_CTRL 0x080u
#define AQ_REG_STREAM_CTRL_RESET 0x00000000u
#define AQ_STREAM_CTRL_ENABLE_SHIFT 0
#define AQ_STREAM_CTRL_ENABLE_MASK 0x1u
#define AQ_STREAM_CTRL_FULL_MODE_SHIFT 1
#define AQ_STREAM_CTRL_FULL_MODE_MASK 0x2u
#define AQ_REG_RING_BASE_LO 0x084u
#define AQ_REG_RING_BASE_LO_RESET 0x00000000u
#define AQ_RING_BASE_LO_MASK 0xFFFFF000u
#define AQ_REG_RING_BASE_HI 0x088u
#define AQ_REG_RING_BASE_HI_RESET 0x00000000u
#define AQ_RING_BASE_HI_MASK 0x000000FFu
#define AQ_REG_RING_SIZE 0x08Cu
#define AQ_REG_RING_SIZE_RESET 0x0000000Cu
#define AQ_RING_SIZE_SHIFT 0
#define AQ_RING_SIZE_MASK 0x1Fu
#define AQ_RING_SIZE_MIN 12u
#define AQ_RING_SIZE_MAX 24u
#define AQ_REG_STREAM_HEAD 0x090u
#define AQ_REG_STREAM_TAIL 0x094u
#define AQ_REG_STREAM_TAIL_RESET 0x00000000u
#define AQ_REG_STREAM_STATUS 0x098u
#define AQ_STREAM_STATUS_ERROR_SHIFT 0
#define AQ_STREAM_STATUS_ERROR_MASK 0x1u
#define AQ_STREAM_STATUS_BUSY_SHIFT 1
#define AQ_STREAM_STATUS_BUSY_MASK 0x2u
#define AQ_STREAM_STATUS_TAIL_ERROR_SHIFT 2
#define AQ_STREAM_STATUS_TAIL_ERROR_MASK 0x4u
#define AQ_REG_DROP_COUNT 0x09Cu
#define AQ_REG_DROP_COUNT_RESET 0x00000000u

/* Error causes, shared by ERROR_CAUSE and the per-qubit ERROR registers */
#define AQ_CAUSE_ADC_SHIFT 0
#define AQ_CAUSE_ADC_MASK 0x01u
#define AQ_CAUSE_TIMEOUT_SHIFT 1
#define AQ_CAUSE_TIMEOUT_MASK 0x02u
#define AQ_CAUSE_STATE_SHIFT 2
#define AQ_CAUSE_STATE_MASK 0x04u
#define AQ_CAUSE_CHANNEL_SHIFT 3
#define AQ_CAUSE_CHANNEL_MASK 0x08u
#define AQ_CAUSE_LATE_SHIFT 4
#define AQ_CAUSE_LATE_MASK 0x10u
#define AQ_CAUSE_HALT_SHIFT 5
#define AQ_CAUSE_HALT_MASK 0x20u
#define AQ_CAUSE_EXHAUSTED_SHIFT 6
#define AQ_CAUSE_EXHAUSTED_MASK 0x40u
#define AQ_CAUSE_OVERFLOW_SHIFT 7
#define AQ_CAUSE_OVERFLOW_MASK 0x80u
#define AQ_CAUSE_TRACK_SHIFT 8
#define AQ_CAUSE_TRACK_MASK 0x100u
#define AQ_CAUSE_ALL_MASK 0x1FFu
/* Old names of CHANNEL, kept so that existing software still builds */
#define AQ_CAUSE_DRIVE_SHIFT AQ_CAUSE_CHANNEL_SHIFT
#define AQ_CAUSE_DRIVE_MASK AQ_CAUSE_CHANNEL_MASK

/* Errors and interrupts */
#define AQ_REG_ERROR_CAUSE 0x0C0u
#define AQ_REG_ERROR_CAUSE_RESET 0x00000000u
#define AQ_REG_ERROR_QUBIT 0x0C4u
#define AQ_REG_ERROR_QUBIT_RESET 0x00000000u
#define AQ_REG_INT_STATUS 0x0C8u
#define AQ_REG_INT_STATUS_RESET 0x00000000u
#define AQ_REG_INT_ENABLE 0x0CCu
#define AQ_REG_INT_ENABLE_RESET 0x00000000u
#define AQ_INT_ERROR_SHIFT 0
#define AQ_INT_ERROR_MASK 0x1u
#define AQ_INT_GROUP_HALT_SHIFT 1
#define AQ_INT_GROUP_HALT_MASK 0x2u
#define AQ_INT_STREAM_ERROR_SHIFT 2
#define AQ_INT_STREAM_ERROR_MASK 0x4u
#define AQ_INT_TIMEBASE_DONE_SHIFT 3
#define AQ_INT_TIMEBASE_DONE_MASK 0x8u
#define AQ_INT_TRACE_DONE_SHIFT 4
#define AQ_INT_TRACE_DONE_MASK 0x10u
#define AQ_INT_ALL_MASK 0x1Fu
#define AQ_REG_GROUP_HALTED 0x0D0u
#define AQ_REG_QUBIT_IDLE 0x0D4u

/* Decoder port */
#define AQ_REG_DEC_CTRL 0x0E0u
#define AQ_REG_DEC_CTRL_RESET 0x00000000u
#define AQ_DEC_CTRL_ENABLE_SHIFT 0
#define AQ_DEC_CTRL_ENABLE_MASK 0x1u
#define AQ_REG_DEC_MASK 0x0E4u
#define AQ_REG_DEC_MASK_RESET 0x00000000u
#define AQ_DEC_MASK_MASK 0x0000FFFFu
#define AQ_REG_DEC_HERALD 0x0E8u
#define AQ_REG_DEC_HERALD_RESET 0x00000000u
#define AQ_DEC_HERALD_MASK 0x0000FFFFu
#define AQ_REG_DEC_DROP_COUNT 0x0ECu
#define AQ_REG_DEC_DROP_COUNT_RESET 0x00000000u
#define AQ_REG_DEC_SEQ 0x0F0u
#define AQ_REG_DEC_SEQ_RESET 0x00000000u
#define AQ_DEC_SEQ_MASK 0x0000FFFFu
#define AQ_REG_DEC_STATUS 0x0F4u
#define AQ_DEC_STATUS_WAITING_SHIFT 0
#define AQ_DEC_STATUS_WAITING_MASK 0x1u
#define AQ_DEC_STATUS_HELD_SHIFT 1
#define AQ_DEC_STATUS_HELD_MASK 0x2u

/* Trace averaging. A TRACE_CTRL write that clears ARM while armed (a disarm) changes ARM alone and
   is refused only while the unit is busy. Any other write is refused while the unit is busy or
   armed, and when N or QUBIT is out of range. */
#define AQ_REG_TRACE_CTRL 0x100u
#define AQ_REG_TRACE_CTRL_RESET 0x00011A00u
#define AQ_TRACE_CTRL_ARM_SHIFT 0
#define AQ_TRACE_CTRL_ARM_MASK 0x00000001u
#define AQ_TRACE_CTRL_TWO_BINS_SHIFT 1
#define AQ_TRACE_CTRL_TWO_BINS_MASK 0x00000002u
#define AQ_TRACE_CTRL_QUBIT_SHIFT 4
#define AQ_TRACE_CTRL_QUBIT_MASK 0x000000F0u
/* Skip mask: the cause bits above, shifted up by 8 */
#define AQ_TRACE_CTRL_SKIP_SHIFT 8
#define AQ_TRACE_CTRL_SKIP_MASK 0x00007F00u
#define AQ_TRACE_CTRL_WINDOWS_SHIFT 16
#define AQ_TRACE_CTRL_WINDOWS_MASK 0x7FFF0000u
#define AQ_TRACE_WINDOWS_MAX 16384u
#define AQ_REG_TRACE_STATUS 0x104u
#define AQ_TRACE_STATUS_ARMED_SHIFT 0
#define AQ_TRACE_STATUS_ARMED_MASK 0x1u
#define AQ_TRACE_STATUS_BUSY_SHIFT 1
#define AQ_TRACE_STATUS_BUSY_MASK 0x2u
#define AQ_TRACE_STATUS_DONE_SHIFT 2
#define AQ_TRACE_STATUS_DONE_MASK 0x4u
/* Counts of bin b (0 or 1), all read only and 0 after reset */
#define AQ_TRACE_BINS 2u
#define AQ_REG_TRACE_COUNT(b) (0x110u + 0x10u * (unsigned)(b))
#define AQ_REG_TRACE_TAINTED(b) (0x114u + 0x10u * (unsigned)(b))
#define AQ_REG_TRACE_SKIPPED(b) (0x118u + 0x10u * (unsigned)(b))
#define AQ_REG_TRACE_MISMATCH(b) (0x11Cu + 0x10u * (unsigned)(b))
#define AQ_TRACE_COUNT_WINDOWS_SHIFT 0
#define AQ_TRACE_COUNT_WINDOWS_MASK 0x00007FFFu
#define AQ_TRACE_COUNT_LENGTH_SHIFT 16
#define AQ_TRACE_COUNT_LENGTH_MASK 0x07FF0000u
#define AQ_TRACE_COUNT_INVALID_SHIFT 31
#define AQ_TRACE_COUNT_INVALID_MASK 0x80000000u
#define AQ_TRACE_EVENT_MASK 0x0000FFFFu

/* Per-qubit configuration, written to shadows and copied by APPLY */
#define AQ_QCFG(q, offset) (AQ_QCFG_BASE + (unsigned)(q) * AQ_QCFG_STRIDE + (offset))
#define AQ_QCFG_NCO_FREQ 0x00u
#define AQ_QCFG_NCO_PHASE 0x04u
#define AQ_QCFG_SHIFT 0x08u
#define AQ_SHIFT_INTEG_SHIFT 0
#define AQ_SHIFT_INTEG_MASK 0x0000003Fu
#define AQ_SHIFT_DISC_SHIFT 8
#define AQ_SHIFT_DISC_MASK 0x00001F00u
#define AQ_QCFG_PULSE 0x0Cu
#define AQ_PULSE_PI_SHIFT 0
#define AQ_PULSE_PI_MASK 0x000000FFu
#define AQ_PULSE_IDENTITY_SHIFT 8
#define AQ_PULSE_IDENTITY_MASK 0x0000FF00u
#define AQ_PULSE_LRU_SHIFT 16
#define AQ_PULSE_LRU_MASK 0x00FF0000u
#define AQ_PULSE_DEPLETION_SHIFT 24
#define AQ_PULSE_DEPLETION_MASK 0xFF000000u
#define AQ_QCFG_BOUNDARY_AB(k) (0x10u + 8u * (unsigned)(k))
#define AQ_BOUNDARY_A_SHIFT 0
#define AQ_BOUNDARY_A_MASK 0x0000FFFFu
#define AQ_BOUNDARY_B_SHIFT 16
#define AQ_BOUNDARY_B_MASK 0xFFFF0000u
#define AQ_QCFG_BOUNDARY_C(k) (0x14u + 8u * (unsigned)(k))
#define AQ_BOUNDARY_C_SHIFT 0
#define AQ_BOUNDARY_C_MASK 0x0000FFFFu
#define AQ_QCFG_TIMING 0x28u
#define AQ_TIMING_PULSE_SLOT_SHIFT 0
#define AQ_TIMING_PULSE_SLOT_MASK 0x0000FFFFu
#define AQ_TIMING_SETTLE_SHIFT 16
#define AQ_TIMING_SETTLE_MASK 0xFFFF0000u
#define AQ_QCFG_HERALD 0x2Cu
#define AQ_HERALD_LENGTH_SHIFT 0
#define AQ_HERALD_LENGTH_MASK 0x000007FFu
#define AQ_HERALD_ENABLE_SHIFT 16
#define AQ_HERALD_ENABLE_MASK 0x00010000u
#define AQ_QCFG_RETRY 0x30u
#define AQ_RETRY_LIMIT_SHIFT 0
#define AQ_RETRY_LIMIT_MASK 0x00000007u
#define AQ_QCFG_GROUP 0x34u
#define AQ_GROUP_ID_SHIFT 0
#define AQ_GROUP_ID_MASK 0x0000000Fu
#define AQ_QCFG_APPLY 0x38u
#define AQ_APPLY_SHIFT 0
#define AQ_APPLY_MASK 0x1u
#define AQ_QCFG_APPLIED_SHOT 0x3Cu
#define AQ_QCFG_FF_PULSE 0x40u
#define AQ_FF_PULSE_FF1_SHIFT 0
#define AQ_FF_PULSE_FF1_MASK 0x000000FFu
#define AQ_FF_PULSE_FF2_SHIFT 8
#define AQ_FF_PULSE_FF2_MASK 0x0000FF00u
#define AQ_FF_PULSE_FF3_SHIFT 16
#define AQ_FF_PULSE_FF3_MASK 0x00FF0000u
#define AQ_QCFG_TRACK_CTRL 0x44u
#define AQ_TRACK_CTRL_ENABLE_SHIFT 0
#define AQ_TRACK_CTRL_ENABLE_MASK 0x00000001u
#define AQ_TRACK_CTRL_SHIFT_SHIFT 4
#define AQ_TRACK_CTRL_SHIFT_MASK 0x000000F0u
#define AQ_TRACK_CTRL_LENGTH_SHIFT 16
#define AQ_TRACK_CTRL_LENGTH_MASK 0x07FF0000u
#define AQ_QCFG_TRACK_LIMIT_I 0x48u
#define AQ_QCFG_TRACK_LIMIT_Q 0x4Cu
#define AQ_QCFG_TRACK_MARGIN01 0x50u
#define AQ_QCFG_TRACK_MARGIN2 0x54u
#define AQ_TRACK_MARGIN_EVEN_SHIFT 0
#define AQ_TRACK_MARGIN_EVEN_MASK 0x0000FFFFu
#define AQ_TRACK_MARGIN_ODD_SHIFT 16
#define AQ_TRACK_MARGIN_ODD_MASK 0xFFFF0000u
/* Reference centroids of the classes ground (0), excited (1) and leakage (2) */
#define AQ_QCFG_REF_I(j) (0x58u + 8u * (unsigned)(j))
#define AQ_QCFG_REF_Q(j) (0x5Cu + 8u * (unsigned)(j))
#define AQ_QCFG_DEPLETION 0x70u
#define AQ_DEPLETION_DELAY_SHIFT 0
#define AQ_DEPLETION_DELAY_MASK 0x000000FFu
#define AQ_QCFG_SHELVE 0x74u
#define AQ_SHELVE_PULSE_SHIFT 0
#define AQ_SHELVE_PULSE_MASK 0x000000FFu
#define AQ_SHELVE_PI_SHIFT 8
#define AQ_SHELVE_PI_MASK 0x0000FF00u
#define AQ_SHELVE_LEAD_SHIFT 16
#define AQ_SHELVE_LEAD_MASK 0x00FF0000u
#define AQ_SHELVE_MAP_SHIFT 24
#define AQ_SHELVE_MAP_MASK 0xFF000000u
/* Reported class of physical class j (0 ground, 1 excited, 2 leakage, 3 ambiguous) */
#define AQ_SHELVE_MAP_ENTRY_SHIFT(j) (24u + 2u * (unsigned)(j))
#define AQ_SHELVE_MAP_ENTRY_MASK(j) (0x3u << AQ_SHELVE_MAP_ENTRY_SHIFT(j))
/* A write with a smaller lead is refused with SLVERR */
#define AQ_SHELVE_LEAD_MIN 1u
#define AQ_QCFG_SHELVE_RESET 0xD4010000u

/* Every configuration field resets to 0 except GROUP, which resets to the qubit's own index, and
   SHELVE, which resets to AQ_QCFG_SHELVE_RESET */
#define AQ_QCFG_RESET 0x00000000u
#define AQ_QCFG_GROUP_RESET(q) ((unsigned)(q))

/* Per-group control and status */
#define AQ_GROUP(g, offset) (AQ_GROUP_BASE + (unsigned)(g) * AQ_GROUP_STRIDE + (offset))
#define AQ_GROUP_CMD 0x00u
#define AQ_GROUP_CMD_RUN_SHIFT 0
#define AQ_GROUP_CMD_RUN_MASK 0x1u
#define AQ_GROUP_CMD_STOP_SHIFT 1
#define AQ_GROUP_CMD_STOP_MASK 0x2u
#define AQ_GROUP_CMD_RESTART_SHIFT 2
#define AQ_GROUP_CMD_RESTART_MASK 0x4u
#define AQ_GROUP_STATUS 0x04u
#define AQ_GROUP_STATUS_HALTED_SHIFT 0
#define AQ_GROUP_STATUS_HALTED_MASK 0x00000001u
#define AQ_GROUP_STATUS_CAUSE_SHIFT 4
#define AQ_GROUP_STATUS_CAUSE_MASK 0x00000070u
#define AQ_GROUP_STATUS_LANE_SHIFT 8
#define AQ_GROUP_STATUS_LANE_MASK 0x00000F00u
#define AQ_GROUP_STATUS_PC_SHIFT 16
#define AQ_GROUP_STATUS_PC_MASK 0x01FF0000u
#define AQ_GROUP_WATCHDOG 0x08u
#define AQ_GROUP_WATCHDOG_RESET 0x00000000u
#define AQ_GROUP_WATCHDOG_MASK 0x00FFFFFFu

/* Halt causes in GROUP_STATUS */
#define AQ_HALT_NONE 0u
#define AQ_HALT_OPCODE 1u
#define AQ_HALT_RESERVED 2u
#define AQ_HALT_WINDOW 3u
#define AQ_HALT_TARGET 4u
#define AQ_HALT_RUNOFF 5u
#define AQ_HALT_WATCHDOG 6u

/* Per-qubit counters, saturating at 0xFFFFFFFF */
#define AQ_COUNTER(q, offset) (AQ_COUNTER_BASE + (unsigned)(q) * AQ_COUNTER_STRIDE + (offset))
#define AQ_COUNTER_ATTEMPTS 0x0u
#define AQ_COUNTER_HERALD_FAIL 0x4u
#define AQ_COUNTER_LEAKAGE 0x8u
#define AQ_COUNTER_DISCARD 0xCu
#define AQ_COUNTER_LRU 0x10u
#define AQ_COUNTER_RESET 0x00000000u
#define AQ_COUNTER_MAX 0xFFFFFFFFu

/* Per-qubit status */
#define AQ_QSTATUS(q, offset) (AQ_QSTATUS_BASE + (unsigned)(q) * AQ_QSTATUS_STRIDE + (offset))
#define AQ_QSTATUS_ERROR 0x0u
#define AQ_QSTATUS_ERROR_RESET 0x00000000u
#define AQ_QSTATUS_LANE 0x4u
#define AQ_LANE_RUNNING_SHIFT 0
#define AQ_LANE_RUNNING_MASK 0x00000001u
#define AQ_LANE_HALTED_SHIFT 1
#define AQ_LANE_HALTED_MASK 0x00000002u
#define AQ_LANE_IDLE_SHIFT 2
#define AQ_LANE_IDLE_MASK 0x00000004u
#define AQ_LANE_PC_SHIFT 16
#define AQ_LANE_PC_MASK 0x01FF0000u
#define AQ_QSTATUS_TRACK 0x8u

/* Tracking status, shared by TRACK_STATUS and SNAP_STATUS */
#define AQ_TRACK_RUNNING_SHIFT 0
#define AQ_TRACK_RUNNING_MASK 0x00000001u
#define AQ_TRACK_ALARM_SHIFT 1
#define AQ_TRACK_ALARM_MASK 0x00000002u
#define AQ_TRACK_DRIFT_I_SHIFT 2
#define AQ_TRACK_DRIFT_I_MASK 0x00000004u
#define AQ_TRACK_DRIFT_Q_SHIFT 3
#define AQ_TRACK_DRIFT_Q_MASK 0x00000008u
#define AQ_TRACK_SATURATE_SHIFT 4
#define AQ_TRACK_SATURATE_MASK 0x00000010u
#define AQ_TRACK_EPOCH_SHIFT 8
#define AQ_TRACK_EPOCH_MASK 0x0000FF00u
#define AQ_TRACK_GENERATION_SHIFT 16
#define AQ_TRACK_GENERATION_MASK 0x00FF0000u

/* Tracking snapshot. A TRACK_SNAP write of a qubit index copies that qubit's tracking state in
   one cycle, and the snapshot is readable once the write has its response. */
#define AQ_TRACK(offset) (AQ_TRACK_BASE + (offset))
#define AQ_TRACK_SNAP 0x00u
#define AQ_TRACK_SNAP_RESET 0x00000000u
#define AQ_TRACK_SNAP_QUBIT_SHIFT 0
#define AQ_TRACK_SNAP_QUBIT_MASK 0x0000000Fu
#define AQ_SNAP_STATUS 0x04u
#define AQ_SNAP_TIME 0x08u
#define AQ_SNAP_CENTROID_I(j) (0x10u + 8u * (unsigned)(j))
#define AQ_SNAP_CENTROID_Q(j) (0x14u + 8u * (unsigned)(j))
#define AQ_SNAP_BOUNDARY_AB(k) (0x28u + 8u * (unsigned)(k))
#define AQ_SNAP_BOUNDARY_C(k) (0x2Cu + 8u * (unsigned)(k))
#define AQ_SNAP_RESET 0x00000000u

/* Feedforward tables. The mask, the state set and the entries take accesses only while the
   table is open (FF_STATUS), and a mask with more than AQ_FF_MAX_SOURCES bits set is refused. */
#define AQ_FF_TABLES 4u
#define AQ_FF_MAX_SOURCES 8u
#define AQ_FF(t, offset) (AQ_FF_BASE + (unsigned)(t) * AQ_FF_STRIDE + (offset))
#define AQ_FF_CTRL 0x0u
#define AQ_FF_CTRL_RESET 0x00000000u
#define AQ_FF_CTRL_ENABLE_SHIFT 0
#define AQ_FF_CTRL_ENABLE_MASK 0x00000001u
#define AQ_FF_MASK 0x4u
#define AQ_FF_MASK_RESET 0x00000000u
#define AQ_FF_MASK_SOURCES_SHIFT 0
#define AQ_FF_MASK_SOURCES_MASK 0x0000FFFFu
#define AQ_FF_STATES 0x8u
#define AQ_FF_STATES_RESET 0x00000000u
#define AQ_FF_STATES_SET_SHIFT 0
#define AQ_FF_STATES_SET_MASK 0x0000000Fu
#define AQ_FF_STATES_BIT(state) (1u << (unsigned)(state))
#define AQ_FF_STATUS 0xCu
#define AQ_FF_STATUS_OPEN_SHIFT 0
#define AQ_FF_STATUS_OPEN_MASK 0x00000001u

/* Qubit states, as in records and the FF_STATES set */
#define AQ_STATE_GROUND 0u
#define AQ_STATE_EXCITED 1u
#define AQ_STATE_LEAKAGE 2u
#define AQ_STATE_AMBIGUOUS 3u

/* Feedforward entry window: entry e (the syndrome) at +4e, a 2-bit code per target qubit */
#define AQ_FF_ENTRY_DEPTH 256u
#define AQ_FF_ENTRY(t, e) (AQ_FF_ENTRY_BASE + (unsigned)(t) * AQ_FF_ENTRY_STRIDE + 4u * (unsigned)(e))
#define AQ_FF_ENTRY_CODE_SHIFT(q) (2 * (q))
#define AQ_FF_ENTRY_CODE_MASK(q) (0x3u << AQ_FF_ENTRY_CODE_SHIFT(q))
#define AQ_FF_CODE_IDENTITY 0u
#define AQ_FF_CODE_FF1 1u
#define AQ_FF_CODE_FF2 2u
#define AQ_FF_CODE_FF3 3u

/* Instruction RAM window: word i at +8i, low 32 bits at +0 (staged), bits 47:32 at +4 (commit) */
#define AQ_INSTR_DEPTH 512u
#define AQ_INSTR_LO(q, i) (AQ_INSTR_BASE + (unsigned)(q) * AQ_INSTR_STRIDE + 8u * (unsigned)(i))
#define AQ_INSTR_HI(q, i) (AQ_INSTR_LO(q, i) + 4u)
#define AQ_INSTR_HI_MASK 0x0000FFFFu

/* Kernel RAM window: weight i at +4i, I in [15:0] and Q in [31:16] */
#define AQ_KERNEL_DEPTH 1024u
#define AQ_KERNEL(q, i) (AQ_KERNEL_BASE + (unsigned)(q) * AQ_KERNEL_STRIDE + 4u * (unsigned)(i))
#define AQ_KERNEL_I_SHIFT 0
#define AQ_KERNEL_I_MASK 0x0000FFFFu
#define AQ_KERNEL_Q_SHIFT 16
#define AQ_KERNEL_Q_MASK 0xFFFF0000u

/* Trace window: entry n of bin b, the I sum at +0 and the Q sum at +4, both signed. Reads are
   refused while the unit is armed and not done, or busy. Writes are ignored. */
#define AQ_TRACE_ENTRIES 1024u
#define AQ_TRACE_I(b, n) (AQ_TRACE_BASE + (unsigned)(b) * AQ_TRACE_BIN_STRIDE + 8u * (unsigned)(n))
#define AQ_TRACE_Q(b, n) (AQ_TRACE_I(b, n) + 4u)

/* Ring records: 16 bytes, or 32 in full mode, as little-endian 32-bit words. The causes field
   uses the cause bits above without OVERFLOW. */
#define AQ_RECORD_BYTES 16u
#define AQ_RECORD_FULL_BYTES 32u
#define AQ_REC_W0_SEQUENCE_SHIFT 0
#define AQ_REC_W0_SEQUENCE_MASK 0x00FFFFFFu
#define AQ_REC_W0_CAUSES_SHIFT 24
#define AQ_REC_W0_CAUSES_MASK 0x7F000000u
#define AQ_REC_W0_HERALDED_SHIFT 31
#define AQ_REC_W0_HERALDED_MASK 0x80000000u
#define AQ_REC_W3_TIME_HI_SHIFT 0
#define AQ_REC_W3_TIME_HI_MASK 0x0000FFFFu
#define AQ_REC_W3_QUBIT_SHIFT 16
#define AQ_REC_W3_QUBIT_MASK 0x000F0000u
#define AQ_REC_W3_TYPE_SHIFT 20
#define AQ_REC_W3_TYPE_MASK 0x00300000u
#define AQ_REC_W3_STATE_SHIFT 22
#define AQ_REC_W3_STATE_MASK 0x00C00000u
#define AQ_REC_W3_HERALD_STATE_SHIFT 24
#define AQ_REC_W3_HERALD_STATE_MASK 0x03000000u
#define AQ_REC_W3_ATTEMPTS_SHIFT 26
#define AQ_REC_W3_ATTEMPTS_MASK 0x3C000000u
#define AQ_REC_W3_LEAKAGE_SHIFT 30
#define AQ_REC_W3_LEAKAGE_MASK 0x40000000u
#define AQ_REC_W3_DISCARD_SHIFT 31
#define AQ_REC_W3_DISCARD_MASK 0x80000000u
/* Full records only: beat 1 is words 4 to 7, I in word 4 and Q in word 5. Every other bit of
   words 6 and 7 is reserved and reads 0. */
#define AQ_REC_W6_LRU_COUNT_SHIFT 0
#define AQ_REC_W6_LRU_COUNT_MASK 0x0000000Fu
#define AQ_REC_W6_EPOCH_SHIFT 8
#define AQ_REC_W6_EPOCH_MASK 0x0000FF00u
#define AQ_REC_W6_TRACK_ALARM_SHIFT 16
#define AQ_REC_W6_TRACK_ALARM_MASK 0x00010000u
#define AQ_REC_LRU_COUNT_MAX 8u
#define AQ_REC_MEASURE 0u
#define AQ_REC_RESET 1u
#define AQ_REC_SHOT_ERROR 2u
#define AQ_REC_HALT 3u

#endif
