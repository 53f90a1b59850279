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
    input logic [1:0]                  m_bresp_i
);

  import "DPI-C" function longint tb_reg_addr(
    input string name,
    input int index,
    input int element
  );

  localparam int unsigned InstrDepth = 512;
  localparam int unsigned BeatBytes = AXI_DATA_WIDTH / 8;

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

  opcodes opcodes_seen = new();
  causes_alone causes_alone_seen = new();
  cause_pairs cause_pairs_seen = new();
  retries retries_seen = new();
  groups groups_seen = new();
  records records_seen = new();
  windows windows_seen = new();
  stream stream_seen = new();
  corners corners_seen = new();

  // Register addresses
  longint retry_addr[NumQubits];
  longint group_addr[NumQubits];
  longint herald_addr[NumQubits];
  longint apply_addr[NumQubits];
  longint command_addr[NumQubits];
  longint instr_addr[NumQubits];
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
    end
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
  bit full_mode;
  logic [63:0] ring_base;
  longint ring_size;

  task automatic reset_programmed();
    for (int q = 0; q < NumQubits; q++) begin
      retry_shadow[q] = 0;
      retry_active[q] = 0;
      group_shadow[q] = q;
      group_active[q] = q;
    end
    full_mode = 0;
    ring_base = '0;
    ring_size = 4096;
  endtask

  initial reset_programmed();

  // A register write acts once its response is OKAY
  function automatic void register_write(input longint addr, input logic [31:0] data);
    for (int q = 0; q < NumQubits; q++) begin
      if (addr == retry_addr[q]) retry_shadow[q] = int'(data[2:0]);
      if (addr == group_addr[q]) group_shadow[q] = int'(data[3:0]);
      if (addr == apply_addr[q] && data[0]) begin
        retry_active[q] = retry_shadow[q];
        group_active[q] = group_shadow[q];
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
        end
      end
    end
    if (addr == stream_ctrl_addr) full_mode = data[1];
    if (addr == ring_base_low_addr) ring_base[31:0] = data;
    if (addr == ring_base_high_addr) ring_base[63:32] = data;
    if (addr == ring_size_addr) ring_size = longint'(1) << data[4:0];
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

  longint burst_addr[$];
  int burst_beats[$];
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
        if (!full_mode || addr[4] == 1'b0) record_seen(beat);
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
    end
  end

endmodule
