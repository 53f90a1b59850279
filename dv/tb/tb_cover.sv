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
    input logic [NumQubits-1:0]        drive_ready_i
);

  import "DPI-C" function longint tb_reg_addr(
    input string name,
    input int index,
    input int element
  );

  localparam int unsigned InstrDepth = INSTR_DEPTH;
  localparam int unsigned BeatBytes = AXI_DATA_WIDTH / 8;
  localparam int unsigned MaxWindow = 1024;
  localparam int unsigned CauseTimeout = 1;
  localparam int unsigned CauseDrive = 3;
  localparam int unsigned CauseExhausted = 6;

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

  // Register addresses
  longint retry_addr[NumQubits];
  longint group_addr[NumQubits];
  longint herald_addr[NumQubits];
  longint apply_addr[NumQubits];
  longint command_addr[NumQubits];
  longint instr_addr[NumQubits];
  longint pulse_addr[NumQubits];
  longint lru_counter_addr[NumQubits];
  longint command_global_addr;
  longint stream_ctrl_addr;
  longint ring_base_low_addr;
  longint ring_base_high_addr;
  longint ring_size_addr;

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
    end
    command_global_addr = tb_reg_addr("REG_CMD", 0, 0);
    stream_ctrl_addr = tb_reg_addr("REG_STREAM_CTRL", 0, 0);
    ring_base_low_addr = tb_reg_addr("REG_RING_BASE_LO", 0, 0);
    ring_base_high_addr = tb_reg_addr("REG_RING_BASE_HI", 0, 0);
    ring_size_addr = tb_reg_addr("REG_RING_SIZE", 0, 0);
  end

  // Programmed state, as the host wrote it
  int retry_shadow[NumQubits];
  int retry_active[NumQubits];
  int group_shadow[NumQubits];
  int group_active[NumQubits];
  logic [31:0] instr_low[NumQubits][InstrDepth];
  logic [31:0] pulse_shadow[NumQubits];
  logic [31:0] pulse_active[NumQubits];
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

  task automatic reset_programmed();
    for (int q = 0; q < NumQubits; q++) begin
      retry_shadow[q] = 0;
      retry_active[q] = 0;
      group_shadow[q] = q;
      group_active[q] = q;
      pulse_shadow[q] = '0;
      pulse_active[q] = '0;
    end
    full_mode = 0;
    ring_base = '0;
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
      for (int pc = 0; pc < InstrDepth; pc++) begin
        lru_plain_at[q][pc] = 0;
        lru_reset_at[q][pc] = 0;
      end
      for (int length = 0; length <= MaxWindow; length++) begin
        lru_plain_count[q][length] = 0;
        lru_reset_count[q][length] = 0;
      end
    end
  end

  // A register write acts once its response is OKAY
  function automatic void register_write(input longint addr, input logic [31:0] data);
    for (int q = 0; q < NumQubits; q++) begin
      if (addr == retry_addr[q]) retry_shadow[q] = int'(data[2:0]);
      if (addr == group_addr[q]) group_shadow[q] = int'(data[3:0]);
      if (addr == pulse_addr[q]) pulse_shadow[q] = data;
      if (addr == apply_addr[q] && data[0]) begin
        retry_active[q] = retry_shadow[q];
        group_active[q] = group_shadow[q];
        pulse_active[q] = pulse_shadow[q];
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
          opcode = int'(data[15:13]);
          opcodes_seen.sample();
          if (opcode == OP_MEASURE) begin
            window_length = int'(instr_low[q][(addr-instr_addr[q])/8][10:0]);
            windows_seen.sample();
          end
          lru_program(q, int'((addr - instr_addr[q]) / 8), opcode,
                      instr_low[q][(addr-instr_addr[q])/8]);
        end
      end
    end
    if (addr == stream_ctrl_addr) full_mode = data[1];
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

  // The host has one write in flight at a time
  longint write_addr;
  logic [31:0] write_data;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (awvalid_i && awready_i) write_addr = longint'(awaddr_i);
      if (wvalid_i && wready_i) write_data = wdata_i;
      if (bvalid_i && bready_i && bresp_i == 2'b00) register_write(write_addr, write_data);
    end
  end

  // Register reads, in order
  longint read_addr[$];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      read_addr.delete();
    end else begin
      if (arvalid_i && arready_i) read_addr.push_back(longint'(araddr_i));
      if (rvalid_i && rready_i && read_addr.size() != 0) begin
        longint addr;
        addr = read_addr.pop_front();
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
      end
    end else if (release_count == 2'd2) begin
      for (int q = 0; q < NumQubits; q++) begin
        if (drive_valid_i[q] === 1'b1) begin
          port_log[q][now] = {drive_ready_i[q], drive_pulse_i[q]};
          if (drive_ready_i[q] !== 1'b1) port_faults[q]++;
          else if (drive_pulse_i[q] == lru_pulse(q)) lru_taken[q]++;
        end
      end
    end
  end

  function automatic logic [PULSE_ID_WIDTH-1:0] pi_pulse(input int q);
    return pulse_active[q][7:0];
  endfunction

  function automatic logic [PULSE_ID_WIDTH-1:0] identity_pulse(input int q);
    return pulse_active[q][15:8];
  endfunction

  function automatic logic [PULSE_ID_WIDTH-1:0] lru_pulse(input int q);
    return pulse_active[q][23:16];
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
          lru_record_seen(beat, '0, 1'b0);
        end else if (addr[4] == 1'b0) begin
          record_seen(beat);
          first_beat = beat;
        end else begin
          lru_record_seen(first_beat, beat, 1'b1);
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
