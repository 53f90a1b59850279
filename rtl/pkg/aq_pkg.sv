// Shared widths, types and timing constants of Autun-QCU

// Some constants serve only the testbenches and the documentation
/* verilator lint_off UNUSEDPARAM */
package aq_pkg;

  // Build limits
  localparam int unsigned MAX_FEEDLINES = 2;
  localparam int unsigned MAX_QUBITS_PER_FEEDLINE = 8;
  localparam int unsigned MAX_QUBITS = MAX_FEEDLINES * MAX_QUBITS_PER_FEEDLINE;
  localparam int unsigned QUBIT_ID_WIDTH = 4;
  localparam int unsigned GROUP_ID_WIDTH = 4;

  // ADC samples
  localparam int unsigned SAMPLES_PER_WORD = 4;
  localparam int unsigned ADC_WIDTH = 12;
  localparam int unsigned ROTATION_WIDTH = 2;

  // Down-converter
  localparam int unsigned PHASE_WIDTH = 32;
  localparam int unsigned TABLE_INDEX_WIDTH = 10;
  localparam int unsigned TABLE_DEPTH = 256;
  localparam int unsigned CORRECTION_WIDTH = 8;
  localparam int unsigned LO_WIDTH = 16;
  localparam int unsigned DDC_WIDTH = 18;

  // Integrator and discriminator
  localparam int unsigned WEIGHT_WIDTH = 16;
  localparam int unsigned KERNEL_DEPTH = 1024;
  localparam int unsigned KERNEL_ADDR_WIDTH = 10;
  localparam int unsigned ACC_WIDTH = 48;
  localparam int unsigned IQ_WIDTH = 32;
  localparam int unsigned INTEG_SHIFT_WIDTH = 6;
  localparam int unsigned COEF_WIDTH = 16;
  localparam int unsigned THRESHOLD_SHIFT_WIDTH = 5;
  localparam int unsigned NUM_BOUNDARIES = 3;

  // Windows
  localparam int unsigned WINDOW_LEN_WIDTH = 11;
  localparam int unsigned MIN_WINDOW = 4;
  localparam int unsigned MAX_WINDOW = 1024;

  // Time and shots
  localparam int unsigned TIME_WIDTH = 48;
  localparam int unsigned TIMESTAMP_WIDTH = 24;
  localparam int unsigned SHOT_WIDTH = 32;
  localparam int unsigned SHOT_TAG_WIDTH = 4;
  localparam int unsigned MEAS_INDEX_WIDTH = 8;
  localparam int unsigned BRANCH_INDEX_WIDTH = 4;
  localparam logic [MEAS_INDEX_WIDTH-1:0] MEAS_INDEX_NONE = '1;

  // Sequencer
  localparam int unsigned INSTR_WIDTH = 48;
  localparam int unsigned INSTR_DEPTH = 512;
  localparam int unsigned PC_WIDTH = 9;
  localparam int unsigned OPCODE_WIDTH = 3;
  localparam int unsigned OPERAND_WIDTH = INSTR_WIDTH - OPCODE_WIDTH - TIMESTAMP_WIDTH;
  localparam int unsigned PULSE_ID_WIDTH = 8;
  localparam int unsigned NUM_LOOP_COUNTERS = 4;
  localparam int unsigned LOOP_COUNT_WIDTH = 10;

  // Operand bits of the later features. A flag whose feature is not built is a reserved bit.
  localparam int unsigned MEASURE_LRU_BIT = 12;
  localparam int unsigned MEASURE_SHELVE_BIT = 13;
  localparam int unsigned MEASURE_DEPLETE_BIT = 14;
  localparam int unsigned MEASURE_CAPTURE_BIT = 15;
  localparam int unsigned MEASURE_BIN_BIT = 16;
  localparam int unsigned ADVANCE_TABLE_BIT = 12;
  localparam int unsigned EXT_SUBOP_LSB = 18;
  localparam int unsigned EXT_SUBOP_WIDTH = 3;

  // Syndrome feedforward
  localparam int unsigned FF_TABLES = 4;
  localparam int unsigned FF_TABLE_WIDTH = 2;
  localparam int unsigned FF_MAX_SOURCES = 8;
  localparam int unsigned FF_SYNDROME_WIDTH = FF_MAX_SOURCES;
  localparam int unsigned FF_TABLE_DEPTH = 2 ** FF_SYNDROME_WIDTH;
  localparam int unsigned FF_CODE_WIDTH = 2;
  localparam int unsigned FF_ENTRY_WIDTH = MAX_QUBITS * FF_CODE_WIDTH;
  localparam int unsigned FF_PULSES = 3;

  // Centroid tracking. The shared boundary unit reads qubit q in the cycles where
  // NOW mod TRACK_PERIOD = q * TRACK_SLOT, and its set is complete TRACK_SET_LATENCY cycles later.
  localparam int unsigned NUM_CENTROIDS = 3;
  localparam int unsigned TRACK_SHIFT_WIDTH = 4;
  localparam int unsigned TRACK_PERIOD = 1024;
  localparam int unsigned TRACK_SLOT = TRACK_PERIOD / MAX_QUBITS;
  localparam int unsigned TRACK_SET_LATENCY = 40;
  localparam int unsigned TRACK_UPDATE_DEPTH = 4;
  localparam int unsigned TRACK_APPLY_DELAY = 2;
  localparam int unsigned TRACK_SNAP_DELAY = 1;
  localparam int unsigned TRACK_GEN_WIDTH = 8;
  localparam int unsigned TRACK_EPOCH_WIDTH = 8;

  // Conditional reset
  localparam int unsigned RETRY_WIDTH = 3;
  localparam int unsigned ATTEMPT_WIDTH = 4;
  localparam int unsigned SLOT_WIDTH = 16;
  localparam int unsigned LRU_COUNT_WIDTH = 4;

  // Resonator depletion
  localparam int unsigned DEPLETION_DELAY_WIDTH = 8;
  localparam int unsigned DEPLETION_DELAY_MAX = 2 ** DEPLETION_DELAY_WIDTH - 1;
  // Triggers between their window's last word and their port cycle, at the longest delay and the
  // shortest windows
  localparam int unsigned DEPLETION_PENDING = (DEPLETION_DELAY_MAX + 1) / MIN_WINDOW;

  // Shelving
  localparam int unsigned SHELVE_LEAD_WIDTH = 8;

  // Decoder port
  localparam int unsigned DECODER_DATA_WIDTH = 128;
  localparam int unsigned DECODER_SEQ_WIDTH = 16;
  localparam int unsigned DECODER_QUEUE_DEPTH = 2;
  localparam int unsigned DECODER_FIFO_DEPTH = 32;
  localparam int unsigned DECODER_LATENCY = 3;
  localparam int unsigned DECODER_LATENCY_LIMIT = 4;

  // Trace averaging. Entries are kept four to a RAM word, and N windows per bin of sums of
  // 18-bit samples fit 32 bits (2^17 x 2^14 = 2^31).
  localparam int unsigned TRACE_BINS = 2;
  localparam int unsigned TRACE_ENTRIES = MAX_WINDOW;
  localparam int unsigned TRACE_ENTRY_WIDTH = 10;
  localparam int unsigned TRACE_WORD_ENTRIES = 4;
  localparam int unsigned TRACE_SUM_WIDTH = 32;
  localparam int unsigned TRACE_MAX_WINDOWS = 16384;
  localparam int unsigned TRACE_COUNT_WIDTH = 15;
  localparam int unsigned TRACE_EVENT_WIDTH = 16;
  // Host window address: Q word select, entry, bin
  localparam int unsigned TRACE_ADDR_WIDTH = 1 + TRACE_ENTRY_WIDTH + 1;

  // Host side
  localparam int unsigned REG_ADDR_WIDTH = 18;
  localparam int unsigned REG_DATA_WIDTH = 32;
  localparam int unsigned AXI_ADDR_WIDTH = 40;
  localparam int unsigned AXI_DATA_WIDTH = 128;
  localparam int unsigned AXI_ID_WIDTH = 4;
  localparam int unsigned RECORD_WIDTH = 256;
  localparam int unsigned RECORD_FIFO_DEPTH = 128;
  // Beat 1 of a full record up to its last field, the tracking alarm in word 2 bit 16
  localparam int unsigned RECORD_SECOND_WIDTH = 2 * IQ_WIDTH + 17;
  localparam int unsigned STREAM_MAX_BURSTS = 16;
  localparam int unsigned SEQ_WIDTH = 24;
  localparam int unsigned COUNTER_WIDTH = 32;
  localparam int unsigned RING_SIZE_WIDTH = 5;

  // Pipeline depths, in cycles from a unit's input to its output
  localparam int unsigned ADC_IF_DEPTH = 2;
  localparam int unsigned NCO_DEPTH = 5;
  localparam int unsigned DDC_DEPTH = 4;
  localparam int unsigned INTEG_MAC_DEPTH = 3;
  localparam int unsigned INTEG_ROUND_DEPTH = 2;
  localparam int unsigned INTEG_DEPTH = INTEG_MAC_DEPTH + INTEG_ROUND_DEPTH;
  localparam int unsigned DISC_DEPTH = 5;
  localparam int unsigned FEEDBACK_DEPTH = 3;
  localparam int unsigned ENGINE_DEPTH = 2;
  localparam int unsigned FEEDFORWARD_DEPTH = 3;
  localparam int unsigned DRIVE_DEPTH = 2;

  // Control-side delays
  localparam int unsigned LANE_ISSUE_DEPTH = 1;
  localparam int unsigned ENGINE_REQ_DEPTH = 1;
  localparam int unsigned WINDOW_LEAD = 4;
  localparam int unsigned REFETCH_GAP = 6;
  localparam int unsigned STROBE_GAP = 2;
  localparam int unsigned RELEASE_GAP = 2;
  localparam int unsigned TRIG_CAPTURE_LATENCY = 2;
  localparam int unsigned BARRIER_LATENCY = 2;
  localparam int unsigned ENGINE_LATENCY = ENGINE_DEPTH;

  // Derived latencies
  localparam int unsigned RESULT_LATENCY =
      ADC_IF_DEPTH + DDC_DEPTH + INTEG_DEPTH + DISC_DEPTH + FEEDBACK_DEPTH;
  localparam int unsigned FEEDBACK_LATENCY = RESULT_LATENCY + ENGINE_DEPTH + DRIVE_DEPTH;
  // Every lane trigger (PLAY and FEEDFORWARD) waits out the feedforward lookup, so lane triggers
  // leave in act order and never meet each other at the port
  localparam int unsigned PLAY_LATENCY = LANE_ISSUE_DEPTH + FEEDFORWARD_DEPTH + DRIVE_DEPTH;
  localparam int unsigned PLAY_LATENCY_LIMIT = 8;
  localparam int unsigned FEEDFORWARD_LATENCY = RESULT_LATENCY + PLAY_LATENCY;
  localparam int unsigned MEAS_LEAD = LANE_ISSUE_DEPTH + ENGINE_REQ_DEPTH + WINDOW_LEAD;
  // The shelve plays PLAY_LATENCY after the act, and the window must not open before A + MEAS_LEAD,
  // which the budget check below holds
  localparam int unsigned SHELVE_LEAD_MIN = 1;
  localparam int unsigned FEEDBACK_LIMIT = 32;
  localparam int unsigned GROUP_MARGIN_LIMIT = 32;

  // Trace unit: port cycle of a window word to its sample at the tap, where a window's first
  // sample is tested, and tap cycle of a window's last added sample to the last cycle of BUSY
  localparam int unsigned TRACE_TAP_LATENCY = ADC_IF_DEPTH + DDC_DEPTH + 1;
  localparam int unsigned TRACE_ADD_DEPTH = 6;

  // Enough in-flight windows to cover the result path at the shortest window
  localparam int unsigned MEAS_INFLIGHT = (RESULT_LATENCY + MEAS_LEAD) / MIN_WINDOW + 2;

  // Basic types
  typedef logic signed [ADC_WIDTH-1:0] adc_sample_t;
  typedef logic signed [LO_WIDTH-1:0] lo_t;
  typedef logic signed [DDC_WIDTH-1:0] ddc_t;
  typedef logic signed [WEIGHT_WIDTH-1:0] weight_t;
  typedef logic signed [IQ_WIDTH-1:0] iq_t;
  typedef logic signed [COEF_WIDTH-1:0] coef_t;
  typedef logic [TIME_WIDTH-1:0] time_t;
  typedef logic [TIMESTAMP_WIDTH-1:0] timestamp_t;
  typedef logic [SHOT_WIDTH-1:0] shot_t;
  typedef logic [QUBIT_ID_WIDTH-1:0] qubit_id_t;
  typedef logic [GROUP_ID_WIDTH-1:0] group_id_t;
  typedef logic [PC_WIDTH-1:0] pc_t;
  typedef logic [PULSE_ID_WIDTH-1:0] pulse_id_t;
  typedef logic [WINDOW_LEN_WIDTH-1:0] window_len_t;
  typedef logic [KERNEL_ADDR_WIDTH-1:0] kernel_addr_t;
  typedef logic [FF_TABLE_WIDTH-1:0] ff_table_t;
  typedef logic [FF_SYNDROME_WIDTH-1:0] ff_syndrome_t;
  typedef logic [FF_ENTRY_WIDTH-1:0] ff_entry_t;

  // One converter word as it arrives, sample 0 first in time
  typedef struct packed {
    logic [SAMPLES_PER_WORD-1:0] overrange;
    adc_sample_t [SAMPLES_PER_WORD-1:0] samples;
  } adc_word_t;

  typedef struct packed {
    logic signed [DDC_WIDTH-1:0] q;
    logic signed [DDC_WIDTH-1:0] i;
  } ddc_sample_t;

  typedef struct packed {
    weight_t q;
    weight_t i;
  } kernel_word_t;

  // Qubit states
  typedef enum logic [1:0] {
    STATE_GROUND = 2'd0,
    STATE_EXCITED = 2'd1,
    STATE_LEAKAGE = 2'd2,
    STATE_AMBIGUOUS = 2'd3
  } qstate_e;

  // Identity of a measurement, carried from window request to result
  typedef struct packed {
    logic shelved;
    logic herald;
    logic [SHOT_TAG_WIDTH-1:0] shot;
    logic [MEAS_INDEX_WIDTH-1:0] index;
  } meas_tag_t;

  // Trace capture flags of a window, clear in herald windows
  typedef struct packed {
    logic capture;
    logic bin;
  } trace_tag_t;

  // Per-qubit window request
  typedef struct packed {
    trace_tag_t  trace;
    window_len_t length;
    meas_tag_t   tag;
  } window_req_t;

  // Per-qubit sample tag, valid only while in_window is set. The trace flags and the window
  // length ride along so the trace unit decides at the first sample.
  typedef struct packed {
    trace_tag_t trace;
    window_len_t length;
    logic in_window;
    logic first;
    logic last;
    logic fault;
    kernel_addr_t index;
    meas_tag_t tag;
  } window_tag_t;

  typedef struct packed {
    iq_t i;
    iq_t q;
    logic adc_fault;
    window_len_t length;
    meas_tag_t tag;
  } integ_result_t;

  // A shelved window reports its physical class through the shelve map. Only the tracker takes
  // the physical class.
  typedef struct packed {
    qstate_e state;
    qstate_e physical;
    iq_t i;
    iq_t q;
    logic adc_fault;
    window_len_t length;
    meas_tag_t tag;
  } result_t;

  // Centroid tracking
  typedef logic [TRACK_GEN_WIDTH-1:0] track_gen_t;
  typedef logic [TRACK_EPOCH_WIDTH-1:0] track_epoch_t;

  // One centroid, indexed by its class (STATE_GROUND, STATE_EXCITED, STATE_LEAKAGE)
  typedef struct packed {
    iq_t q;
    iq_t i;
  } centroid_t;

  // The nine coefficients the discriminator of one qubit uses
  typedef struct packed {
    coef_t [NUM_BOUNDARIES-1:0] c;
    coef_t [NUM_BOUNDARIES-1:0] b;
    coef_t [NUM_BOUNDARIES-1:0] a;
  } boundary_set_t;

  typedef struct packed {
    logic saturate;
    logic drift_q;
    logic drift_i;
  } track_alarm_t;

  // Tracking state of one qubit as the host sees it
  typedef struct packed {
    track_gen_t generation;
    track_epoch_t epoch;
    track_alarm_t kind;
    logic alarm;
    logic running;
  } track_status_t;

  // Snapshot of one qubit, taken in one cycle
  typedef struct packed {
    boundary_set_t boundaries;
    centroid_t [NUM_CENTROIDS-1:0] centroid;
    logic [31:0] time_low;
    track_status_t status;
    qubit_id_t qubit;
  } track_snap_t;

  // Entry of the feedback network kept per source, with the source lane's whole shot number
  typedef struct packed {
    qstate_e state;
    logic adc_fault;
    shot_t shot;
    logic [MEAS_INDEX_WIDTH-1:0] index;
  } feedback_entry_t;

  // Shot error causes, one bit each
  typedef struct packed {
    logic exhausted;
    logic halt;
    logic late;
    logic channel;
    logic state;
    logic timeout;
    logic adc;
  } cause_t;

  localparam int unsigned CAUSE_WIDTH = $bits(cause_t);

  // Group halt causes
  typedef enum logic [2:0] {
    HALT_NONE = 3'd0,
    HALT_OPCODE = 3'd1,
    HALT_RESERVED = 3'd2,
    HALT_WINDOW = 3'd3,
    HALT_TARGET = 3'd4,
    HALT_RUNOFF = 3'd5,
    HALT_WATCHDOG = 3'd6
  } halt_cause_e;

  // Instruction set
  typedef enum logic [OPCODE_WIDTH-1:0] {
    OP_WAIT = 3'd0,
    OP_PLAY = 3'd1,
    OP_MEASURE = 3'd2,
    OP_BRANCH = 3'd3,
    OP_COUNT = 3'd4,
    OP_BARRIER = 3'd5,
    OP_ADVANCE = 3'd6,
    OP_EXT = 3'd7
  } opcode_e;

  // Sub-opcodes of OP_EXT in operand bits 20:18
  typedef enum logic [EXT_SUBOP_WIDTH-1:0] {
    EXT_FEEDFORWARD = 3'd0
  } ext_subop_e;

  typedef struct packed {
    logic [OPCODE_WIDTH-1:0] opcode;
    timestamp_t timestamp;
    logic [OPERAND_WIDTH-1:0] operands;
  } instr_t;

  typedef enum logic {
    MEAS_PLAIN = 1'b0,
    MEAS_RESET = 1'b1
  } meas_mode_e;

  // Lane to engine
  typedef struct packed {
    window_len_t length;
    meas_mode_e mode;
    logic lru;
    logic shelve;
    logic deplete;
    logic capture;
    logic bin;
    logic [MEAS_INDEX_WIDTH-1:0] index;
  } meas_req_t;

  // Window kinds of a reset engine
  typedef enum logic [1:0] {
    WINDOW_PLAIN  = 2'd0,
    WINDOW_RESET  = 2'd1,
    WINDOW_HERALD = 2'd2
  } window_kind_e;

  // A window in a reset engine's in-flight list, apart from its due cycle
  typedef struct packed {
    window_kind_e kind;
    logic lru;
    meas_tag_t tag;
  } engine_window_t;

  // Lane capture request to the feedback network
  typedef struct packed {
    qubit_id_t source;
    shot_t shot;
    logic [MEAS_INDEX_WIDTH-1:0] index;
  } capture_req_t;

  typedef struct packed {
    logic hit;
    qstate_e state;
    logic adc_fault;
  } capture_rsp_t;

  // Feedforward lookup of a lane, with the index it expects from every source (base + i)
  typedef struct packed {
    ff_table_t table_id;
    shot_t shot;
    logic [MAX_QUBITS-1:0][MEAS_INDEX_WIDTH-1:0] index;
  } ff_req_t;

  // Settings of one feedforward table
  typedef struct packed {
    logic enable;
    logic [MAX_QUBITS-1:0] mask;
    logic [2**$bits(qstate_e)-1:0] states;
  } ff_table_cfg_t;

  // Drive request from lane or engine
  typedef struct packed {
    pulse_id_t pulse;
    logic phase_reset;
  } drive_req_t;

  // Records
  typedef enum logic [1:0] {
    REC_MEASURE = 2'd0,
    REC_RESET = 2'd1,
    REC_SHOT_ERROR = 2'd2,
    REC_HALT = 2'd3
  } record_type_e;

  typedef struct packed {
    record_type_e kind;
    qubit_id_t qubit;
    shot_t shot;
    time_t timestamp;
    qstate_e state;
    qstate_e herald_state;
    logic [ATTEMPT_WIDTH-1:0] attempts;
    logic leakage_seen;
    logic heralded;
    cause_t causes;
    logic discard;
    iq_t i;
    iq_t q;
    logic [LRU_COUNT_WIDTH-1:0] lru_count;
    logic shelved;
    track_epoch_t epoch;
    logic track_alarm;
  } record_desc_t;

  // Counter events per qubit
  typedef struct packed {
    logic lru;
    logic discard;
    logic leakage;
    logic herald_fail;
    logic attempt;
  } counter_event_t;

  // Active per-qubit configuration
  typedef struct packed {
    logic [PHASE_WIDTH-1:0] nco_freq;
    logic [PHASE_WIDTH-1:0] nco_phase;
    logic [INTEG_SHIFT_WIDTH-1:0] integ_shift;
    coef_t [NUM_BOUNDARIES-1:0] disc_a;
    coef_t [NUM_BOUNDARIES-1:0] disc_b;
    coef_t [NUM_BOUNDARIES-1:0] disc_c;
    logic [THRESHOLD_SHIFT_WIDTH-1:0] disc_shift;
    pulse_id_t pi_pulse;
    pulse_id_t identity_pulse;
    pulse_id_t lru_pulse;
    pulse_id_t depletion_pulse;
    logic [DEPLETION_DELAY_WIDTH-1:0] depletion_delay;
    pulse_id_t shelve_pulse;
    pulse_id_t shelved_pi_pulse;
    logic [SHELVE_LEAD_WIDTH-1:0] shelve_lead;
    qstate_e [2**$bits(qstate_e)-1:0] shelve_map;
    pulse_id_t [FF_PULSES-1:0] ff_pulse;
    logic [SLOT_WIDTH-1:0] pulse_slot;
    logic [SLOT_WIDTH-1:0] settle;
    window_len_t herald_length;
    logic [RETRY_WIDTH-1:0] retry_limit;
    logic herald_enable;
    group_id_t group;
    logic track_enable;
    logic [TRACK_SHIFT_WIDTH-1:0] track_shift;
    window_len_t track_length;
    logic [IQ_WIDTH-1:0] track_limit_i;
    logic [IQ_WIDTH-1:0] track_limit_q;
    coef_t [NUM_BOUNDARIES-1:0] track_margin;
    centroid_t [NUM_CENTROIDS-1:0] track_ref;
  } qubit_cfg_t;

  // Shot sources of the timebase
  typedef enum logic [1:0] {
    SHOT_SOFTWARE = 2'd0,
    SHOT_EXTERNAL = 2'd1,
    SHOT_PERIODIC = 2'd2
  } shot_source_e;

  typedef struct packed {
    shot_source_e source;
    logic [31:0]  period;
    logic [31:0]  repetitions;
  } timebase_cfg_t;

  typedef struct packed {
    logic start;
    logic stop;
    logic soft_shot;
  } timebase_cmd_t;

  typedef struct packed {
    logic enable;
    logic full_mode;
    logic [AXI_ADDR_WIDTH-1:0] ring_base;
    logic [RING_SIZE_WIDTH-1:0] ring_size_log2;
    logic [31:0] tail;
  } stream_cfg_t;

  // Decoder port settings, as the registers hold them
  typedef struct packed {
    logic enable;
    logic [MAX_QUBITS-1:0] mask;
    logic [MAX_QUBITS-1:0] herald;
  } decoder_cfg_t;

  // Oldest window of a reset engine that the decoder port would report, for its halt beats
  typedef struct packed {
    logic valid;
    logic herald;
    logic shelved;
    logic [MEAS_INDEX_WIDTH-1:0] index;
  } decoder_pending_t;

  // One decoder beat, in the bit order of the port
  typedef struct packed {
    logic [DECODER_SEQ_WIDTH-1:0] seq;
    logic [6:0] reserved;
    logic halt;
    cause_t causes;
    logic shelved;
    logic herald;
    logic adc_fault;
    qstate_e state;
    logic [MEAS_INDEX_WIDTH-1:0] index;
    qubit_id_t qubit;
    shot_t shot;
    time_t timestamp;
  } decoder_beat_t;

  // Trace averaging settings, as TRACE_CTRL holds them. windows is N, 1 to TRACE_MAX_WINDOWS.
  typedef struct packed {
    logic arm;
    logic two_bins;
    qubit_id_t qubit;
    cause_t skip_mask;
    logic [TRACE_COUNT_WIDTH-1:0] windows;
  } trace_cfg_t;

  typedef struct packed {
    logic invalid;
    window_len_t length;
    logic [TRACE_COUNT_WIDTH-1:0] count;
    logic [TRACE_EVENT_WIDTH-1:0] tainted;
    logic [TRACE_EVENT_WIDTH-1:0] skipped;
    logic [TRACE_EVENT_WIDTH-1:0] mismatch;
  } trace_bin_status_t;

  typedef struct packed {
    logic armed;
    logic busy;
    logic done;
    trace_bin_status_t [TRACE_BINS-1:0] bin;
  } trace_status_t;

  // Latency rules of the plan, checked wherever aq_qcu elaborates
  function automatic bit latency_budget_ok();
    return (FEEDBACK_LATENCY <= FEEDBACK_LIMIT)
        && (RESULT_LATENCY + ENGINE_LATENCY + BARRIER_LATENCY <= GROUP_MARGIN_LIMIT)
        && (BARRIER_LATENCY <= 2)
        && (RESULT_LATENCY + PLAY_LATENCY <= FEEDBACK_LIMIT)
        && (PLAY_LATENCY <= PLAY_LATENCY_LIMIT)
        && (PLAY_LATENCY + SHELVE_LEAD_MIN >= MEAS_LEAD)
        && (DECODER_LATENCY <= DECODER_LATENCY_LIMIT)
        && ($bits(decoder_beat_t) == DECODER_DATA_WIDTH)
        && (TRACK_SLOT * MAX_QUBITS <= TRACK_PERIOD)
        && (TRACK_SET_LATENCY < TRACK_SLOT)
        && (TRACK_UPDATE_DEPTH <= MIN_WINDOW);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
