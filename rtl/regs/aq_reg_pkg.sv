// Host register map of Autun-QCU, kept in step with sw/aq_regs.h

package aq_reg_pkg;

  import aq_pkg::*;

  typedef logic [REG_ADDR_WIDTH-1:0] reg_addr_t;
  typedef logic [REG_DATA_WIDTH-1:0] reg_data_t;
  typedef logic [11:0] reg_offset_t;

  // Bus responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Block bases and strides
  localparam reg_addr_t GLOBAL_BASE = 18'h00000;
  localparam reg_addr_t QCFG_BASE = 18'h01000;
  localparam reg_addr_t GROUP_BASE = 18'h03000;
  localparam reg_addr_t COUNTER_BASE = 18'h04000;
  localparam reg_addr_t QSTATUS_BASE = 18'h05000;
  localparam reg_addr_t FF_BASE = 18'h06000;
  localparam reg_addr_t TRACK_BASE = 18'h07000;
  localparam reg_addr_t INSTR_BASE = 18'h10000;
  localparam reg_addr_t KERNEL_BASE = 18'h20000;
  localparam reg_addr_t FF_ENTRY_BASE = 18'h30000;
  localparam reg_addr_t TRACE_BASE = 18'h38000;
  localparam int unsigned QCFG_STRIDE = 'h100;
  localparam int unsigned GROUP_STRIDE = 'h20;
  localparam int unsigned COUNTER_STRIDE = 'h20;
  localparam int unsigned QSTATUS_STRIDE = 'h10;
  localparam int unsigned WINDOW_STRIDE = 'h1000;
  localparam int unsigned FF_STRIDE = 'h10;
  localparam int unsigned FF_ENTRY_STRIDE = 'h400;
  localparam int unsigned TRACE_BIN_STRIDE = 'h2000;
  // The trace window spans two bins of 8 KiB, decoded as four 4 KiB pages
  localparam int unsigned TRACE_PAGES = TRACE_BINS * TRACE_BIN_STRIDE / 'h1000;

  // Global block
  localparam reg_offset_t REG_ID = 12'h000;
  localparam reg_offset_t REG_VERSION = 12'h004;
  localparam reg_offset_t REG_CONFIG = 12'h008;
  localparam reg_offset_t REG_SCRATCH = 12'h00C;
  localparam reg_offset_t REG_CMD = 12'h010;
  localparam reg_offset_t REG_TB_SOURCE = 12'h020;
  localparam reg_offset_t REG_TB_PERIOD = 12'h024;
  localparam reg_offset_t REG_TB_REPEAT = 12'h028;
  localparam reg_offset_t REG_TB_CMD = 12'h02C;
  localparam reg_offset_t REG_TB_STATUS = 12'h030;
  localparam reg_offset_t REG_NOW_LO = 12'h034;
  localparam reg_offset_t REG_NOW_HI = 12'h038;
  localparam reg_offset_t REG_SHOT_NUMBER = 12'h03C;
  localparam reg_offset_t REG_ROTATION = 12'h040;
  localparam reg_offset_t REG_STREAM_CTRL = 12'h080;
  localparam reg_offset_t REG_RING_BASE_LO = 12'h084;
  localparam reg_offset_t REG_RING_BASE_HI = 12'h088;
  localparam reg_offset_t REG_RING_SIZE = 12'h08C;
  localparam reg_offset_t REG_STREAM_HEAD = 12'h090;
  localparam reg_offset_t REG_STREAM_TAIL = 12'h094;
  localparam reg_offset_t REG_STREAM_STATUS = 12'h098;
  localparam reg_offset_t REG_DROP_COUNT = 12'h09C;
  localparam reg_offset_t REG_ERROR_CAUSE = 12'h0C0;
  localparam reg_offset_t REG_ERROR_QUBIT = 12'h0C4;
  localparam reg_offset_t REG_INT_STATUS = 12'h0C8;
  localparam reg_offset_t REG_INT_ENABLE = 12'h0CC;
  localparam reg_offset_t REG_GROUP_HALTED = 12'h0D0;
  localparam reg_offset_t REG_QUBIT_IDLE = 12'h0D4;
  localparam reg_offset_t REG_DEC_CTRL = 12'h0E0;
  localparam reg_offset_t REG_DEC_MASK = 12'h0E4;
  localparam reg_offset_t REG_DEC_HERALD = 12'h0E8;
  localparam reg_offset_t REG_DEC_DROP_COUNT = 12'h0EC;
  localparam reg_offset_t REG_DEC_SEQ = 12'h0F0;
  localparam reg_offset_t REG_DEC_STATUS = 12'h0F4;
  localparam reg_offset_t REG_TRACE_CTRL = 12'h100;
  localparam reg_offset_t REG_TRACE_STATUS = 12'h104;
  localparam reg_offset_t REG_TRACE_COUNT0 = 12'h110;
  localparam reg_offset_t REG_TRACE_MISMATCH1 = 12'h12C;
  localparam int unsigned TRACE_STATUS_STRIDE = 'h10;

  // Registers of one trace bin, at REG_TRACE_COUNT0 + b x TRACE_STATUS_STRIDE
  localparam logic [3:0] TRACE_COUNT = 4'h0;
  localparam logic [3:0] TRACE_TAINTED = 4'h4;
  localparam logic [3:0] TRACE_SKIPPED = 4'h8;
  localparam logic [3:0] TRACE_MISMATCH = 4'hC;

  // Per-qubit configuration block
  localparam reg_offset_t QCFG_NCO_FREQ = 12'h000;
  localparam reg_offset_t QCFG_NCO_PHASE = 12'h004;
  localparam reg_offset_t QCFG_SHIFT = 12'h008;
  localparam reg_offset_t QCFG_PULSE = 12'h00C;
  localparam reg_offset_t QCFG_BOUNDARY0_AB = 12'h010;
  localparam reg_offset_t QCFG_BOUNDARY0_C = 12'h014;
  localparam reg_offset_t QCFG_BOUNDARY1_AB = 12'h018;
  localparam reg_offset_t QCFG_BOUNDARY1_C = 12'h01C;
  localparam reg_offset_t QCFG_BOUNDARY2_AB = 12'h020;
  localparam reg_offset_t QCFG_BOUNDARY2_C = 12'h024;
  localparam reg_offset_t QCFG_TIMING = 12'h028;
  localparam reg_offset_t QCFG_HERALD = 12'h02C;
  localparam reg_offset_t QCFG_RETRY = 12'h030;
  localparam reg_offset_t QCFG_GROUP = 12'h034;
  localparam reg_offset_t QCFG_APPLY = 12'h038;
  localparam reg_offset_t QCFG_APPLIED_SHOT = 12'h03C;
  localparam reg_offset_t QCFG_FF_PULSE = 12'h040;
  localparam reg_offset_t QCFG_TRACK_CTRL = 12'h044;
  localparam reg_offset_t QCFG_TRACK_LIMIT_I = 12'h048;
  localparam reg_offset_t QCFG_TRACK_LIMIT_Q = 12'h04C;
  localparam reg_offset_t QCFG_TRACK_MARGIN01 = 12'h050;
  localparam reg_offset_t QCFG_TRACK_MARGIN2 = 12'h054;
  localparam reg_offset_t QCFG_REF_GROUND_I = 12'h058;
  localparam reg_offset_t QCFG_REF_GROUND_Q = 12'h05C;
  localparam reg_offset_t QCFG_REF_EXCITED_I = 12'h060;
  localparam reg_offset_t QCFG_REF_EXCITED_Q = 12'h064;
  localparam reg_offset_t QCFG_REF_LEAKAGE_I = 12'h068;
  localparam reg_offset_t QCFG_REF_LEAKAGE_Q = 12'h06C;
  localparam reg_offset_t QCFG_DEPLETION = 12'h070;
  localparam reg_offset_t QCFG_SHELVE = 12'h074;

  // Per-group block
  localparam reg_offset_t GROUP_CMD = 12'h000;
  localparam reg_offset_t GROUP_STATUS = 12'h004;
  localparam reg_offset_t GROUP_WATCHDOG = 12'h008;

  // Per-qubit counter block
  localparam reg_offset_t COUNTER_ATTEMPTS = 12'h000;
  localparam reg_offset_t COUNTER_HERALD_FAIL = 12'h004;
  localparam reg_offset_t COUNTER_LEAKAGE = 12'h008;
  localparam reg_offset_t COUNTER_DISCARD = 12'h00C;
  localparam reg_offset_t COUNTER_LRU = 12'h010;

  // Per-qubit status block
  localparam reg_offset_t QSTATUS_ERROR = 12'h000;
  localparam reg_offset_t QSTATUS_LANE = 12'h004;
  localparam reg_offset_t QSTATUS_TRACK = 12'h008;

  // Tracking snapshot block
  localparam reg_offset_t TRACK_SNAP = 12'h000;
  localparam reg_offset_t SNAP_STATUS = 12'h004;
  localparam reg_offset_t SNAP_TIME = 12'h008;
  localparam reg_offset_t SNAP_GROUND_I = 12'h010;
  localparam reg_offset_t SNAP_GROUND_Q = 12'h014;
  localparam reg_offset_t SNAP_EXCITED_I = 12'h018;
  localparam reg_offset_t SNAP_EXCITED_Q = 12'h01C;
  localparam reg_offset_t SNAP_LEAKAGE_I = 12'h020;
  localparam reg_offset_t SNAP_LEAKAGE_Q = 12'h024;
  localparam reg_offset_t SNAP_B0_AB = 12'h028;
  localparam reg_offset_t SNAP_B0_C = 12'h02C;
  localparam reg_offset_t SNAP_B1_AB = 12'h030;
  localparam reg_offset_t SNAP_B1_C = 12'h034;
  localparam reg_offset_t SNAP_B2_AB = 12'h038;
  localparam reg_offset_t SNAP_B2_C = 12'h03C;

  // Per-table feedforward block
  localparam reg_offset_t FF_CTRL = 12'h000;
  localparam reg_offset_t FF_MASK = 12'h004;
  localparam reg_offset_t FF_STATES = 12'h008;
  localparam reg_offset_t FF_STATUS = 12'h00C;

  // Constant registers
  localparam reg_data_t ID_VALUE = 32'h4151_4355;
  localparam reg_data_t VERSION_VALUE = 32'h0001_0007;

  // Fields
  localparam int unsigned CMD_COUNTER_CLEAR = 0;
  localparam int unsigned CMD_ERROR_CLEAR = 1;
  localparam int unsigned TB_CMD_START = 0;
  localparam int unsigned TB_CMD_STOP = 1;
  localparam int unsigned TB_CMD_SOFT_SHOT = 2;
  localparam int unsigned STREAM_ENABLE = 0;
  localparam int unsigned STREAM_FULL_MODE = 1;
  localparam int unsigned STREAM_STATUS_ERROR = 0;
  localparam int unsigned STREAM_STATUS_BUSY = 1;
  localparam int unsigned STREAM_STATUS_TAIL_ERROR = 2;
  localparam int unsigned RING_BASE_LO_LSB = 12;
  localparam int unsigned RING_SIZE_MIN = 12;
  localparam int unsigned RING_SIZE_MAX = 24;
  localparam int unsigned SHIFT_DISC_LSB = 8;
  localparam int unsigned PULSE_IDENTITY_LSB = 8;
  localparam int unsigned PULSE_LRU_LSB = 16;
  localparam int unsigned PULSE_DEPLETION_LSB = 24;
  localparam int unsigned BOUNDARY_B_LSB = 16;
  localparam int unsigned TIMING_SETTLE_LSB = 16;
  localparam int unsigned HERALD_ENABLE_BIT = 16;
  localparam int unsigned SHELVE_PI_LSB = 8;
  localparam int unsigned SHELVE_LEAD_LSB = 16;
  localparam int unsigned SHELVE_MAP_LSB = 24;
  localparam reg_data_t SHELVE_RESET = 32'hD401_0000;
  localparam int unsigned GROUP_CMD_RUN = 0;
  localparam int unsigned GROUP_CMD_STOP = 1;
  localparam int unsigned GROUP_CMD_RESTART = 2;
  localparam int unsigned GROUP_STATUS_CAUSE_LSB = 4;
  localparam int unsigned GROUP_STATUS_LANE_LSB = 8;
  localparam int unsigned STATUS_PC_LSB = 16;
  localparam int unsigned LANE_RUNNING_BIT = 0;
  localparam int unsigned LANE_HALTED_BIT = 1;
  localparam int unsigned LANE_IDLE_BIT = 2;
  localparam int unsigned FF_ENABLE_BIT = 0;
  localparam int unsigned FF_OPEN_BIT = 0;
  localparam int unsigned TRACK_ENABLE_BIT = 0;
  localparam int unsigned TRACK_SHIFT_LSB = 4;
  localparam int unsigned TRACK_LENGTH_LSB = 16;
  localparam int unsigned MARGIN_ODD_LSB = 16;
  localparam int unsigned TRACK_RUNNING_BIT = 0;
  localparam int unsigned TRACK_ALARM_BIT = 1;
  localparam int unsigned TRACK_DRIFT_I_BIT = 2;
  localparam int unsigned TRACK_DRIFT_Q_BIT = 3;
  localparam int unsigned TRACK_SATURATE_BIT = 4;
  localparam int unsigned TRACK_EPOCH_LSB = 8;
  localparam int unsigned TRACK_GENERATION_LSB = 16;
  localparam int unsigned DEC_ENABLE_BIT = 0;
  localparam int unsigned DEC_STATUS_WAITING_BIT = 0;
  localparam int unsigned DEC_STATUS_HELD_BIT = 1;
  localparam int unsigned TRACE_ARM_BIT = 0;
  localparam int unsigned TRACE_TWO_BINS_BIT = 1;
  localparam int unsigned TRACE_QUBIT_LSB = 4;
  localparam int unsigned TRACE_SKIP_LSB = 8;
  localparam int unsigned TRACE_WINDOWS_LSB = 16;
  localparam reg_data_t TRACE_CTRL_RESET = 32'h0001_1A00;
  localparam int unsigned TRACE_ARMED_BIT = 0;
  localparam int unsigned TRACE_BUSY_BIT = 1;
  localparam int unsigned TRACE_DONE_BIT = 2;
  localparam int unsigned TRACE_LENGTH_LSB = 16;
  localparam int unsigned TRACE_INVALID_BIT = 31;

  // Error causes are cause_t with the overflow and tracking alarm bits on top
  localparam int unsigned ERROR_WIDTH = CAUSE_WIDTH + 2;
  localparam int unsigned ERROR_OVERFLOW_BIT = CAUSE_WIDTH;
  localparam int unsigned ERROR_TRACK_BIT = CAUSE_WIDTH + 1;

  // Interrupt sources
  localparam int unsigned INT_ERROR = 0;
  localparam int unsigned INT_GROUP_HALT = 1;
  localparam int unsigned INT_STREAM_ERROR = 2;
  localparam int unsigned INT_TIMEBASE_DONE = 3;
  localparam int unsigned INT_TRACE_DONE = 4;
  localparam int unsigned INT_WIDTH = 5;

  localparam int unsigned WATCHDOG_WIDTH = 24;

  // Cycles from a RAM window request on the ports to its read data. The top registers each
  // request once more next to its RAM.
  localparam int unsigned RAM_READ_LATENCY = 2;

  // Saturating counter. A load from the bus and a clear both meet an event of the same cycle by
  // counting it on top, so the event is never lost. The increments come in precomputed to keep
  // the adders ahead of the select.
  //
  // The increment is built from nibble increments that only see their own nibble, selected by the
  // carry into each nibble. Written as value + 1 it was mapped to a 32-stage ripple chain of about
  // 2 ns, and even a spelled-out lookahead was folded back into one.
  function automatic reg_data_t saturating_increment(reg_data_t value);
    localparam int unsigned Nibbles = REG_DATA_WIDTH / 4;
    logic [Nibbles-1:0] nibble_full;
    logic [Nibbles-1:0] nibble_carry;
    reg_data_t result;

    for (int unsigned n = 0; n < Nibbles; n++) begin
      nibble_full[n] = &value[4*n+:4];
    end
    for (int unsigned n = 0; n < Nibbles; n++) begin
      nibble_carry[n] = 1'b1;
      for (int unsigned lower = 0; lower < n; lower++) begin
        nibble_carry[n] &= nibble_full[lower];
      end
      result[4*n+:4] = nibble_carry[n] ? value[4*n+:4] + 4'd1 : value[4*n+:4];
    end
    return (&nibble_full) ? value : result;
  endfunction

  // Saturating counter that takes up to 255 events a cycle. Only the low byte adds, and its carry
  // selects the upper bytes stepped by the nibble increment above, whose low byte is then 0.
  function automatic reg_data_t saturating_add(reg_data_t value, logic [7:0] events);
    logic [8:0] low_sum;
    reg_data_t  stepped;

    low_sum = {1'b0, value[7:0]} + {1'b0, events};
    stepped = saturating_increment({value[REG_DATA_WIDTH-1:8], 8'hFF});
    if (!low_sum[8]) begin
      return {value[REG_DATA_WIDTH-1:8], low_sum[7:0]};
    end else if (&value[REG_DATA_WIDTH-1:8]) begin
      return '1;
    end
    return stepped | reg_data_t'(low_sum[7:0]);
  endfunction

  // TRACK_STATUS and SNAP_STATUS
  function automatic reg_data_t track_status_word(track_status_t status);
    reg_data_t value;
    value = '0;
    value[TRACK_RUNNING_BIT] = status.running;
    value[TRACK_ALARM_BIT] = status.alarm;
    value[TRACK_DRIFT_I_BIT] = status.kind.drift_i;
    value[TRACK_DRIFT_Q_BIT] = status.kind.drift_q;
    value[TRACK_SATURATE_BIT] = status.kind.saturate;
    value[TRACK_EPOCH_LSB+:TRACK_EPOCH_WIDTH] = status.epoch;
    value[TRACK_GENERATION_LSB+:TRACK_GEN_WIDTH] = status.generation;
    return value;
  endfunction

  function automatic reg_data_t counter_next(reg_data_t count, reg_data_t count_plus_one,
                                             logic count_event, logic clear, logic load,
                                             reg_data_t load_value, reg_data_t load_value_plus_one);
    if (clear) begin
      return reg_data_t'(count_event);
    end else if (load) begin
      return count_event ? load_value_plus_one : load_value;
    end else if (count_event) begin
      return count_plus_one;
    end
    return count;
  endfunction

  // Decoded address
  typedef enum logic [3:0] {
    REGION_GLOBAL = 4'd0,
    REGION_QCFG = 4'd1,
    REGION_GROUP = 4'd2,
    REGION_COUNTER = 4'd3,
    REGION_QSTATUS = 4'd4,
    REGION_INSTR = 4'd5,
    REGION_KERNEL = 4'd6,
    REGION_FF = 4'd7,
    REGION_FF_ENTRY = 4'd8,
    REGION_TRACK = 4'd9,
    REGION_TRACE = 4'd10,
    REGION_NONE = 4'd15
  } region_e;

  typedef struct packed {
    region_e region;
    qubit_id_t index;
    reg_offset_t offset;
  } reg_access_t;

  typedef struct packed {
    reg_access_t access;
    logic [1:0] resp;
  } reg_decode_t;

  // A trace window write reaches no RAM, but it holds back window reads like the others
  function automatic logic is_window(region_e region);
    return (region == REGION_INSTR) || (region == REGION_KERNEL) || (region == REGION_FF_ENTRY) ||
           (region == REGION_TRACE);
  endfunction

  // TRACE_CTRL and TRACE_STATUS, then the four registers of each bin
  function automatic logic trace_mapped(reg_offset_t offset);
    return (offset == REG_TRACE_CTRL) || (offset == REG_TRACE_STATUS) ||
           ((offset >= REG_TRACE_COUNT0) && (offset <= REG_TRACE_MISMATCH1));
  endfunction

  function automatic logic global_mapped(reg_offset_t offset);
    if (trace_mapped(offset)) begin
      return 1'b1;
    end
    case (offset)
      REG_ID, REG_VERSION, REG_CONFIG, REG_SCRATCH, REG_CMD,
      REG_TB_SOURCE, REG_TB_PERIOD, REG_TB_REPEAT, REG_TB_CMD, REG_TB_STATUS,
      REG_NOW_LO, REG_NOW_HI, REG_SHOT_NUMBER, REG_ROTATION,
      REG_STREAM_CTRL, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE,
      REG_STREAM_HEAD, REG_STREAM_TAIL, REG_STREAM_STATUS, REG_DROP_COUNT,
      REG_ERROR_CAUSE, REG_ERROR_QUBIT, REG_INT_STATUS, REG_INT_ENABLE,
      REG_GROUP_HALTED, REG_QUBIT_IDLE,
      REG_DEC_CTRL, REG_DEC_MASK, REG_DEC_HERALD, REG_DEC_DROP_COUNT, REG_DEC_SEQ, REG_DEC_STATUS:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // The snapshot block leaves a gap at 0x00C
  function automatic logic track_mapped(reg_offset_t offset);
    return (offset <= SNAP_B2_C) && (offset != 12'h00C);
  endfunction

  // Index of a qubit or group block: the address bits above the block stride
  function automatic logic [11:0] block_number(logic [11:0] low, int unsigned stride);
    return low >> $clog2(stride);
  endfunction

  function automatic reg_offset_t block_offset(logic [11:0] low, int unsigned stride);
    return low & 12'(stride - 1) & 12'hFFC;
  endfunction

  // Address decode shared by the read and write paths. A word that no register occupies gives
  // DECERR, and so does the block of a qubit or group that this build does not have. Every build
  // has all the feedforward tables. A failed access carries REGION_NONE, so no block acts on it.
  function automatic reg_decode_t decode(reg_addr_t addr, int unsigned num_qubits);
    reg_access_t access;
    logic [1:0] resp;
    logic [11:0] number;
    int unsigned instances;
    logic mapped;

    access.region = REGION_NONE;
    access.index = '0;
    access.offset = '0;
    number = '0;
    instances = num_qubits;
    mapped = 1'b0;

    if (addr[17:12] == GLOBAL_BASE[17:12]) begin
      access.region = REGION_GLOBAL;
      access.offset = {addr[11:2], 2'b00};
      mapped = global_mapped(access.offset);
    end else if (addr[17:12] == QCFG_BASE[17:12]) begin
      access.region = REGION_QCFG;
      number = block_number(addr[11:0], QCFG_STRIDE);
      access.offset = block_offset(addr[11:0], QCFG_STRIDE);
      mapped = access.offset <= QCFG_SHELVE;
    end else if (addr[17:12] == GROUP_BASE[17:12]) begin
      access.region = REGION_GROUP;
      number = block_number(addr[11:0], GROUP_STRIDE);
      access.offset = block_offset(addr[11:0], GROUP_STRIDE);
      mapped = access.offset <= GROUP_WATCHDOG;
    end else if (addr[17:12] == COUNTER_BASE[17:12]) begin
      access.region = REGION_COUNTER;
      number = block_number(addr[11:0], COUNTER_STRIDE);
      access.offset = block_offset(addr[11:0], COUNTER_STRIDE);
      mapped = access.offset <= COUNTER_LRU;
    end else if (addr[17:12] == QSTATUS_BASE[17:12]) begin
      access.region = REGION_QSTATUS;
      number = block_number(addr[11:0], QSTATUS_STRIDE);
      access.offset = block_offset(addr[11:0], QSTATUS_STRIDE);
      mapped = access.offset <= QSTATUS_TRACK;
    end else if (addr[17:12] == FF_BASE[17:12]) begin
      access.region = REGION_FF;
      number = block_number(addr[11:0], FF_STRIDE);
      access.offset = block_offset(addr[11:0], FF_STRIDE);
      instances = FF_TABLES;
      mapped = 1'b1;
    end else if (addr[17:12] == TRACK_BASE[17:12]) begin
      access.region = REGION_TRACK;
      access.offset = {addr[11:2], 2'b00};
      mapped = track_mapped(access.offset);
    end else if (addr[17:16] == INSTR_BASE[17:16]) begin
      access.region = REGION_INSTR;
      number = 12'(addr[15:12]);
      access.offset = block_offset(addr[11:0], WINDOW_STRIDE);
      mapped = 1'b1;
    end else if (addr[17:16] == KERNEL_BASE[17:16]) begin
      access.region = REGION_KERNEL;
      number = 12'(addr[15:12]);
      access.offset = block_offset(addr[11:0], WINDOW_STRIDE);
      mapped = 1'b1;
    end else if (addr[17:14] == TRACE_BASE[17:14]) begin
      access.region = REGION_TRACE;
      number = 12'(addr[13:12]);
      access.offset = {addr[11:2], 2'b00};
      instances = TRACE_PAGES;
      mapped = 1'b1;
    end else if (addr[17:16] == FF_ENTRY_BASE[17:16]) begin
      access.region = REGION_FF_ENTRY;
      number = 12'(addr[15:10]);
      access.offset = block_offset(addr[11:0], FF_ENTRY_STRIDE);
      instances = FF_TABLES;
      mapped = 1'b1;
    end

    access.index = number[QUBIT_ID_WIDTH-1:0];
    if (32'(number) >= instances) begin
      mapped = 1'b0;
    end

    if (!mapped) begin
      access.region = REGION_NONE;
      resp = RESP_DECERR;
    end else if (addr[1:0] != 2'b00) begin
      access.region = REGION_NONE;
      resp = RESP_SLVERR;
    end else begin
      resp = RESP_OKAY;
    end
    return '{access : access, resp: resp};
  endfunction

endpackage
