// Functional coverage of the top-level testbench, from the ports, the records and the case folder

module tb_cover
  import aq_pkg::*;
#(
    parameter int unsigned NumQubits = 16
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        awvalid_i,
    input logic                        awready_i,
    input logic [REG_ADDR_WIDTH-1:0]   awaddr_i,
    input logic                        wvalid_i,
    input logic                        wready_i,
    input logic [REG_DATA_WIDTH-1:0]   wdata_i,
    input logic                        bvalid_i,
    input logic                        bready_i,
    input logic [1:0]                  bresp_i,
    input logic                        m_awvalid_i,
    input logic                        m_awready_i,
    input logic [AXI_ADDR_WIDTH-1:0]   m_awaddr_i,
    input logic [7:0]                  m_awlen_i,
    input logic                        m_wvalid_i,
    input logic                        m_wready_i,
    input logic [AXI_DATA_WIDTH-1:0]   m_wdata_i,
    input logic                        m_bvalid_i,
    input logic                        m_bready_i,
    input logic [1:0]                  m_bresp_i,
    input logic                        arvalid_i,
    input logic                        arready_i,
    input logic [REG_ADDR_WIDTH-1:0]   araddr_i,
    input logic                        rvalid_i,
    input logic                        rready_i,
    input logic [REG_DATA_WIDTH-1:0]   rdata_i,
    input logic [1:0]                  rresp_i,
    input logic [NumQubits-1:0]        drive_valid_i,
    input logic [NumQubits-1:0][PULSE_ID_WIDTH-1:0] drive_pulse_i,
    input logic [NumQubits-1:0]        drive_ready_i,
    input logic [NumQubits-1:0]        readout_valid_i,
    input logic [NumQubits-1:0]        readout_ready_i,
    input logic                        dec_valid_i,
    input logic                        dec_ready_i,
    input int                          dec_kind_i
);

  import "DPI-C" function longint tb_reg_addr(
    input string name,
    input int index,
    input int element
  );
  import "DPI-C" function int tb_shelve_reset();

  localparam int unsigned InstrDepth = INSTR_DEPTH;
  localparam int unsigned BeatBytes = AXI_DATA_WIDTH / 8;
  localparam int unsigned MaxWindow = 1024;
  localparam int unsigned CauseAdc = 0;
  localparam int unsigned CauseTimeout = 1;
  localparam int unsigned CauseDrive = 3;
  localparam int unsigned CauseExhausted = 6;
  // Opcode bin values past the 3-bit opcodes
  localparam int OpFeedforward = 8;
  localparam int OpAdvanceTable = 9;
  localparam logic [20:0] FeedforwardReserved = 21'h03_FF0C;
  localparam logic [20:0] AdvanceTableReserved = 21'h1F_E00C;
  localparam logic [20:0] MeasureReserved = 21'h1F_8000;
  // Kinds of feedforward register
  localparam int FfNone = 0;
  localparam int FfCtrl = 1;
  localparam int FfMask = 2;
  localparam int FfStates = 3;
  localparam int FfEntry = 4;
  // Tracking status bits and record fields
  localparam int unsigned StatusKindLow = 2;
  localparam int unsigned EpochLow = 72;
  localparam int unsigned AlarmBit = 80;
  localparam int unsigned TraceDoneBit = 4;

  // Sampled values
  int opcode;
  int window_length;
  int cause_single;
  int cause_pair;
  int limit_attempts;
  int group_size;
  int state_class;
  int record_kind;
  int burst_length;
  int event_id;
  int corner;
  int lru_state;
  int lru_round;
  int lru_meeting;
  int lru_record;
  int lru_counter;
  int ff_code;
  int ff_miss;
  int ff_event;
  int ff_table;
  int ff_access;
  int track_boundary;
  int track_class;
  int track_alarm;
  int track_record;
  int track_gain;
  int track_copy;
  int depletion_delay;
  int depletion_window;
  int depletion_ready;
  int depletion_pending;
  int depletion_event;
  int shelve_window;
  int shelve_class;
  int shelve_event;
  int decoder_kind;
  int decoder_event;
  int trace_outcome;
  int trace_add;
  int trace_bin;
  int trace_event;
  int group_event;

  covergroup opcodes;
    opcode: coverpoint opcode {
      bins wait_stop = {OP_WAIT};
      bins play = {OP_PLAY};
      bins measure = {OP_MEASURE};
      bins branch = {OP_BRANCH};
      bins count = {OP_COUNT};
      bins barrier = {OP_BARRIER};
      bins advance = {OP_ADVANCE};
      bins undefined = {7};
      bins feedforward = {OpFeedforward};
      bins advance_table = {OpAdvanceTable};
    }
  endgroup

  // Cause bits from bit 0: adc, timeout, state, drive, late, halt, exhausted
  covergroup causes_alone;
    cause: coverpoint cause_single {
      bins adc = {1};
      bins timeout = {2};
      bins state = {4};
      bins drive = {8};
      bins late = {16};
      bins halt = {32};
      bins exhausted = {64};
    }
  endgroup

  // Pairs as 8 x lower bit + upper bit, both set in one record
  covergroup cause_pairs;
    pair: coverpoint cause_pair {
      bins adc_timeout = {1};
      bins adc_state = {2};
      bins adc_drive = {3};
      bins adc_late = {4};
      bins adc_halt = {5};
      bins adc_exhausted = {6};
      bins timeout_state = {10};
      bins timeout_drive = {11};
      bins timeout_late = {12};
      bins timeout_halt = {13};
      bins timeout_exhausted = {14};
      bins state_drive = {19};
      bins state_late = {20};
      bins state_halt = {21};
      bins state_exhausted = {22};
      bins drive_late = {28};
      bins drive_halt = {29};
      bins drive_exhausted = {30};
      bins late_halt = {37};
      bins late_exhausted = {38};
      bins halt_exhausted = {46};
    }
  endgroup

  // Heralded reset records as 16 x retry limit + attempts
  covergroup retries;
    limit_attempts: coverpoint limit_attempts {
      bins limit0_used1 = {1};
      bins limit1_used1 = {17};
      bins limit1_used2 = {18};
      bins limit2_used1 = {33};
      bins limit2_used2 = {34};
      bins limit2_used3 = {35};
      bins limit3_used1 = {49};
      bins limit3_used2 = {50};
      bins limit3_used3 = {51};
      bins limit3_used4 = {52};
      bins limit4_used1 = {65};
      bins limit4_used2 = {66};
      bins limit4_used3 = {67};
      bins limit4_used4 = {68};
      bins limit4_used5 = {69};
      bins limit5_used1 = {81};
      bins limit5_used2 = {82};
      bins limit5_used3 = {83};
      bins limit5_used4 = {84};
      bins limit5_used5 = {85};
      bins limit5_used6 = {86};
      bins limit6_used1 = {97};
      bins limit6_used2 = {98};
      bins limit6_used3 = {99};
      bins limit6_used4 = {100};
      bins limit6_used5 = {101};
      bins limit6_used6 = {102};
      bins limit6_used7 = {103};
      bins limit7_used1 = {113};
      bins limit7_used2 = {114};
      bins limit7_used3 = {115};
      bins limit7_used4 = {116};
      bins limit7_used5 = {117};
      bins limit7_used6 = {118};
      bins limit7_used7 = {119};
      bins limit7_used8 = {120};
    }
  endgroup

  covergroup groups;
    size: coverpoint group_size {
      bins one = {1};
      bins two = {2};
      bins four = {4};
      bins eight = {8};
    }
  endgroup

  covergroup records;
    state: coverpoint state_class {
      bins ground = {0};
      bins excited = {1};
      bins leakage = {2};
      bins ambiguous = {3};
    }
    kind: coverpoint record_kind {
      bins measure = {REC_MEASURE};
      bins reset = {REC_RESET};
      bins shot_error = {REC_SHOT_ERROR};
      bins halt = {REC_HALT};
    }
  endgroup

  covergroup windows;
    length: coverpoint window_length {
      bins shortest = {4};
      bins between = {[5:1023]};
      bins longest = {1024};
    }
  endgroup

  covergroup stream;
    burst: coverpoint burst_length {
      bins beats1 = {1};
      bins beats2 = {2};
      bins beats3 = {3};
      bins beats4 = {4};
      bins beats5 = {5};
      bins beats6 = {6};
      bins beats7 = {7};
      bins beats8 = {8};
      bins beats9 = {9};
      bins beats10 = {10};
      bins beats11 = {11};
      bins beats12 = {12};
      bins beats13 = {13};
      bins beats14 = {14};
      bins beats15 = {15};
      bins beats16 = {16};
    }
    event_id: coverpoint event_id {
      bins ring_wrap = {1};
      bins write_error = {2};
    }
  endgroup

  covergroup corners;
    corner: coverpoint corner {
      bins deadline_cycle = {1};
      bins retry_limit_zero = {2};
      bins overrange_last_sample = {3};
      bins overlapping_windows = {4};
      bins full_ring_discard = {5};
      bins restart_during_herald = {6};
    }
  endgroup

  // Plain measures with the LRU flag by the result behind their slot, 4 for a missing result
  covergroup lru_slots;
    state: coverpoint lru_state {
      bins ground = {0};
      bins excited = {1};
      bins leakage = {2};
      bins ambiguous = {3};
      bins missing = {4};
    }
  endgroup

  covergroup lru_rounds;
    round: coverpoint lru_round {
      bins first_decision = {1};
      bins herald = {2};
      bins exhausted_after_leakage = {3};
    }
  endgroup

  covergroup lru_drive;
    meeting: coverpoint lru_meeting {
      bins play_collision = {1};
      bins ready_low = {2};
    }
  endgroup

  covergroup lru_records;
    record: coverpoint lru_record {
      bins deferred_plain = {1};
    }
  endgroup

  covergroup lru_counters;
    counter: coverpoint lru_counter {
      bins saturated = {1};
    }
  endgroup

  // Feedforward triggers at the port by the code that picked their pulse
  covergroup ff_hits;
    code: coverpoint ff_code {
      bins identity = {0};
      bins ff1 = {1};
      bins ff2 = {2};
      bins ff3 = {3};
    }
  endgroup

  // Misses: a timeout in the records, and the kind the model found
  covergroup ff_misses;
    miss: coverpoint ff_miss {
      bins timeout = {1};
      bins absent = {2};
      bins stale = {3};
      bins disabled = {4};
    }
  endgroup

  covergroup ff_events;
    event_id: coverpoint ff_event {
      bins adc_mark = {1};
      bins deadline_cycle = {2};
      bins target_halt_in_flight = {3};
      bins play_next_cycle = {4};
      bins cross_group = {5};
    }
  endgroup

  covergroup ff_tables;
    table_hit: coverpoint ff_table {
      bins table0 = {0};
      bins table1 = {1};
      bins table2 = {2};
      bins table3 = {3};
    }
  endgroup

  // Host accesses to a table's mask, state set or entries by their response
  covergroup ff_host;
    access: coverpoint ff_access {
      bins refused_enabled = {1};
      bins refused_in_flight = {2};
      bins accepted_write = {3};
      bins accepted_read = {4};
      bins wide_mask_refused = {5};
    }
  endgroup

  // Snapshots that show a tracked set's coefficients on a boundary, values no host write holds
  covergroup track_boundaries;
    boundary: coverpoint track_boundary {
      bins boundary0 = {0};
      bins boundary1 = {1};
      bins boundary2 = {2};
    }
  endgroup

  // Snapshots that show a centroid away from every reference the host wrote for its class
  covergroup track_classes;
    moved: coverpoint track_class {
      bins ground = {STATE_GROUND};
      bins excited = {STATE_EXCITED};
      bins leakage = {STATE_LEAKAGE};
    }
  endgroup

  // Alarm kinds in a status read, live or in a snapshot
  covergroup track_alarms;
    kind: coverpoint track_alarm {
      bins drift_i = {0};
      bins drift_q = {1};
      bins saturated = {2};
    }
  endgroup

  covergroup track_records;
    record: coverpoint track_record {
      bins alarm = {1};
      bins epoch_wrap = {2};
    }
  endgroup

  // Centroid moves with the gain shift at either end, as the model found them
  covergroup track_gains;
    shift: coverpoint track_gain {
      bins zero = {0};
      bins fifteen = {15};
    }
  endgroup

  // Copies that meet a tracked set, as the model found them: one in the set's latency, one while
  // it is pending and one in its apply cycle
  covergroup track_copies;
    copy: coverpoint track_copy {
      bins in_latency = {1};
      bins pending = {2};
      bins apply_cycle = {3};
    }
  endgroup

  // Depletion triggers at the readout port by the delay that their qubit has applied
  covergroup depletion_delays;
    delay: coverpoint depletion_delay {
      bins zero = {0};
      bins one = {1};
      bins between = {[2:DEPLETION_DELAY_MAX-1]};
      bins longest = {DEPLETION_DELAY_MAX};
    }
  endgroup

  // Windows whose trigger reached the port, by the record of their measure
  covergroup depletion_windows;
    window: coverpoint depletion_window {
      bins plain = {1};
      bins first = {2};
      bins herald = {3};
    }
  endgroup

  covergroup depletion_readies;
    ready: coverpoint depletion_ready {
      bins low = {0};
      bins high = {1};
    }
  endgroup

  // Triggers of one qubit pending at once: windows whose last word has passed and whose trigger
  // has not, counted in each port cycle
  covergroup depletion_pendings;
    pending: coverpoint depletion_pending {
      bins single = {1};
      bins several = {[2:DEPLETION_PENDING-1]};
      bins most = {DEPLETION_PENDING};
    }
  endgroup

  // A halt or restart flush that cancelled a pending trigger, as the model found it
  covergroup depletion_events;
    event_id: coverpoint depletion_event {
      bins halt_pending = {1};
    }
  endgroup

  // Shelved windows by the full record of their measure: a plain measure, the first window of a
  // reset and, when the reset used a round, its herald windows
  covergroup shelve_windows;
    window: coverpoint shelve_window {
      bins plain = {1};
      bins first = {2};
      bins herald = {3};
    }
  endgroup

  // Shelved windows by their physical class, so by the map entry that reported them, as the model
  // found them
  covergroup shelve_maps;
    entry: coverpoint shelve_class {
      bins ground = {STATE_GROUND};
      bins excited = {STATE_EXCITED};
      bins leakage = {STATE_LEAKAGE};
      bins ambiguous = {STATE_AMBIGUOUS};
    }
  endgroup

  // Shelving events as the model found them: shelved_pi at the port, a shelve dropped for a low
  // ready, a lane's shelve dropped for an engine trigger in its port cycle, a shelved request late
  // for the previous window, and a herald shelve withheld after a shot error
  covergroup shelve_events;
    event_id: coverpoint shelve_event {
      bins pi_played = {1};
      bins dropped_ready = {2};
      bins dropped_engine = {3};
      bins late = {4};
      bins withheld = {5};
    }
  endgroup

  opcodes opcodes_seen = new();
  causes_alone causes_alone_seen = new();
  cause_pairs cause_pairs_seen = new();
  retries retries_seen = new();
  groups groups_seen = new();
  records records_seen = new();
  windows windows_seen = new();
  stream stream_seen = new();
  corners corners_seen = new();
  lru_slots lru_slots_seen = new();
  lru_rounds lru_rounds_seen = new();
  lru_drive lru_drive_seen = new();
  lru_records lru_records_seen = new();
  lru_counters lru_counters_seen = new();
  ff_hits ff_hits_seen = new();
  ff_misses ff_misses_seen = new();
  ff_events ff_events_seen = new();
  ff_tables ff_tables_seen = new();
  ff_host ff_host_seen = new();
  track_boundaries track_boundaries_seen = new();
  track_classes track_classes_seen = new();
  track_alarms track_alarms_seen = new();
  track_records track_records_seen = new();
  track_gains track_gains_seen = new();
  track_copies track_copies_seen = new();
  depletion_delays depletion_delays_seen = new();
  depletion_windows depletion_windows_seen = new();
  depletion_readies depletion_readies_seen = new();
  depletion_pendings depletion_pendings_seen = new();
  depletion_events depletion_events_seen = new();
  shelve_windows shelve_windows_seen = new();
  shelve_maps shelve_maps_seen = new();
  shelve_events shelve_events_seen = new();

  // Decoder port
  covergroup decoder_beats;
    kind: coverpoint decoder_kind {
      bins plain = {1};
      bins first = {2};
      bins herald = {3};
      bins halt = {4};
    }
  endgroup

  covergroup decoder_events;
    event_id: coverpoint decoder_event {
      bins herald_off = {1};
      bins queue_full = {2};
      bins fifo_full = {3};
      bins sixteen_results = {4};
      bins ready_low_waiting = {5};
    }
  endgroup

  decoder_beats decoder_beats_seen = new();
  decoder_events decoder_events_seen = new();

  // Trace averaging: capture outcomes, adds and bins at the trace unit's ports, the done
  // interrupt at the host's
  covergroup trace_outcomes;
    outcome: coverpoint trace_outcome {
      bins added = {1};
      bins skipped = {2};
      bins mismatch = {3};
      bins full = {4};
      bins tainted = {5};
      bins invalid = {6};
    }
  endgroup

  // Adds by the bin's first window and later ones, a read of a word that takes a newer copy than
  // the RAM's, and a write that meets a read and waits in the write buffer
  covergroup trace_adds;
    add: coverpoint trace_add {
      bins first_write = {1};
      bins later_window = {2};
      bins forwarding = {3};
      bins write_buffer = {4};
    }
  endgroup

  covergroup trace_bins;
    added: coverpoint trace_bin {
      bins bin0 = {0};
      bins bin1 = {1};
    }
  endgroup

  covergroup trace_events;
    event_id: coverpoint trace_event {
      bins done = {1};
      bins done_interrupt = {2};
    }
  endgroup

  trace_outcomes trace_outcomes_seen = new();
  trace_adds trace_adds_seen = new();
  trace_bins trace_bins_seen = new();
  trace_events trace_events_seen = new();

  // Group events from the property checks bound into the design
  covergroup group_events;
    event_id: coverpoint group_event {
      bins restart_dropped = {1};
    }
  endgroup

  group_events group_events_seen = new();

  // Register addresses
  longint retry_addr[NumQubits];
  longint group_addr[NumQubits];
  longint herald_addr[NumQubits];
  longint apply_addr[NumQubits];
  longint command_addr[NumQubits];
  longint instr_addr[NumQubits];
  longint pulse_addr[NumQubits];
  longint lru_counter_addr[NumQubits];
  longint timing_addr[NumQubits];
  longint depletion_addr[NumQubits];
  longint shelve_addr[NumQubits];
  longint command_global_addr;
  longint stream_ctrl_addr;
  longint ring_base_low_addr;
  longint ring_base_high_addr;
  longint ring_size_addr;
  longint int_status_addr;
  longint ff_pulse_addr[NumQubits];
  longint ff_ctrl_addr[FF_TABLES];
  longint ff_mask_addr[FF_TABLES];
  longint ff_states_addr[FF_TABLES];
  longint ff_entry_addr[FF_TABLES];
  longint ff_entry_stride;
  longint boundary_ab_addr[NumQubits][NUM_BOUNDARIES];
  longint boundary_c_addr[NumQubits][NUM_BOUNDARIES];
  longint reference_i_addr[NumQubits][NUM_CENTROIDS];
  longint reference_q_addr[NumQubits][NUM_CENTROIDS];
  longint track_status_addr[NumQubits];
  longint snap_addr;
  longint snap_status_addr;
  longint snap_centroid_i_addr[NUM_CENTROIDS];
  longint snap_centroid_q_addr[NUM_CENTROIDS];
  longint snap_boundary_ab_addr[NUM_BOUNDARIES];
  longint snap_boundary_c_addr[NUM_BOUNDARIES];

  initial begin
    for (int q = 0; q < NumQubits; q++) begin
      retry_addr[q] = tb_reg_addr("QCFG_RETRY", q, 0);
      group_addr[q] = tb_reg_addr("QCFG_GROUP", q, 0);
      herald_addr[q] = tb_reg_addr("QCFG_HERALD", q, 0);
      apply_addr[q] = tb_reg_addr("QCFG_APPLY", q, 0);
      command_addr[q] = tb_reg_addr("GROUP_CMD", q, 0);
      instr_addr[q] = tb_reg_addr("INSTR_LO", q, 0);
      pulse_addr[q] = tb_reg_addr("QCFG_PULSE", q, 0);
      lru_counter_addr[q] = tb_reg_addr("COUNTER_LRU", q, 0);
      timing_addr[q] = tb_reg_addr("QCFG_TIMING", q, 0);
      depletion_addr[q] = tb_reg_addr("QCFG_DEPLETION", q, 0);
      shelve_addr[q] = tb_reg_addr("QCFG_SHELVE", q, 0);
      ff_pulse_addr[q] = tb_reg_addr("QCFG_FF_PULSE", q, 0);
      track_status_addr[q] = tb_reg_addr("QSTATUS_TRACK", q, 0);
      for (int k = 0; k < int'(NUM_BOUNDARIES); k++) begin
        boundary_ab_addr[q][k] = tb_reg_addr("QCFG_BOUNDARY_AB", q, k);
        boundary_c_addr[q][k] = tb_reg_addr("QCFG_BOUNDARY_C", q, k);
      end
      for (int j = 0; j < int'(NUM_CENTROIDS); j++) begin
        reference_i_addr[q][j] = tb_reg_addr("QCFG_REF_I", q, j);
        reference_q_addr[q][j] = tb_reg_addr("QCFG_REF_Q", q, j);
      end
    end
    snap_addr = tb_reg_addr("TRACK_SNAP", 0, 0);
    snap_status_addr = tb_reg_addr("SNAP_STATUS", 0, 0);
    for (int k = 0; k < int'(NUM_BOUNDARIES); k++) begin
      snap_boundary_ab_addr[k] = tb_reg_addr("SNAP_BOUNDARY_AB", 0, k);
      snap_boundary_c_addr[k] = tb_reg_addr("SNAP_BOUNDARY_C", 0, k);
    end
    for (int j = 0; j < int'(NUM_CENTROIDS); j++) begin
      snap_centroid_i_addr[j] = tb_reg_addr("SNAP_CENTROID_I", 0, j);
      snap_centroid_q_addr[j] = tb_reg_addr("SNAP_CENTROID_Q", 0, j);
    end
    for (int t = 0; t < FF_TABLES; t++) begin
      ff_ctrl_addr[t] = tb_reg_addr("FF_CTRL", t, 0);
      ff_mask_addr[t] = tb_reg_addr("FF_MASK", t, 0);
      ff_states_addr[t] = tb_reg_addr("FF_STATES", t, 0);
      ff_entry_addr[t] = tb_reg_addr("FF_ENTRY", t, 0);
    end
    ff_entry_stride = tb_reg_addr("FF_ENTRY", 0, 1) - tb_reg_addr("FF_ENTRY", 0, 0);
    command_global_addr = tb_reg_addr("REG_CMD", 0, 0);
    stream_ctrl_addr = tb_reg_addr("REG_STREAM_CTRL", 0, 0);
    ring_base_low_addr = tb_reg_addr("REG_RING_BASE_LO", 0, 0);
    ring_base_high_addr = tb_reg_addr("REG_RING_BASE_HI", 0, 0);
    ring_size_addr = tb_reg_addr("REG_RING_SIZE", 0, 0);
    int_status_addr = tb_reg_addr("REG_INT_STATUS", 0, 0);
  end

  // Programmed state, as the host wrote it
  int retry_shadow[NumQubits];
  int retry_active[NumQubits];
  int group_shadow[NumQubits];
  int group_active[NumQubits];
  logic [31:0] instr_low[NumQubits][InstrDepth];
  logic [31:0] pulse_shadow[NumQubits];
  logic [31:0] pulse_active[NumQubits];
  logic [31:0] timing_shadow[NumQubits];
  logic [31:0] timing_active[NumQubits];
  logic [31:0] herald_shadow[NumQubits];
  logic [31:0] herald_active[NumQubits];
  int delay_shadow[NumQubits];
  int delay_active[NumQubits];
  int lead_shadow[NumQubits];
  int lead_active[NumQubits];
  // Measures with the DEPLETE flag of each program by window length, with the length at each PC.
  // Resets with the SHELVE flag count apart, because their rounds are a lead longer
  int deplete_plain_count[NumQubits][MaxWindow+1];
  int deplete_reset_count[NumQubits][MaxWindow+1];
  int deplete_shelved_count[NumQubits][MaxWindow+1];
  int deplete_plain_at[NumQubits][InstrDepth];
  int deplete_reset_at[NumQubits][InstrDepth];
  int deplete_shelved_at[NumQubits][InstrDepth];
  // Depletion triggers by the last word of their window, the ends that a record of a window with
  // the flag looks for, and the port cycles whose pending count is still open
  bit readout_end[NumQubits][longint];
  int wanted_end[NumQubits][longint];
  longint pending_ports[NumQubits][$];
  // LRU measures of each program by window length, with the length at each PC
  int lru_plain_count[NumQubits][MaxWindow+1];
  int lru_reset_count[NumQubits][MaxWindow+1];
  int lru_plain_at[NumQubits][InstrDepth];
  int lru_reset_at[NumQubits][InstrDepth];
  bit full_mode;
  logic [63:0] ring_base;
  longint ring_size;
  longint lru_loaded[NumQubits];
  longint lru_taken[NumQubits];
  logic [PULSE_ID_WIDTH:0] port_log[NumQubits][longint];
  int port_faults[NumQubits];
  logic [31:0] ff_pulse_shadow[NumQubits];
  logic [31:0] ff_pulse_active[NumQubits];
  bit ff_enabled[FF_TABLES];
  longint ff_port[NumQubits];
  // What each program holds that tells a lookup's trigger and causes apart: the opcode bin value
  // and the PLAY pulse at each PC, whether a measure there can make the engine trigger, and counts
  int op_at[NumQubits][InstrDepth];
  int play_at[NumQubits][InstrDepth];
  bit engine_at[NumQubits][InstrDepth];
  int feedforward_count[NumQubits];
  int branch_count[NumQubits];
  int measure_count[NumQubits];
  int engine_count[NumQubits];
  int play_count[NumQubits][1<<PULSE_ID_WIDTH];
  int table_at[NumQubits][InstrDepth];
  int table_count[NumQubits][FF_TABLES];
  logic [MAX_QUBITS-1:0] ff_mask[FF_TABLES];
  // Every value the host wrote since reset to a qubit's boundaries and references, reset value
  // included, so a snapshot value outside them can only come from the tracker
  bit host_ab[NumQubits][NUM_BOUNDARIES][longint];
  bit host_c[NumQubits][NUM_BOUNDARIES][longint];
  bit host_reference_i[NumQubits][NUM_CENTROIDS][longint];
  bit host_reference_q[NumQubits][NUM_CENTROIDS][longint];
  // Qubit of the snapshot the registers hold, -1 for none, and the last epoch in its records
  int snap_qubit;
  bit snap_write_open;
  int record_epoch[NumQubits];

  task automatic reset_programmed();
    for (int q = 0; q < NumQubits; q++) begin
      retry_shadow[q] = 0;
      retry_active[q] = 0;
      group_shadow[q] = q;
      group_active[q] = q;
      pulse_shadow[q] = '0;
      pulse_active[q] = '0;
      timing_shadow[q] = '0;
      timing_active[q] = '0;
      herald_shadow[q] = '0;
      herald_active[q] = '0;
      delay_shadow[q] = 0;
      delay_active[q] = 0;
      lead_shadow[q] = int'(tb_shelve_reset() >> 16) & 8'hFF;
      lead_active[q] = lead_shadow[q];
      ff_pulse_shadow[q] = '0;
      ff_pulse_active[q] = '0;
    end
    for (int t = 0; t < FF_TABLES; t++) begin
      ff_enabled[t] = 0;
      ff_mask[t] = '0;
    end
    full_mode = 0;
    ring_base = '0;
    for (int q = 0; q < NumQubits; q++) begin
      for (int k = 0; k < int'(NUM_BOUNDARIES); k++) begin
        host_ab[q][k].delete();
        host_c[q][k].delete();
        host_ab[q][k][0] = 1'b1;
        host_c[q][k][0] = 1'b1;
      end
      for (int j = 0; j < int'(NUM_CENTROIDS); j++) begin
        host_reference_i[q][j].delete();
        host_reference_q[q][j].delete();
        host_reference_i[q][j][0] = 1'b1;
        host_reference_q[q][j][0] = 1'b1;
      end
      record_epoch[q] = -1;
    end
    snap_qubit = -1;
    snap_write_open = 0;
    ring_size = 4096;
    for (int q = 0; q < NumQubits; q++) begin
      lru_loaded[q] = 0;
      lru_taken[q] = 0;
    end
  endtask

  initial begin
    reset_programmed();
    for (int q = 0; q < NumQubits; q++) begin
      port_faults[q] = 0;
      ff_port[q] = -2;
      feedforward_count[q] = 0;
      branch_count[q] = 0;
      measure_count[q] = 0;
      engine_count[q] = 0;
      for (int pulse = 0; pulse < (1 << PULSE_ID_WIDTH); pulse++) play_count[q][pulse] = 0;
      for (int t = 0; t < FF_TABLES; t++) table_count[q][t] = 0;
      for (int pc = 0; pc < InstrDepth; pc++) begin
        lru_plain_at[q][pc] = 0;
        lru_reset_at[q][pc] = 0;
        deplete_plain_at[q][pc] = 0;
        deplete_reset_at[q][pc] = 0;
        deplete_shelved_at[q][pc] = 0;
        op_at[q][pc] = -1;
        play_at[q][pc] = -1;
        table_at[q][pc] = -1;
        engine_at[q][pc] = 0;
      end
      for (int length = 0; length <= MaxWindow; length++) begin
        lru_plain_count[q][length] = 0;
        lru_reset_count[q][length] = 0;
        deplete_plain_count[q][length] = 0;
        deplete_reset_count[q][length] = 0;
        deplete_shelved_count[q][length] = 0;
      end
    end
  end

  // A register write acts once its response is OKAY
  function automatic void register_write(input longint addr, input logic [31:0] data);
    for (int q = 0; q < NumQubits; q++) begin
      if (addr == retry_addr[q]) retry_shadow[q] = int'(data[2:0]);
      if (addr == group_addr[q]) group_shadow[q] = int'(data[3:0]);
      if (addr == pulse_addr[q]) pulse_shadow[q] = data;
      if (addr == timing_addr[q]) timing_shadow[q] = data;
      if (addr == herald_addr[q]) herald_shadow[q] = data;
      if (addr == depletion_addr[q]) delay_shadow[q] = int'(data[DEPLETION_DELAY_WIDTH-1:0]);
      if (addr == shelve_addr[q]) lead_shadow[q] = int'(data[16+:SHELVE_LEAD_WIDTH]);
      if (addr == ff_pulse_addr[q]) ff_pulse_shadow[q] = data;
      for (int k = 0; k < int'(NUM_BOUNDARIES); k++) begin
        if (addr == boundary_ab_addr[q][k]) host_ab[q][k][longint'(data)] = 1'b1;
        if (addr == boundary_c_addr[q][k]) host_c[q][k][longint'(data[15:0])] = 1'b1;
      end
      for (int j = 0; j < int'(NUM_CENTROIDS); j++) begin
        if (addr == reference_i_addr[q][j]) host_reference_i[q][j][longint'(data)] = 1'b1;
        if (addr == reference_q_addr[q][j]) host_reference_q[q][j][longint'(data)] = 1'b1;
      end
      if (addr == apply_addr[q] && data[0]) begin
        retry_active[q] = retry_shadow[q];
        group_active[q] = group_shadow[q];
        pulse_active[q] = pulse_shadow[q];
        ff_pulse_active[q] = ff_pulse_shadow[q];
        timing_active[q] = timing_shadow[q];
        herald_active[q] = herald_shadow[q];
        delay_active[q] = delay_shadow[q];
        lead_active[q] = lead_shadow[q];
      end
      if (addr == lru_counter_addr[q]) begin
        lru_loaded[q] = data;
        lru_taken[q] = 0;
      end
      if (addr == herald_addr[q] && data[16]) begin
        window_length = int'(data[10:0]);
        windows_seen.sample();
      end
      if (addr == command_addr[q] && data[0]) begin
        group_size = 0;
        for (int member = 0; member < NumQubits; member++)
          if (group_active[member] == q) group_size++;
        groups_seen.sample();
      end
      if (addr >= instr_addr[q] && addr < instr_addr[q] + 8 * InstrDepth) begin
        if (addr[2] == 1'b0) begin
          instr_low[q][(addr-instr_addr[q])/8] = data;
        end else begin
          opcode = opcode_bin(int'(data[15:13]), instr_low[q][(addr-instr_addr[q])/8]);
          opcodes_seen.sample();
          if (opcode == OP_MEASURE) begin
            window_length = int'(instr_low[q][(addr-instr_addr[q])/8][10:0]);
            windows_seen.sample();
          end
          lru_program(q, int'((addr - instr_addr[q]) / 8), opcode,
                      instr_low[q][(addr-instr_addr[q])/8]);
          deplete_program(q, int'((addr - instr_addr[q]) / 8), opcode,
                          instr_low[q][(addr-instr_addr[q])/8]);
          ff_program(q, int'((addr - instr_addr[q]) / 8), opcode,
                     instr_low[q][(addr-instr_addr[q])/8]);
        end
      end
    end
    if (addr == stream_ctrl_addr) full_mode = data[1];
    if (addr == snap_addr) snap_qubit = int'(data[3:0]);
    if (addr == ring_base_low_addr) ring_base[31:0] = data;
    if (addr == ring_base_high_addr) ring_base[63:32] = data;
    if (addr == ring_size_addr) ring_size = longint'(1) << data[4:0];
    if (addr == command_global_addr && data[0]) begin
      for (int q = 0; q < NumQubits; q++) begin
        lru_loaded[q] = 0;
        lru_taken[q] = 0;
      end
    end
  endfunction

  // A legal FEEDFORWARD and the table form of ADVANCE get bins of their own, and every other word
  // with opcode 7 counts as undefined
  function automatic int opcode_bin(input int op, input logic [31:0] low);
    if (op == OP_EXT) return low[20:18] == 3'(EXT_FEEDFORWARD) && (low[20:0] & FeedforwardReserved) == '0
                             ? OpFeedforward : int'(OP_EXT);
    if (op == OP_ADVANCE && low[ADVANCE_TABLE_BIT] && (low[20:0] & AdvanceTableReserved) == '0)
      return OpAdvanceTable;
    return op;
  endfunction

  function automatic void ff_program(input int q, input int pc, input int op, input logic [31:0] low);
    case (op_at[q][pc])
      OpFeedforward: feedforward_count[q]--;
      OP_BRANCH: branch_count[q]--;
      OP_MEASURE: measure_count[q]--;
      default: ;
    endcase
    if (play_at[q][pc] >= 0) play_count[q][play_at[q][pc]]--;
    if (table_at[q][pc] >= 0) table_count[q][table_at[q][pc]]--;
    if (engine_at[q][pc]) engine_count[q]--;
    op_at[q][pc] = op;
    play_at[q][pc] = op == OP_PLAY ? int'(low[7:0]) : -1;
    table_at[q][pc] = op == OpFeedforward ? int'(low[FF_TABLE_WIDTH-1:0]) : -1;
    engine_at[q][pc] = op == OP_MEASURE && (low[11] || low[MEASURE_LRU_BIT]);
    case (op)
      OpFeedforward: feedforward_count[q]++;
      OP_BRANCH: branch_count[q]++;
      OP_MEASURE: measure_count[q]++;
      default: ;
    endcase
    if (play_at[q][pc] >= 0) play_count[q][play_at[q][pc]]++;
    if (table_at[q][pc] >= 0) table_count[q][table_at[q][pc]]++;
    if (engine_at[q][pc]) engine_count[q]++;
  endfunction

  // Window lengths of the LRU measures at each PC, as the host wrote them
  function automatic void lru_program(input int q, input int pc, input int op, input logic [31:0] low);
    int length;
    if (lru_plain_at[q][pc] != 0) lru_plain_count[q][lru_plain_at[q][pc]]--;
    if (lru_reset_at[q][pc] != 0) lru_reset_count[q][lru_reset_at[q][pc]]--;
    lru_plain_at[q][pc] = 0;
    lru_reset_at[q][pc] = 0;
    length = int'(low[10:0]);
    if (op != OP_MEASURE || !low[MEASURE_LRU_BIT] || length < int'(MIN_WINDOW) || length > int'(MaxWindow))
      return;
    if (low[11]) begin
      lru_reset_at[q][pc] = length;
      lru_reset_count[q][length]++;
    end else begin
      lru_plain_at[q][pc] = length;
      lru_plain_count[q][length]++;
    end
  endfunction

  function automatic void deplete_program(input int q, input int pc, input int op,
                                         input logic [31:0] low);
    int length;
    if (deplete_plain_at[q][pc] != 0) deplete_plain_count[q][deplete_plain_at[q][pc]]--;
    if (deplete_reset_at[q][pc] != 0) deplete_reset_count[q][deplete_reset_at[q][pc]]--;
    if (deplete_shelved_at[q][pc] != 0) deplete_shelved_count[q][deplete_shelved_at[q][pc]]--;
    deplete_plain_at[q][pc] = 0;
    deplete_reset_at[q][pc] = 0;
    deplete_shelved_at[q][pc] = 0;
    length = int'(low[10:0]);
    if (op != OP_MEASURE || !low[MEASURE_DEPLETE_BIT] || (low[20:0] & MeasureReserved) != '0 ||
        length < int'(MIN_WINDOW) || length > int'(MaxWindow))
      return;
    if (low[11] && low[MEASURE_SHELVE_BIT]) begin
      deplete_shelved_at[q][pc] = length;
      deplete_shelved_count[q][length]++;
    end else if (low[11]) begin
      deplete_reset_at[q][pc] = length;
      deplete_reset_count[q][length]++;
    end else begin
      deplete_plain_at[q][pc] = length;
      deplete_plain_count[q][length]++;
    end
  endfunction

  // The host has one write in flight at a time
  longint write_addr;
  logic [31:0] write_data;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (awvalid_i && awready_i) begin
        write_addr = longint'(awaddr_i);
        if (write_addr == snap_addr) snap_write_open = 1'b1;
      end
      if (wvalid_i && wready_i) write_data = wdata_i;
      if (bvalid_i && bready_i) table_access(write_addr, write_data, bresp_i, 1'b0);
      if (bvalid_i && bready_i && bresp_i == 2'b00) register_write(write_addr, write_data);
      if (bvalid_i && bready_i) snap_write_open = 1'b0;
    end
  end

  // Table and kind of a feedforward register, -1 for none
  function automatic int table_of(input longint addr, output int kind);
    for (int t = 0; t < int'(FF_TABLES); t++) begin
      kind = addr == ff_ctrl_addr[t] ? FfCtrl : addr == ff_mask_addr[t] ? FfMask :
             addr == ff_states_addr[t] ? FfStates : FfNone;
      if (ff_entry_stride > 0 && addr >= ff_entry_addr[t] &&
          addr < ff_entry_addr[t] + longint'(FF_TABLE_DEPTH) * ff_entry_stride)
        kind = FfEntry;
      if (addr >= 0 && kind != FfNone) return t;
    end
    kind = FfNone;
    return -1;
  endfunction

  // An access to a table's settings or entries by its response. A refusal while the table is
  // disabled, as the host last wrote it, is one of a lookup in flight, unless it was a mask of
  // too many bits
  function automatic void table_access(input longint addr, input logic [31:0] data,
                                       input logic [1:0] resp, input bit read);
    int kind;
    int t;
    t = table_of(addr, kind);
    if (t < 0) return;
    if (kind == FfCtrl) begin
      if (!read && resp == 2'b00) ff_enabled[t] = data[0];
      return;
    end
    if (kind == FfMask && !read && resp == 2'b00) ff_mask[t] = data[MAX_QUBITS-1:0];
    if (resp == 2'b00) ff_access = read ? 4 : 3;
    else if (ff_enabled[t]) ff_access = 1;
    else if (!read && kind == FfMask && $countones(data[MAX_QUBITS-1:0]) > int'(FF_MAX_SOURCES)) ff_access = 5;
    else ff_access = 2;
    ff_host_seen.sample();
  endfunction

  // Tracking reads: alarm kinds in any status, and in a snapshot the coefficients and centroids
  // that only the tracker can have put there
  function automatic void tracking_read(input longint addr, input logic [31:0] data, input int snapped);
    bit status;
    status = snapped >= 0 && addr == snap_status_addr;
    for (int q = 0; q < NumQubits; q++) if (addr == track_status_addr[q]) status = 1'b1;
    if (status) begin
      for (int kind = 0; kind < 3; kind++) begin
        if (data[StatusKindLow+kind]) begin
          track_alarm = kind;
          track_alarms_seen.sample();
        end
      end
    end
    if (snapped < 0 || snapped >= int'(NumQubits)) return;
    for (int k = 0; k < int'(NUM_BOUNDARIES); k++) begin
      if (addr == snap_boundary_ab_addr[k] && !host_ab[snapped][k].exists(longint'(data)) ||
          addr == snap_boundary_c_addr[k] && !host_c[snapped][k].exists(longint'(data[15:0]))) begin
        track_boundary = k;
        track_boundaries_seen.sample();
      end
    end
    for (int j = 0; j < int'(NUM_CENTROIDS); j++) begin
      if (addr == snap_centroid_i_addr[j] && !host_reference_i[snapped][j].exists(longint'(data)) ||
          addr == snap_centroid_q_addr[j] && !host_reference_q[snapped][j].exists(longint'(data))) begin
        track_class = j;
        track_classes_seen.sample();
      end
    end
  endfunction

  // Register reads, in order, with the snapshot's qubit as it is when each is taken. A read taken
  // while a TRACK_SNAP write is on its way may see either snapshot, so it gets none.
  longint read_addr[$];
  int read_snap[$];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      read_addr.delete();
      read_snap.delete();
    end else begin
      if (arvalid_i && arready_i) begin
        read_addr.push_back(longint'(araddr_i));
        read_snap.push_back(snap_write_open ? -1 : snap_qubit);
      end
      if (rvalid_i && rready_i && read_addr.size() != 0) begin
        longint addr;
        int snapped;
        addr = read_addr.pop_front();
        snapped = read_snap.pop_front();
        table_access(addr, rdata_i, rresp_i, 1'b1);
        if (rresp_i == 2'b00) tracking_read(addr, rdata_i, snapped);
        if (rresp_i == 2'b00 && addr == int_status_addr && rdata_i[TraceDoneBit]) begin
          trace_event = 2;
          trace_events_seen.sample();
        end
        for (int q = 0; q < NumQubits; q++) begin
          if (rresp_i == 2'b00 && addr == lru_counter_addr[q] && rdata_i == '1 &&
              lru_loaded[q] + lru_taken[q] > longint'(32'hFFFF_FFFF)) begin
            lru_counter = 1;
            lru_counters_seen.sample();
          end
        end
      end
    end
  end

  // Cycle count as NOW reads it, 0 in the first cycle out of reset
  logic [1:0] release_count;
  longint now;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_count <= 2'd0;
      now <= 0;
    end else if (release_count != 2'd2) begin
      release_count <= release_count + 2'd1;
    end else begin
      now <= now + 1;
    end
  end

  // Drive ports: every trigger with its pulse and ready by NOW cycle, the triggers that met a low
  // ready, and the lru pulses taken since the LRU counter was loaded
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQubits; q++) begin
        port_log[q].delete();
        port_faults[q] = 0;
        ff_port[q] = -2;
      end
    end else if (release_count == 2'd2) begin
      for (int q = 0; q < NumQubits; q++) begin
        if (drive_valid_i[q] === 1'b1) begin
          port_log[q][now] = {drive_ready_i[q], drive_pulse_i[q]};
          if (drive_ready_i[q] !== 1'b1) port_faults[q]++;
          else if (drive_pulse_i[q] == lru_pulse(q)) lru_taken[q]++;
          lookup_trigger(q, drive_pulse_i[q]);
        end
      end
    end
  end

  // Readout ports: the delay and ready of every depletion trigger and the last word of its window.
  // A port cycle's pending count is final once the delay has passed it, because a later trigger
  // then belongs to a window that ended after that cycle.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int q = 0; q < NumQubits; q++) begin
        readout_end[q].delete();
        wanted_end[q].delete();
        pending_ports[q].delete();
      end
    end else if (release_count == 2'd2) begin
      for (int q = 0; q < NumQubits; q++) begin
        while (pending_ports[q].size() != 0 &&
               now - longint'(delay_active[q]) >= pending_ports[q][0]) begin
          if (delay_active[q] != 0) begin
            depletion_pending = pending_ports[q].size();
            depletion_pendings_seen.sample();
          end
          void'(pending_ports[q].pop_front());
        end
        if (readout_valid_i[q] === 1'b1) begin
          longint last;
          depletion_delay = delay_active[q];
          depletion_delays_seen.sample();
          depletion_ready = int'(readout_ready_i[q] === 1'b1);
          depletion_readies_seen.sample();
          pending_ports[q].push_back(now);
          last = now - longint'(delay_active[q]);
          readout_end[q][last] = 1'b1;
          if (wanted_end[q].exists(last)) begin
            depletion_window = wanted_end[q][last];
            depletion_windows_seen.sample();
            wanted_end[q].delete(last);
          end
        end
      end
    end
  end

  // A window of a record that may have the flag: the bin counts once its trigger is seen, now or
  // when it comes
  function automatic void window_end(input int q, input longint last, input int kind);
    if (readout_end[q].exists(last)) begin
      depletion_window = kind;
      depletion_windows_seen.sample();
    end else if (last + longint'(delay_active[q]) >= now) begin
      wanted_end[q][last] = kind;
    end
  endfunction

  // Window ends of a plain or reset record for every length of the program's measures with the
  // flag. A reset's first window must also fit its first engine trigger when it sent one, and its
  // herald windows follow it a round apart, one for each attempt. A shelved round is the lead
  // longer. The shelved bit comes with beat 1, so a states-only record (shelved -1) tries both.
  function automatic void depletion_record(input logic [AXI_DATA_WIDTH-1:0] beat, input int shelved);
    int qubit;
    int kind;
    int attempts;
    int slot_settle;
    longint first;
    longint round_length;
    bit plain_round;
    bit shelved_round;
    qubit = int'(beat[115:112]);
    kind = int'(beat[117:116]);
    attempts = int'(beat[125:122]);
    first = longint'(beat[111:64]);
    if (qubit >= int'(NumQubits)) return;
    slot_settle = int'(timing_active[qubit][15:0]) + int'(timing_active[qubit][31:16]);
    round_length = longint'(FEEDBACK_LATENCY) + longint'(slot_settle == 0 ? 1 : slot_settle) +
                   longint'(herald_active[qubit][10:0]);
    for (int length = int'(MIN_WINDOW); length <= int'(MaxWindow); length++) begin
      longint last;
      last = first + longint'(length) - 1;
      if (kind == int'(REC_MEASURE) && deplete_plain_count[qubit][length] != 0) window_end(qubit, last, 1);
      if (kind != int'(REC_RESET)) continue;
      if (attempts != 0 && !port_log[qubit].exists(last + longint'(FEEDBACK_LATENCY))) continue;
      plain_round = shelved != 1 && deplete_reset_count[qubit][length] != 0;
      shelved_round = shelved != 0 && deplete_shelved_count[qubit][length] != 0;
      if (!plain_round && !shelved_round) continue;
      window_end(qubit, last, 2);
      if (!beat[31]) continue;
      for (int round = 1; round <= attempts; round++) begin
        if (plain_round) window_end(qubit, last + longint'(round) * round_length, 3);
        if (shelved_round)
          window_end(qubit, last + longint'(round) * (round_length + longint'(lead_active[qubit])), 3);
      end
    end
  endfunction

  // A trigger is a lookup's when the lane's program holds a FEEDFORWARD and its pulse is exactly
  // one of the channel's ff pulses, or the identity pulse, that no PLAY of the program and no
  // trigger of the engine can have. The engine triggers only for reset and LRU measures.
  function automatic int lookup_code(input int q, input logic [PULSE_ID_WIDTH-1:0] pulse);
    int code;
    int found;
    if (feedforward_count[q] == 0 || play_count[q][pulse] != 0 || pulse == pi_pulse(q) ||
        pulse == lru_pulse(q))
      return -1;
    code = -1;
    found = 0;
    for (int k = 0; k < int'(FF_PULSES); k++) begin
      if (pulse == ff_pulse(q, k)) begin
        code = k + 1;
        found++;
      end
    end
    if (pulse == identity_pulse(q)) begin
      if (engine_count[q] != 0) return -1;
      code = 0;
      found++;
    end
    return found == 1 ? code : -1;
  endfunction

  // A PLAY's trigger has a pulse that some PLAY of the program names and that neither the engine
  // nor a lookup plays
  function automatic bit play_trigger(input int q, input logic [PULSE_ID_WIDTH-1:0] pulse);
    if (play_count[q][pulse] == 0 || pulse == pi_pulse(q) || pulse == identity_pulse(q) ||
        pulse == lru_pulse(q))
      return 0;
    for (int k = 0; k < int'(FF_PULSES); k++) if (pulse == ff_pulse(q, k)) return 0;
    return 1;
  endfunction

  // The table of a hit, when every FEEDFORWARD of the lane's program names the same one, and
  // whether a source of it sits in another group than the lane
  function automatic void lookup_table(input int q);
    int named;
    named = 0;
    for (int t = 0; t < int'(FF_TABLES); t++) begin
      if (table_count[q][t] != 0) begin
        ff_table = t;
        named++;
      end
    end
    if (named != 1) return;
    ff_tables_seen.sample();
    for (int source = 0; source < NumQubits; source++) begin
      if (ff_mask[ff_table][source] && group_active[source] != group_active[q]) begin
        ff_event = 5;
        ff_events_seen.sample();
        return;
      end
    end
  endfunction

  function automatic void lookup_trigger(input int q, input logic [PULSE_ID_WIDTH-1:0] pulse);
    int code;
    code = lookup_code(q, pulse);
    if (code >= 0) begin
      ff_code = code;
      ff_hits_seen.sample();
      ff_port[q] = now;
      lookup_table(q);
    end else if (ff_port[q] == now - 1 && play_trigger(q, pulse)) begin
      ff_event = 4;
      ff_events_seen.sample();
    end
  endfunction

  function automatic logic [PULSE_ID_WIDTH-1:0] pi_pulse(input int q);
    return pulse_active[q][7:0];
  endfunction

  function automatic logic [PULSE_ID_WIDTH-1:0] identity_pulse(input int q);
    return pulse_active[q][15:8];
  endfunction

  function automatic logic [PULSE_ID_WIDTH-1:0] lru_pulse(input int q);
    return pulse_active[q][23:16];
  endfunction

  function automatic logic [PULSE_ID_WIDTH-1:0] ff_pulse(input int q, input int k);
    return ff_pulse_active[q][8*k+:PULSE_ID_WIDTH];
  endfunction

  // Trigger at the port FEEDBACK_LATENCY after the window of a record that starts in `first`, for
  // any LRU window length of the program. Returns the length found, 0 for none.
  function automatic int lru_trigger(input int q, input longint first, input bit reset,
                                     output logic [PULSE_ID_WIDTH:0] seen);
    for (int length = int'(MIN_WINDOW); length <= int'(MaxWindow); length++) begin
      longint port;
      if ((reset ? lru_reset_count[q][length] : lru_plain_count[q][length]) == 0) continue;
      port = first + longint'(length) - 1 + longint'(FEEDBACK_LATENCY);
      if (!port_log[q].exists(port)) continue;
      seen = port_log[q][port];
      if (seen[PULSE_ID_WIDTH-1:0] == lru_pulse(q) || seen[PULSE_ID_WIDTH-1:0] == identity_pulse(q) ||
          reset && seen[PULSE_ID_WIDTH-1:0] == pi_pulse(q))
        return length;
    end
    seen = '0;
    return 0;
  endfunction

  // Records, from the first beat of each record on the ring
  function automatic void record_seen(input logic [AXI_DATA_WIDTH-1:0] beat);
    int qubit;
    int causes;
    qubit = int'(beat[115:112]);
    causes = int'(beat[30:24]);
    record_kind = int'(beat[117:116]);
    state_class = int'(beat[119:118]);
    records_seen.sample();
    if ($countones(causes) == 1) begin
      cause_single = causes;
      causes_alone_seen.sample();
    end
    for (int low = 0; low < CAUSE_WIDTH; low++)
      for (int high = low + 1; high < CAUSE_WIDTH; high++)
        if (causes[low] && causes[high]) begin
          cause_pair = 8 * low + high;
          cause_pairs_seen.sample();
        end
    // Without a BRANCH in the program a timeout can come only from a lookup's miss, since a
    // missing result never reaches a record at the ports, and without a measure an adc cause only
    // from a hit on a faulty source. A halt record is left out in case a flush ever reports one.
    if (qubit < NumQubits && feedforward_count[qubit] != 0 && branch_count[qubit] == 0 &&
        record_kind != REC_HALT) begin
      if (causes[CauseTimeout]) begin
        ff_miss = 1;
        ff_misses_seen.sample();
      end
      if (causes[CauseAdc] && measure_count[qubit] == 0) begin
        ff_event = 1;
        ff_events_seen.sample();
      end
    end
    if (record_kind == REC_RESET && beat[31] && qubit < NumQubits) begin
      limit_attempts = 16 * retry_active[qubit] + int'(beat[125:122]);
      retries_seen.sample();
      if (retry_active[qubit] == 0) begin
        corner = 2;
        corners_seen.sample();
      end
    end
  endfunction

  // LRU slots, rounds and drive faults of one record, with beat 1 in full mode
  function automatic void lru_record_seen(input logic [AXI_DATA_WIDTH-1:0] head,
                                          input logic [AXI_DATA_WIDTH-1:0] tail, input bit full);
    int qubit;
    int kind;
    int state;
    int herald_state;
    int lru_count;
    logic [CAUSE_WIDTH-1:0] causes;
    longint first;
    logic [PULSE_ID_WIDTH:0] seen;
    qubit = int'(head[115:112]);
    kind = int'(head[117:116]);
    state = int'(head[119:118]);
    herald_state = int'(head[121:120]);
    causes = head[30:24];
    first = longint'(head[111:64]);
    lru_count = int'(tail[67:64]);
    if (qubit >= int'(NumQubits)) return;

    // Without a dropped trigger at its port the qubit's drive cause can only come from a play
    // that met an engine trigger
    if (causes[CauseDrive] && port_faults[qubit] == 0) begin
      lru_meeting = 1;
      lru_drive_seen.sample();
    end

    if (kind == REC_MEASURE && lru_trigger(qubit, first, 1'b0, seen) != 0) begin
      if (state == int'(STATE_LEAKAGE) && seen[PULSE_ID_WIDTH-1:0] == lru_pulse(qubit)) begin
        lru_state = 2;
        if (!seen[PULSE_ID_WIDTH]) begin
          lru_meeting = 2;
          lru_drive_seen.sample();
        end
      end else if (full && state == int'(STATE_GROUND) && causes[CauseTimeout] && tail[63:0] == '0) begin
        lru_state = 4;
      end else begin
        lru_state = state;
      end
      lru_slots_seen.sample();
    end

    if (kind == REC_RESET && lru_trigger(qubit, first, 1'b1, seen) != 0) begin
      if (seen[PULSE_ID_WIDTH-1:0] == lru_pulse(qubit)) begin
        lru_round = 1;
        lru_rounds_seen.sample();
        if (!seen[PULSE_ID_WIDTH]) begin
          lru_meeting = 2;
          lru_drive_seen.sample();
        end
      end
      // Beyond the first round's pulse, which the port shows, the count tells of the heralds
      if (full && lru_count > int'(seen[PULSE_ID_WIDTH] && seen[PULSE_ID_WIDTH-1:0] == lru_pulse(qubit))) begin
        lru_round = 2;
        lru_rounds_seen.sample();
      end
      if (causes[CauseExhausted] && head[31] && herald_state == int'(STATE_LEAKAGE)) begin
        lru_round = 3;
        lru_rounds_seen.sample();
      end
    end
  endfunction

  // Alarm bit and epoch of a full record. An epoch below the one of the qubit's record before it
  // has wrapped past 255.
  function automatic void track_record_seen(input logic [AXI_DATA_WIDTH-1:0] head,
                                            input logic [AXI_DATA_WIDTH-1:0] tail);
    int qubit;
    int epoch;
    qubit = int'(head[115:112]);
    epoch = int'(tail[EpochLow+:TRACK_EPOCH_WIDTH]);
    if (qubit >= int'(NumQubits)) return;
    if (tail[AlarmBit]) begin
      track_record = 1;
      track_records_seen.sample();
    end
    if (epoch < record_epoch[qubit]) begin
      track_record = 2;
      track_records_seen.sample();
    end
    record_epoch[qubit] = epoch;
  endfunction

  // Shelved bit of a full record, beat 1 word 2 bit 4
  function automatic void shelve_record_seen(input logic [AXI_DATA_WIDTH-1:0] head,
                                             input logic [AXI_DATA_WIDTH-1:0] tail);
    int kind;
    kind = int'(head[117:116]);
    if (!tail[64+LRU_COUNT_WIDTH]) return;
    shelve_window = kind == int'(REC_MEASURE) ? 1 : kind == int'(REC_RESET) ? 2 : 0;
    shelve_windows_seen.sample();
    if (kind == int'(REC_RESET) && head[31] && head[125:122] != 0) begin
      shelve_window = 3;
      shelve_windows_seen.sample();
    end
  endfunction

  longint burst_addr[$];
  int burst_beats[$];
  logic [AXI_DATA_WIDTH-1:0] first_beat;
  logic [AXI_DATA_WIDTH-1:0] beats[$];
  int beat_number = 0;
  longint last_burst_end = -1;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      burst_addr.delete();
      burst_beats.delete();
      beats.delete();
      beat_number = 0;
      last_burst_end = -1;
    end else begin
      if (m_awvalid_i && m_awready_i) begin
        burst_addr.push_back(longint'(m_awaddr_i));
        burst_beats.push_back(int'(m_awlen_i) + 1);
        burst_length = int'(m_awlen_i) + 1;
        event_id = 0;
        if (longint'(m_awaddr_i) == longint'(ring_base) &&
            last_burst_end == longint'(ring_base) + ring_size)
          event_id = 1;
        stream_seen.sample();
        last_burst_end = longint'(m_awaddr_i) + longint'(BeatBytes * burst_length);
      end
      if (m_wvalid_i && m_wready_i) beats.push_back(m_wdata_i);
      while (burst_addr.size() != 0 && beats.size() != 0) begin
        longint addr;
        logic [AXI_DATA_WIDTH-1:0] beat;
        addr = burst_addr[0] + longint'(BeatBytes * beat_number);
        beat = beats.pop_front();
        if (!full_mode) begin
          record_seen(beat);
          depletion_record(beat, -1);
          lru_record_seen(beat, '0, 1'b0);
        end else if (addr[4] == 1'b0) begin
          record_seen(beat);
          first_beat = beat;
        end else begin
          depletion_record(first_beat, int'(beat[64+LRU_COUNT_WIDTH]));
          lru_record_seen(first_beat, beat, 1'b1);
          track_record_seen(first_beat, beat);
          shelve_record_seen(first_beat, beat);
        end
        beat_number++;
        if (beat_number == burst_beats[0]) begin
          void'(burst_addr.pop_front());
          void'(burst_beats.pop_front());
          beat_number = 0;
        end
      end
      if (m_bvalid_i && m_bready_i && m_bresp_i != 2'b00) begin
        burst_length = 0;
        event_id = 2;
        stream_seen.sample();
      end
    end
  end

  always @(negedge rst_ni) reset_programmed();

`ifndef NETLIST
  // Trace unit, from its ports and from the adder's forwarding and write buffer, which no port
  // shows. A count, skip, mismatch or taint shows in the status one cycle after its event, and a
  // window that meets a full bin is told from the selected qubit's tag at the tap against the
  // count of that cycle.
  trace_status_t trace_status_q;
  trace_cfg_t trace_cfg_q;
  logic trace_tap_q;
  logic trace_tap_bin_q;

  always @(posedge clk_i) begin
    trace_status_t status;
    trace_cfg_t cfg;
    window_tag_t tag;
    status = tb_qcu.dut.u_trace.status_o;
    cfg = tb_qcu.dut.u_trace.cfg_i;
    if (!rst_ni) begin
      trace_status_q <= '0;
      trace_cfg_q <= '0;
      trace_tap_q <= 1'b0;
    end else begin
      for (int b = 0; b < int'(TRACE_BINS); b++) begin
        if (status.bin[b].count == trace_status_q.bin[b].count + 1'b1) begin
          trace_outcome = 1;
          trace_outcomes_seen.sample();
          trace_bin = b;
          trace_bins_seen.sample();
          trace_add = trace_status_q.bin[b].count == '0 ? 1 : 2;
          trace_adds_seen.sample();
        end
        trace_outcome = 0;
        if (status.bin[b].skipped > trace_status_q.bin[b].skipped) trace_outcome = 2;
        if (status.bin[b].mismatch > trace_status_q.bin[b].mismatch) trace_outcome = 3;
        if (trace_outcome != 0) trace_outcomes_seen.sample();
        if (status.bin[b].tainted > trace_status_q.bin[b].tainted) begin
          trace_outcome = 5;
          trace_outcomes_seen.sample();
        end
        if (status.bin[b].invalid && !trace_status_q.bin[b].invalid) begin
          trace_outcome = 6;
          trace_outcomes_seen.sample();
        end
      end
      if (trace_tap_q && cfg.arm && trace_cfg_q.arm && (!trace_tap_bin_q || cfg.two_bins) &&
          status.bin[trace_tap_bin_q].count == cfg.windows) begin
        trace_outcome = 4;
        trace_outcomes_seen.sample();
      end
      if (tb_qcu.dut.u_trace.u_adder.read_q && (tb_qcu.dut.u_trace.u_adder.forward_add ||
          tb_qcu.dut.u_trace.u_adder.forward_sum || tb_qcu.dut.u_trace.u_adder.forward_buffer)) begin
        trace_add = 3;
        trace_adds_seen.sample();
      end
      if (tb_qcu.dut.u_trace.u_adder.move) begin
        trace_add = 4;
        trace_adds_seen.sample();
      end
      if (status.done && !trace_status_q.done) begin
        trace_event = 1;
        trace_events_seen.sample();
      end
      tag = tb_qcu.dut.u_trace.tag_i[cfg.qubit];
      trace_tap_q <= tag.in_window && tag.first && tag.trace.capture;
      trace_tap_bin_q <= tag.trace.bin;
      trace_status_q <= status;
      trace_cfg_q <= cfg;
    end
  end

  // A restart of a halted group that a member's halt request dropped, once per group
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int g = 0; g < int'(NumQubits); g++) begin
        if (tb_qcu.dut.u_props.restart_dropped[g]) begin
          group_event = 1;
          group_events_seen.sample();
        end
      end
    end
  end
`endif

  // Corner cases that the ports cannot show, as the model found them in the case
  initial begin
    string case_dir;
    string name;
    int count;
    int fd;
    if ($value$plusargs("case=%s", case_dir)) begin
      fd = $fopen({case_dir, "/corners.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/corners.txt", case_dir);
      begin
        while ($fscanf(fd, "%s %d\n", name, count) == 2) begin
          if (name.substr(0, 2) == "ff_") begin
            lookup_corner(name, count);
            continue;
          end
          if (name.substr(0, 5) == "track_") begin
            tracking_corner(name, count);
            continue;
          end
          if (name.substr(0, 6) == "shelve_") begin
            shelve_corner(name, count);
            continue;
          end
          if (name.substr(0, 7) == "decoder_") begin
            decoder_corner(name, count);
            continue;
          end
          if (name == "depletion_halt_pending") begin
            depletion_event = 1;
            repeat (count) depletion_events_seen.sample();
            continue;
          end
          case (name)
            "deadline_cycle": corner = 1;
            "overrange_last_sample": corner = 3;
            "overlapping_windows": corner = 4;
            "full_ring_discard": corner = 5;
            "restart_during_herald": corner = 6;
            default: $fatal(1, "corners.txt: unknown corner %s", name);
          endcase
          repeat (count) corners_seen.sample();
        end
        $fclose(fd);
      end
      read_deferred(case_dir);
    end
  end

  // Lookups as the model found them: the kind of each miss, a hit whose last source result came
  // in its act cycle, and a lookup that a halt of its lane's group cancelled in flight
  task automatic lookup_corner(input string name, input int count);
    case (name)
      "ff_miss_absent": ff_miss = 2;
      "ff_miss_stale": ff_miss = 3;
      "ff_miss_disabled": ff_miss = 4;
      "ff_deadline_cycle": ff_event = 2;
      "ff_target_halt_in_flight": ff_event = 3;
      default: $fatal(1, "corners.txt: unknown corner %s", name);
    endcase
    repeat (count) begin
      if (name.substr(0, 7) == "ff_miss_") ff_misses_seen.sample();
      else ff_events_seen.sample();
    end
  endtask

  task automatic shelve_corner(input string name, input int count);
    bit map_entry;
    map_entry = 1'b1;
    case (name)
      "shelve_map_ground": shelve_class = int'(STATE_GROUND);
      "shelve_map_excited": shelve_class = int'(STATE_EXCITED);
      "shelve_map_leakage": shelve_class = int'(STATE_LEAKAGE);
      "shelve_map_ambiguous": shelve_class = int'(STATE_AMBIGUOUS);
      default: map_entry = 1'b0;
    endcase
    if (map_entry) begin
      repeat (count) shelve_maps_seen.sample();
      return;
    end
    case (name)
      "shelve_pi_played": shelve_event = 1;
      "shelve_dropped_ready": shelve_event = 2;
      "shelve_dropped_engine": shelve_event = 3;
      "shelve_late": shelve_event = 4;
      "shelve_withheld": shelve_event = 5;
      default: $fatal(1, "corners.txt: unknown corner %s", name);
    endcase
    repeat (count) shelve_events_seen.sample();
  endtask

  // Kinds of the beats taken at the port, and a beat that waits for TREADY there. The model
  // gives what the port cannot show: a herald result that DEC_HERALD kept back, a full queue
  // or FIFO, and 16 results in one cycle
  always @(posedge clk_i) begin
    if (dec_kind_i != 0) begin
      decoder_kind = dec_kind_i;
      decoder_beats_seen.sample();
    end
    if (rst_ni && dec_valid_i === 1'b1 && dec_ready_i !== 1'b1) begin
      decoder_event = 5;
      decoder_events_seen.sample();
    end
  end

  task automatic decoder_corner(input string name, input int count);
    case (name)
      "decoder_herald_off": decoder_event = 1;
      "decoder_queue_full": decoder_event = 2;
      "decoder_fifo_full": decoder_event = 3;
      "decoder_sixteen": decoder_event = 4;
      default: $fatal(1, "corners.txt: unknown corner %s", name);
    endcase
    repeat (count) decoder_events_seen.sample();
  endtask

  task automatic tracking_corner(input string name, input int count);
    case (name)
      "track_gain_zero": track_gain = 0;
      "track_gain_fifteen": track_gain = 15;
      "track_copy_latency": track_copy = 1;
      "track_copy_pending": track_copy = 2;
      "track_copy_apply_cycle": track_copy = 3;
      default: $fatal(1, "corners.txt: unknown corner %s", name);
    endcase
    repeat (count) begin
      if (name.substr(0, 10) == "track_gain_") track_gains_seen.sample();
      else track_copies_seen.sample();
    end
  endtask

  // Plain records that the model delays behind an LRU record, from its descriptor cycles: due in
  // E + 20, they come in E + 21 or E + 22. The port shows no cycle of a descriptor.
  task automatic read_deferred(input string case_dir);
    string line;
    int fd;
    int fields[13];
    int droppable;
    int double_state;
    int last;
    longint descriptor;
    real i_double;
    real q_double;
    real margin;
    fd = $fopen({case_dir, "/records.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/records.txt", case_dir);
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%d %d %d %d %d %d %d %d %d %d %d %d %d %f %f %d %d %f %d %d", fields[0],
                  fields[1], fields[2], fields[3], fields[4], fields[5], fields[6], fields[7],
                  fields[8], fields[9], fields[10], fields[11], fields[12], i_double, q_double,
                  droppable, double_state, margin, last, descriptor) != 20)
        $fatal(1, "records.txt: cannot read '%s'", line);
      if (fields[1] == int'(REC_MEASURE) && last >= 0 &&
          descriptor > longint'(last) + longint'(RESULT_LATENCY) + 1 &&
          descriptor < longint'(last) + longint'(FEEDBACK_LATENCY) + 2) begin
        lru_record = 1;
        lru_records_seen.sample();
      end
    end
    $fclose(fd);
  endtask

endmodule
