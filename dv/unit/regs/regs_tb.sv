// Unit testbench of the host register block

module regs_tb;
  import aq_pkg::*;

  parameter int unsigned NUM_FEEDLINES = 2;
  parameter int unsigned QUBITS_PER_FEEDLINE = 8;
  localparam int unsigned NumQubits = NUM_FEEDLINES * QUBITS_PER_FEEDLINE;
  localparam int unsigned NumGroups = NumQubits;
  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned NumCounters = $bits(counter_event_t);

  // Access kinds of regs_dpi.c
  localparam int AccessRo = 0;
  localparam int AccessRw = 1;
  localparam int AccessW1c = 2;
  localparam int AccessWo = 3;
  localparam int AccessW1s = 4;

  import "DPI-C" function int aq_reg_build(
    input int feedlines,
    input int per_feedline
  );
  import "DPI-C" function int aq_reg_addr(input int i);
  import "DPI-C" function int aq_reg_reset(input int i);
  import "DPI-C" function int aq_reg_access(input int i);
  import "DPI-C" function int aq_reg_mask(input int i);
  import "DPI-C" function int aq_reg_test_value(input int i);
  import "DPI-C" function int aq_reg_index(input int i);
  import "DPI-C" function string aq_reg_name(input int i);
  import "DPI-C" function int aq_addr(
    input string name,
    input int index
  );
  import "DPI-C" function int aq_instr_lo(
    input int q,
    input int i
  );
  import "DPI-C" function int aq_instr_hi(
    input int q,
    input int i
  );
  import "DPI-C" function int aq_kernel(
    input int q,
    input int i
  );
  import "DPI-C" function int aq_ff_entry(
    input int t,
    input int e
  );
  import "DPI-C" function int aq_trace_i(
    input int b,
    input int n
  );
  import "DPI-C" function int aq_trace_q(
    input int b,
    input int n
  );
  import "DPI-C" function int aq_const(input string name);

  typedef logic [REG_ADDR_WIDTH-1:0] addr_t;
  typedef logic [REG_DATA_WIDTH-1:0] data_t;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MaxCycles)) begin
      $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
    end
  end

  // AXI4-Lite master
  logic awvalid = 1'b0;
  logic awready;
  addr_t awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  data_t wdata = '0;
  logic [3:0] wstrb = 4'hF;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  addr_t araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  data_t rdata;
  logic [1:0] rresp;
  logic irq;

  // Block inputs
  logic [NumQubits-1:0] qubit_idle = '0;
  logic [NumQubits-1:0] shot_start = '0;
  shot_t [NumQubits-1:0] shot = '0;
  logic [NumQubits-1:0][INSTR_WIDTH-1:0] instr_rdata;
  kernel_word_t [NumQubits-1:0] kernel_rdata;
  counter_event_t [NumQubits-1:0] counter_event = '0;
  cause_t [NumQubits-1:0] cause_event = '0;
  logic drop = 1'b0;
  qubit_id_t drop_qubit = '0;
  logic [31:0] stream_head = '0;
  logic stream_error = 1'b0;
  logic stream_busy = 1'b0;
  logic stream_tail_error = 1'b0;
  logic [NumGroups-1:0] group_halted = '0;
  halt_cause_e [NumGroups-1:0] group_halt_cause;
  qubit_id_t [NumGroups-1:0] group_halt_lane = '0;
  pc_t [NumGroups-1:0] group_halt_pc = '0;
  logic [NumQubits-1:0] lane_running = '0;
  logic [NumQubits-1:0] lane_halted = '0;
  pc_t [NumQubits-1:0] lane_pc = '0;
  time_t now = '0;
  time_t now_start = '0;
  logic now_load = 1'b0;
  logic now_run = 1'b0;
  shot_t shot_number = '0;
  logic timebase_running = 1'b0;
  logic timebase_done = 1'b0;
  logic [FF_TABLES-1:0] ff_busy = '0;
  logic [FF_TABLES-1:0] ff_open;
  ff_entry_t [FF_TABLES-1:0] ff_rdata;
  logic [NumQubits-1:0] track_alarm = '0;
  track_status_t [NumQubits-1:0] track_status = '0;
  track_snap_t track_snap_in;
  logic [DECODER_SEQ_WIDTH-1:0] dec_seq;
  logic [7:0] dec_drop_count = '0;
  logic [1:0] dec_status = '0;
  trace_status_t trace_status = '0;
  logic [TRACE_SUM_WIDTH-1:0] trace_rdata;
  logic trace_error;

  // Block outputs
  qubit_cfg_t [NumQubits-1:0] qubit_cfg;
  logic [NumQubits-1:0] reload;
  logic [NUM_FEEDLINES-1:0][ROTATION_WIDTH-1:0] rotation;
  timebase_cfg_t timebase_cfg;
  timebase_cmd_t timebase_cmd;
  stream_cfg_t stream_cfg;
  logic [NumGroups-1:0] run_cmd;
  logic [NumGroups-1:0] stop_cmd;
  logic [NumGroups-1:0] restart_cmd;
  logic [NumGroups-1:0][23:0] watchdog;
  logic [NumQubits-1:0] instr_req;
  logic instr_we;
  pc_t instr_addr;
  logic [INSTR_WIDTH-1:0] instr_wdata;
  logic [NumQubits-1:0] kernel_req;
  logic kernel_we;
  kernel_addr_t kernel_addr;
  kernel_word_t kernel_wdata;
  ff_table_cfg_t [FF_TABLES-1:0] ff_cfg;
  logic [FF_TABLES-1:0] ff_req;
  logic ff_we;
  ff_syndrome_t ff_addr;
  ff_entry_t ff_wdata;
  logic track_snap;
  qubit_id_t track_snap_qubit;
  decoder_cfg_t decoder_cfg;
  logic dec_seq_load;
  logic [DECODER_SEQ_WIDTH-1:0] dec_seq_value;
  trace_cfg_t trace_cfg;
  logic trace_req;
  logic [TRACE_ADDR_WIDTH-1:0] trace_addr;

  initial begin
    for (int g = 0; g < NumGroups; g++) begin
      group_halt_cause[g] = HALT_NONE;
    end
  end

  always @(posedge clk) begin
    if (now_load) begin
      now <= now_start;
    end else if (now_run) begin
      now <= now + 1'b1;
    end
  end

  aq_regs #(
      .NUM_FEEDLINES      (NUM_FEEDLINES),
      .QUBITS_PER_FEEDLINE(QUBITS_PER_FEEDLINE)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axil_awvalid_i  (awvalid),
      .s_axil_awready_o  (awready),
      .s_axil_awaddr_i   (awaddr),
      .s_axil_wvalid_i   (wvalid),
      .s_axil_wready_o   (wready),
      .s_axil_wdata_i    (wdata),
      .s_axil_wstrb_i    (wstrb),
      .s_axil_bvalid_o   (bvalid),
      .s_axil_bready_i   (bready),
      .s_axil_bresp_o    (bresp),
      .s_axil_arvalid_i  (arvalid),
      .s_axil_arready_o  (arready),
      .s_axil_araddr_i   (araddr),
      .s_axil_rvalid_o   (rvalid),
      .s_axil_rready_i   (rready),
      .s_axil_rdata_o    (rdata),
      .s_axil_rresp_o    (rresp),
      .irq_o             (irq),
      .qubit_cfg_o       (qubit_cfg),
      .reload_o          (reload),
      .rotation_o        (rotation),
      .timebase_cfg_o    (timebase_cfg),
      .timebase_cmd_o    (timebase_cmd),
      .stream_cfg_o      (stream_cfg),
      .run_cmd_o         (run_cmd),
      .stop_cmd_o        (stop_cmd),
      .restart_cmd_o     (restart_cmd),
      .watchdog_o        (watchdog),
      .qubit_idle_i      (qubit_idle),
      .shot_start_i      (shot_start),
      .shot_i            (shot),
      .instr_req_o       (instr_req),
      .instr_we_o        (instr_we),
      .instr_addr_o      (instr_addr),
      .instr_wdata_o     (instr_wdata),
      .instr_rdata_i     (instr_rdata),
      .instr_error_i     (instr_error),
      .kernel_req_o      (kernel_req),
      .kernel_we_o       (kernel_we),
      .kernel_addr_o     (kernel_addr),
      .kernel_wdata_o    (kernel_wdata),
      .kernel_rdata_i    (kernel_rdata),
      .ff_cfg_o          (ff_cfg),
      .ff_req_o          (ff_req),
      .ff_we_o           (ff_we),
      .ff_addr_o         (ff_addr),
      .ff_wdata_o        (ff_wdata),
      .ff_rdata_i        (ff_rdata),
      .ff_open_i         (ff_open),
      .counter_event_i   (counter_event),
      .cause_event_i     (cause_event),
      .drop_i            (drop),
      .drop_qubit_i      (drop_qubit),
      .stream_head_i     (stream_head),
      .stream_error_i    (stream_error),
      .stream_busy_i     (stream_busy),
      .tail_error_i      (stream_tail_error),
      .group_halted_i    (group_halted),
      .group_halt_cause_i(group_halt_cause),
      .group_halt_lane_i (group_halt_lane),
      .group_halt_pc_i   (group_halt_pc),
      .lane_running_i    (lane_running),
      .lane_halted_i     (lane_halted),
      .lane_pc_i         (lane_pc),
      .now_i             (now),
      .shot_number_i     (shot_number),
      .timebase_running_i(timebase_running),
      .timebase_done_i   (timebase_done),
      .trace_cfg_o       (trace_cfg),
      .trace_status_i    (trace_status),
      .trace_req_o       (trace_req),
      .trace_addr_o      (trace_addr),
      .trace_rdata_i     (trace_rdata),
      .trace_error_i     (trace_error),
      .track_alarm_i     (track_alarm),
      .track_status_i    (track_status),
      .track_snap_o      (track_snap),
      .track_snap_qubit_o(track_snap_qubit),
      .track_snap_i      (track_snap_in),
      .decoder_cfg_o     (decoder_cfg),
      .dec_seq_value_o   (dec_seq_value),
      .dec_seq_load_o    (dec_seq_load),
      .dec_seq_i         (dec_seq),
      .dec_drop_count_i  (dec_drop_count),
      .dec_status_i      (dec_status)
  );

  // The decoder port's sequence counter, reduced to its load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_seq <= '0;
    end else if (dec_seq_load) begin
      dec_seq <= dec_seq_value;
    end
  end

  // Checks
  int unsigned errors = 0;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  // RAM models. A request may only follow a cycle in which the qubit was idle. Like the top, the
  // model registers each request once before its RAM, so read data returns two cycles after the
  // request. The lane refuses an instruction request that reaches its RAM while lane_refuse is
  // set, which stands for a lane that left the stopped state or takes a run in that cycle. It
  // then writes nothing and answers with the error and the word at the address, so that a block
  // that ignored the refusal would return data.
  logic [INSTR_WIDTH-1:0] instr_mem[NumQubits][INSTR_DEPTH];
  kernel_word_t kernel_mem[NumQubits][KERNEL_DEPTH];
  logic [NumQubits-1:0] idle_prev = '0;
  int unsigned ram_busy_access = 0;
  logic [NumQubits-1:0] instr_req_q = '0;
  logic [NumQubits-1:0] lane_refuse = '0;
  logic [NumQubits-1:0] instr_error = '0;
  int unsigned lane_refusals = 0;
  logic instr_we_q;
  pc_t instr_addr_q;
  logic [INSTR_WIDTH-1:0] instr_wdata_q;
  logic [NumQubits-1:0] kernel_req_q = '0;
  logic kernel_we_q;
  kernel_addr_t kernel_addr_q;
  kernel_word_t kernel_wdata_q;

  always @(posedge clk) begin
    idle_prev <= qubit_idle;
    instr_req_q <= instr_req;
    instr_we_q <= instr_we;
    instr_addr_q <= instr_addr;
    instr_wdata_q <= instr_wdata;
    kernel_req_q <= kernel_req;
    kernel_we_q <= kernel_we;
    kernel_addr_q <= kernel_addr;
    kernel_wdata_q <= kernel_wdata;
    for (int q = 0; q < NumQubits; q++) begin
      if ((instr_req[q] || kernel_req[q]) && !idle_prev[q]) begin
        ram_busy_access++;
      end
      instr_error[q] <= instr_req_q[q] && lane_refuse[q];
      if (instr_req_q[q]) begin
        if (lane_refuse[q]) begin
          lane_refusals++;
        end
        if (instr_we_q && !lane_refuse[q]) begin
          instr_mem[q][instr_addr_q] <= instr_wdata_q;
        end else if (!instr_we_q) begin
          instr_rdata[q] <= instr_mem[q][instr_addr_q];
        end
      end
      if (kernel_req_q[q]) begin
        if (kernel_we_q) begin
          kernel_mem[q][kernel_addr_q] <= kernel_wdata_q;
        end else begin
          kernel_rdata[q] <= kernel_mem[q][kernel_addr_q];
        end
      end
    end
  end

  // Feedforward table RAMs behind the unit's host port. A table is open while it is disabled and
  // ff_busy, which stands for a lookup in flight, is low. Like the top, the model registers each
  // request once before its RAM, so read data returns two cycles after the request, and the read
  // data is random in every other cycle. A table reads its RAM for lookups from the cycle after its
  // enable is on the port, and a host request that reaches the RAM in such a cycle is counted.
  ff_entry_t ff_mem[FF_TABLES][FF_TABLE_DEPTH];
  logic [FF_TABLES-1:0] ff_open_prev = '0;
  logic [FF_TABLES-1:0] ff_lookup = '0;
  logic [FF_TABLES-1:0] ff_req_q = '0;
  logic ff_we_q;
  ff_syndrome_t ff_addr_q;
  ff_entry_t ff_wdata_q;
  int unsigned ff_closed_access = 0;
  int unsigned ff_collisions = 0;

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_ff_open
    assign ff_open[t] = !ff_cfg[t].enable && !ff_busy[t];
  end

  always @(posedge clk) begin
    ff_open_prev <= ff_open;
    ff_req_q <= ff_req;
    ff_we_q <= ff_we;
    ff_addr_q <= ff_addr;
    ff_wdata_q <= ff_wdata;
    for (int t = 0; t < FF_TABLES; t++) begin
      ff_lookup[t] <= ff_cfg[t].enable;
      if (ff_req[t] && !ff_open_prev[t]) begin
        ff_closed_access++;
      end
      if (ff_req_q[t] && ff_lookup[t]) begin
        ff_collisions++;
      end
      if (ff_req_q[t] && ff_we_q) begin
        ff_mem[t][ff_addr_q] <= ff_wdata_q;
      end
      if (ff_req_q[t] && !ff_we_q) begin
        ff_rdata[t] <= ff_mem[t][ff_addr_q];
      end else begin
        ff_rdata[t] <= $urandom;
      end
    end
  end

  // Trace unit stand-in. It answers a window read two cycles after the request, with the word at
  // the address, and refuses it when trace_refuse is set in the cycle after the request, where the
  // unit decides. The answer is random in every other cycle, so a block that took it in the wrong
  // cycle would return garbage.
  logic [TRACE_SUM_WIDTH-1:0] trace_mem[2**TRACE_ADDR_WIDTH];
  logic trace_req_q = 1'b0;
  logic [TRACE_ADDR_WIDTH-1:0] trace_addr_q;
  logic trace_refuse = 1'b0;
  int unsigned trace_requests = 0;
  longint unsigned trace_request_cycle = 0;

  always @(posedge clk) begin
    trace_req_q <= trace_req;
    trace_addr_q <= trace_addr;
    if (trace_req_q) begin
      trace_rdata <= trace_mem[trace_addr_q];
      trace_error <= trace_refuse;
    end else begin
      trace_rdata <= $urandom;
      trace_error <= 1'($urandom);
    end
    if (rst_n && trace_req) begin
      trace_requests++;
      trace_request_cycle <= cycle;
    end
  end

  // Tracker stand-in. Like the top, the model registers the snapshot request once, and like the
  // tracker it copies the qubit's state of that cycle, with NOW, and holds it until the next
  // request or a reset. The state is whatever the test puts into track_coef and track_centroid.
  boundary_set_t [NumQubits-1:0] track_coef = '0;
  centroid_t [NumQubits-1:0][NUM_CENTROIDS-1:0] track_centroid = '0;
  logic snap_request_q;
  qubit_id_t snap_qubit_q;
  int unsigned snap_requests = 0;
  longint unsigned snap_cycle = 0;
  longint unsigned handshake_cycle = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_request_q <= 1'b0;
      snap_qubit_q   <= '0;
      track_snap_in  <= '0;
    end else begin
      snap_request_q <= track_snap;
      if (track_snap) snap_qubit_q <= track_snap_qubit;
      if (snap_request_q) begin
        track_snap_in <= '{
            boundaries: track_coef[snap_qubit_q],
            centroid: track_centroid[snap_qubit_q],
            time_low: now[31:0],
            status: track_status[snap_qubit_q],
            qubit: snap_qubit_q
        };
      end
    end
  end

  // The cycle of each snapshot request and of the last write handshake, in the same count
  always @(posedge clk) begin
    if (awvalid && awready && wvalid && wready) handshake_cycle <= cycle;
    if (rst_n && track_snap) begin
      snap_requests++;
      snap_cycle <= cycle;
    end
  end

  // A qubit's reload is high in exactly the cycles in which its active set first shows a copy,
  // so the active set changes only with a reload
  qubit_cfg_t [NumQubits-1:0] cfg_before;
  int unsigned reloads[NumQubits];
  int unsigned cfg_without_reload = 0;

  initial begin
    for (int q = 0; q < NumQubits; q++) reloads[q] = 0;
  end

  always @(posedge clk) begin
    cfg_before <= qubit_cfg;
    for (int q = 0; q < NumQubits; q++) begin
      if (rst_n && reload[q]) reloads[q]++;
      if (rst_n && qubit_cfg[q] != cfg_before[q] && !reload[q]) cfg_without_reload++;
    end
  end

  // Command pulse counts
  int unsigned run_count[NumGroups];
  int unsigned stop_count[NumGroups];
  int unsigned restart_count[NumGroups];
  int unsigned tb_start_count = 0;
  int unsigned tb_stop_count = 0;
  int unsigned tb_soft_shot_count = 0;

  initial begin
    for (int g = 0; g < NumGroups; g++) begin
      run_count[g] = 0;
      stop_count[g] = 0;
      restart_count[g] = 0;
    end
  end

  always @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) begin
      if (run_cmd[g]) run_count[g]++;
      if (stop_cmd[g]) stop_count[g]++;
      if (restart_cmd[g]) restart_count[g]++;
    end
    if (timebase_cmd.start) tb_start_count++;
    if (timebase_cmd.stop) tb_stop_count++;
    if (timebase_cmd.soft_shot) tb_soft_shot_count++;
  end

  // Bus tasks. Everything is driven with nonblocking assignments right after a rising edge and
  // sampled at the next one. Handshakes complete at the edge where valid and ready are both high.
  int unsigned response_delay = 0;
  longint unsigned aw_edge;
  longint unsigned w_edge;
  longint unsigned ar_edge;

  task automatic axi_write(input addr_t addr, input data_t data, output logic [1:0] resp,
                           input logic [3:0] strb = 4'hF, input int aw_delay = 0,
                           input int w_delay = 0);
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        aw_edge = cycle;
        awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready);
        w_edge = cycle;
        wvalid <= 1'b0;
      end
    join
    repeat ($urandom_range(0, response_delay)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input addr_t addr, output data_t data, output logic [1:0] resp,
                          input int ar_delay = 0);
    repeat (ar_delay) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    ar_edge = cycle;
    arvalid <= 1'b0;
    repeat ($urandom_range(0, response_delay)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic write_expect(input addr_t addr, input data_t data, input logic [1:0] expected,
                              input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axi_write(addr, data, resp, strb);
    check(resp == expected, $sformatf(
          "write %05h <= %08h: resp %0d, expected %0d", addr, data, resp, expected));
  endtask

  task automatic write_ok(input addr_t addr, input data_t data);
    write_expect(addr, data, 2'(aq_const("RESP_OKAY")));
  endtask

  task automatic read_expect(input addr_t addr, input data_t expected,
                             input logic [1:0] resp_expected, input data_t mask = '1);
    data_t data;
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == resp_expected, $sformatf(
          "read %05h: resp %0d, expected %0d", addr, resp, resp_expected));
    check((data & mask) == (expected & mask), $sformatf(
          "read %05h: %08h, expected %08h", addr, data & mask, expected & mask));
  endtask

  task automatic read_ok(input addr_t addr, input data_t expected, input data_t mask = '1);
    read_expect(addr, expected, 2'(aq_const("RESP_OKAY")), mask);
  endtask

  task automatic read_value(input addr_t addr, output data_t data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == 2'(aq_const("RESP_OKAY")), $sformatf("read %05h: resp %0d", addr, resp));
  endtask

  function automatic addr_t reg_addr(string name, int index = 0);
    return addr_t'(aq_addr(name, index));
  endfunction

  function automatic cause_t cause_bits(string name1, string name2 = "");
    data_t bits = data_t'(aq_const(name1));
    if (name2 != "") bits |= data_t'(aq_const(name2));
    return cause_t'(bits[CAUSE_WIDTH-1:0]);
  endfunction

  function automatic logic [1:0] resp_code(string name);
    return 2'(aq_const(name));
  endfunction

  // Returns at the start of cycle n of a write whose address and data are handshaken together
  // (cycle 0). The block registers its event inputs, so an event on the port in cycle 1 meets the
  // write's execute cycle 2.
  task automatic at_write_cycle(input int n);
    @(posedge clk iff (awvalid && awready && wvalid && wready));
    repeat (n - 1) @(posedge clk);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Configuration words as software composes them from the header
  function automatic data_t cfg_word(string name, qubit_cfg_t cfg);
    case (name)
      "QCFG_NCO_FREQ": return cfg.nco_freq;
      "QCFG_NCO_PHASE": return cfg.nco_phase;
      "QCFG_SHIFT":
      return (data_t'(cfg.integ_shift) << aq_const(
          "SHIFT_INTEG_SHIFT"
      )) | (data_t'(cfg.disc_shift) << aq_const(
          "SHIFT_DISC_SHIFT"
      ));
      "QCFG_PULSE":
      return (data_t'(cfg.pi_pulse) << aq_const(
          "PULSE_PI_SHIFT"
      )) | (data_t'(cfg.identity_pulse) << aq_const(
          "PULSE_IDENTITY_SHIFT"
      )) | (data_t'(cfg.lru_pulse) << aq_const(
          "PULSE_LRU_SHIFT"
      )) | (data_t'(cfg.depletion_pulse) << aq_const(
          "PULSE_DEPLETION_SHIFT"
      ));
      "QCFG_BOUNDARY0_AB", "QCFG_BOUNDARY1_AB", "QCFG_BOUNDARY2_AB": begin
        int k = name.substr(13, 13).atoi();
        return (data_t'($unsigned(
            cfg.disc_a[k]
        )) << aq_const(
            "BOUNDARY_A_SHIFT"
        )) | (data_t'($unsigned(
            cfg.disc_b[k]
        )) << aq_const(
            "BOUNDARY_B_SHIFT"
        ));
      end
      "QCFG_BOUNDARY0_C", "QCFG_BOUNDARY1_C", "QCFG_BOUNDARY2_C": begin
        int k = name.substr(13, 13).atoi();
        return data_t'($unsigned(cfg.disc_c[k])) << aq_const("BOUNDARY_C_SHIFT");
      end
      "QCFG_TIMING":
      return (data_t'(cfg.pulse_slot) << aq_const(
          "TIMING_PULSE_SLOT_SHIFT"
      )) | (data_t'(cfg.settle) << aq_const(
          "TIMING_SETTLE_SHIFT"
      ));
      "QCFG_HERALD":
      return (data_t'(cfg.herald_length) << aq_const(
          "HERALD_LENGTH_SHIFT"
      )) | (data_t'(cfg.herald_enable) << aq_const(
          "HERALD_ENABLE_SHIFT"
      ));
      "QCFG_RETRY": return data_t'(cfg.retry_limit) << aq_const("RETRY_LIMIT_SHIFT");
      "QCFG_GROUP": return data_t'(cfg.group) << aq_const("GROUP_ID_SHIFT");
      "QCFG_FF_PULSE":
      return (data_t'(cfg.ff_pulse[0]) << aq_const(
          "FF_PULSE_FF1_SHIFT"
      )) | (data_t'(cfg.ff_pulse[1]) << aq_const(
          "FF_PULSE_FF2_SHIFT"
      )) | (data_t'(cfg.ff_pulse[2]) << aq_const(
          "FF_PULSE_FF3_SHIFT"
      ));
      "QCFG_TRACK_CTRL":
      return (data_t'(cfg.track_enable) << aq_const(
          "TRACK_CTRL_ENABLE_SHIFT"
      )) | (data_t'(cfg.track_shift) << aq_const(
          "TRACK_CTRL_SHIFT_SHIFT"
      )) | (data_t'(cfg.track_length) << aq_const(
          "TRACK_CTRL_LENGTH_SHIFT"
      ));
      "QCFG_TRACK_LIMIT_I": return cfg.track_limit_i;
      "QCFG_TRACK_LIMIT_Q": return cfg.track_limit_q;
      "QCFG_TRACK_MARGIN01":
      return (data_t'($unsigned(
          cfg.track_margin[0]
      )) << aq_const(
          "TRACK_MARGIN_EVEN_SHIFT"
      )) | (data_t'($unsigned(
          cfg.track_margin[1]
      )) << aq_const(
          "TRACK_MARGIN_ODD_SHIFT"
      ));
      "QCFG_TRACK_MARGIN2":
      return data_t'($unsigned(cfg.track_margin[2])) << aq_const("TRACK_MARGIN_EVEN_SHIFT");
      "QCFG_REF_GROUND_I": return cfg.track_ref[aq_const("STATE_GROUND")].i;
      "QCFG_REF_GROUND_Q": return cfg.track_ref[aq_const("STATE_GROUND")].q;
      "QCFG_REF_EXCITED_I": return cfg.track_ref[aq_const("STATE_EXCITED")].i;
      "QCFG_REF_EXCITED_Q": return cfg.track_ref[aq_const("STATE_EXCITED")].q;
      "QCFG_REF_LEAKAGE_I": return cfg.track_ref[aq_const("STATE_LEAKAGE")].i;
      "QCFG_REF_LEAKAGE_Q": return cfg.track_ref[aq_const("STATE_LEAKAGE")].q;
      "QCFG_DEPLETION":
      return data_t'(cfg.depletion_delay) << aq_const("DEPLETION_DELAY_SHIFT");
      "QCFG_SHELVE": begin
        data_t word = (data_t'(cfg.shelve_pulse) << aq_const("SHELVE_PULSE_SHIFT"))
            | (data_t'(cfg.shelved_pi_pulse) << aq_const("SHELVE_PI_SHIFT"))
            | (data_t'(cfg.shelve_lead) << aq_const("SHELVE_LEAD_SHIFT"));
        for (int j = 0; j < 4; j++) begin
          word |= data_t'(cfg.shelve_map[j]) << aq_const(
              $sformatf("SHELVE_MAP_ENTRY_SHIFT_%0d", j));
        end
        return word;
      end
      default: begin
        check(0, {"no configuration word ", name});
        return '0;
      end
    endcase
  endfunction

  localparam int CfgWords = 28;

  string cfg_names[CfgWords] = '{
      "QCFG_NCO_FREQ",
      "QCFG_NCO_PHASE",
      "QCFG_SHIFT",
      "QCFG_PULSE",
      "QCFG_BOUNDARY0_AB",
      "QCFG_BOUNDARY0_C",
      "QCFG_BOUNDARY1_AB",
      "QCFG_BOUNDARY1_C",
      "QCFG_BOUNDARY2_AB",
      "QCFG_BOUNDARY2_C",
      "QCFG_TIMING",
      "QCFG_HERALD",
      "QCFG_RETRY",
      "QCFG_GROUP",
      "QCFG_FF_PULSE",
      "QCFG_TRACK_CTRL",
      "QCFG_TRACK_LIMIT_I",
      "QCFG_TRACK_LIMIT_Q",
      "QCFG_TRACK_MARGIN01",
      "QCFG_TRACK_MARGIN2",
      "QCFG_REF_GROUND_I",
      "QCFG_REF_GROUND_Q",
      "QCFG_REF_EXCITED_I",
      "QCFG_REF_EXCITED_Q",
      "QCFG_REF_LEAKAGE_I",
      "QCFG_REF_LEAKAGE_Q",
      "QCFG_DEPLETION",
      "QCFG_SHELVE"
  };

  // Shelve fields of a SHELVE word, taken apart with the header's shifts
  function automatic qubit_cfg_t with_shelve(qubit_cfg_t cfg, data_t word);
    cfg.shelve_pulse = pulse_id_t'(word >> aq_const("SHELVE_PULSE_SHIFT"));
    cfg.shelved_pi_pulse = pulse_id_t'(word >> aq_const("SHELVE_PI_SHIFT"));
    cfg.shelve_lead = SHELVE_LEAD_WIDTH'(word >> aq_const("SHELVE_LEAD_SHIFT"));
    for (int j = 0; j < 4; j++) begin
      cfg.shelve_map[j] = qstate_e'(2'(word >> aq_const($sformatf("SHELVE_MAP_ENTRY_SHIFT_%0d", j))));
    end
    return cfg;
  endfunction

  function automatic qubit_cfg_t reset_cfg(int q);
    qubit_cfg_t cfg = '0;
    cfg.group = group_id_t'(q);
    return with_shelve(cfg, aq_const("SHELVE_RESET"));
  endfunction

  function automatic qubit_cfg_t random_cfg();
    qubit_cfg_t cfg;
    cfg.nco_freq = $urandom;
    cfg.nco_phase = $urandom;
    cfg.integ_shift = INTEG_SHIFT_WIDTH'($urandom);
    for (int k = 0; k < NUM_BOUNDARIES; k++) begin
      cfg.disc_a[k] = coef_t'($urandom);
      cfg.disc_b[k] = coef_t'($urandom);
      cfg.disc_c[k] = coef_t'($urandom);
    end
    cfg.disc_shift = THRESHOLD_SHIFT_WIDTH'($urandom);
    cfg.pi_pulse = pulse_id_t'($urandom);
    cfg.identity_pulse = pulse_id_t'($urandom);
    cfg.lru_pulse = pulse_id_t'($urandom);
    cfg.depletion_pulse = pulse_id_t'($urandom);
    cfg.depletion_delay = DEPLETION_DELAY_WIDTH'($urandom);
    cfg.shelve_pulse = pulse_id_t'($urandom);
    cfg.shelved_pi_pulse = pulse_id_t'($urandom);
    cfg.shelve_lead = SHELVE_LEAD_WIDTH'($urandom_range(SHELVE_LEAD_MIN, 255));
    for (int j = 0; j < 4; j++) begin
      cfg.shelve_map[j] = qstate_e'($urandom_range(0, 3));
    end
    for (int k = 0; k < FF_PULSES; k++) begin
      cfg.ff_pulse[k] = pulse_id_t'($urandom);
    end
    cfg.pulse_slot = SLOT_WIDTH'($urandom);
    cfg.settle = SLOT_WIDTH'($urandom);
    cfg.herald_length = window_len_t'($urandom);
    cfg.retry_limit = RETRY_WIDTH'($urandom);
    cfg.herald_enable = 1'($urandom);
    cfg.group = group_id_t'($urandom_range(0, NumGroups - 1));
    cfg.track_enable = 1'($urandom);
    cfg.track_shift = TRACK_SHIFT_WIDTH'($urandom);
    cfg.track_length = window_len_t'($urandom);
    cfg.track_limit_i = $urandom;
    cfg.track_limit_q = $urandom;
    for (int k = 0; k < NUM_BOUNDARIES; k++) begin
      cfg.track_margin[k] = coef_t'($urandom);
    end
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      cfg.track_ref[j].i = $urandom;
      cfg.track_ref[j].q = $urandom;
    end
    return cfg;
  endfunction

  task automatic write_cfg(input int q, input qubit_cfg_t cfg);
    for (int n = 0; n < CfgWords; n++) begin
      write_ok(reg_addr(cfg_names[n], q), cfg_word(cfg_names[n], cfg));
    end
  endtask

  task automatic read_cfg(input int q, input qubit_cfg_t cfg);
    for (int n = 0; n < CfgWords; n++) begin
      read_ok(reg_addr(cfg_names[n], q), cfg_word(cfg_names[n], cfg));
    end
  endtask

  // Tests
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic finish_test(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] %s: pass", cycle, name);
    end else begin
      failed++;
      $display("[%0d] %s: FAIL (%0d errors)", cycle, name, errors - errors_before);
    end
  endtask

  // Reset holds every port quiet even while the master offers transfers, and an access offered
  // in the first cycle after reset completes normally.
  task automatic test_reset_first_cycle();
    int unsigned errors_at_start = errors;
    logic [1:0] resp;
    data_t data;

    awvalid <= 1'b1;
    awaddr  <= reg_addr("SCRATCH");
    wvalid  <= 1'b1;
    wdata   <= 32'h1357_2468;
    wstrb   <= 4'hF;
    arvalid <= 1'b1;
    araddr  <= reg_addr("ID");
    bready  <= 1'b1;
    rready  <= 1'b1;
    repeat (6) begin
      @(posedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
            "a port is active in reset");
      check(
          !(|run_cmd) && !(|stop_cmd) && !(|restart_cmd) && !(|timebase_cmd) &&
            !(|instr_req) && !(|kernel_req) && !(|ff_req),
          "a command or RAM request in reset");
    end
    rst_n <= 1'b1;

    fork
      begin
        do @(posedge clk); while (!(awready && wready));
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        do @(posedge clk); while (!bvalid);
        check(bresp == resp_code("RESP_OKAY"), "first write refused");
      end
      begin
        do @(posedge clk); while (!arready);
        arvalid <= 1'b0;
        do @(posedge clk); while (!rvalid);
        check(rdata == data_t'(aq_reg_reset(0)) && rresp == resp_code("RESP_OKAY"), $sformatf(
              "first read returned %08h", rdata));
      end
    join
    bready <= 1'b0;
    rready <= 1'b0;
    @(posedge clk);
    axi_read(reg_addr("SCRATCH"), data, resp);
    check(data == 32'h1357_2468, $sformatf("first write lost: SCRATCH %08h", data));
    write_ok(reg_addr("SCRATCH"), '0);
    finish_test("reset_first_cycle", errors_at_start);
  endtask

  // A reset in the middle of a read and a write drops both responses and restores every register
  task automatic test_reset_mid_traffic();
    int unsigned errors_at_start = errors;
    qubit_cfg_t  cfg = random_cfg();

    qubit_idle <= '1;
    write_ok(reg_addr("SCRATCH"), 32'hFFFF_0000);
    write_cfg(0, cfg);
    write_ok(reg_addr("QCFG_APPLY", 0), 1);
    write_ok(reg_addr("FF_MASK", FF_TABLES - 1), 32'h0000_0F0F);
    write_ok(reg_addr("FF_STATES", FF_TABLES - 1), '1);
    write_ok(reg_addr("FF_CTRL", FF_TABLES - 1), aq_const("FF_CTRL_ENABLE"));
    write_ok(reg_addr("TRACE_CTRL"), trace_word(1, 1, NumQubits - 1, 7'h7F, 77));
    @(posedge clk);
    check(qubit_cfg[0] == cfg, "configuration not applied before the reset test");
    check(trace_cfg.arm, "trace run not armed before the reset test");
    check(ff_cfg[FF_TABLES-1] != '0, "table settings not on their port before the reset test");

    arvalid <= 1'b1;
    araddr  <= addr_t'(aq_kernel(0, 5));
    awvalid <= 1'b1;
    awaddr  <= reg_addr("SCRATCH");
    wvalid  <= 1'b1;
    wdata   <= 32'h0000_FFFF;
    do @(posedge clk); while (!(arready && awready && wready));
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      check(!bvalid && !rvalid && !awready && !arready, "response or ready during reset");
    end
    rst_n  <= 1'b1;
    bready <= 1'b1;
    rready <= 1'b1;
    repeat (12) begin
      @(posedge clk);
      check(!bvalid && !rvalid, "stale response after reset");
    end
    bready <= 1'b0;
    rready <= 1'b0;
    check(qubit_cfg[0] == reset_cfg(0), "active configuration survived reset");
    check(ff_cfg == '0, "table settings survived reset");
    check(trace_cfg == trace_reset_cfg(), "trace settings survived reset");
    read_ok(reg_addr("SCRATCH"), '0);
    read_ok(reg_addr("TRACE_CTRL"), aq_const("TRACE_CTRL_RESET"));
    read_ok(reg_addr("QCFG_NCO_FREQ", 0), '0);
    qubit_idle <= '0;
    @(posedge clk);
    finish_test("reset_mid_traffic", errors_at_start);
  endtask

  // Reset value and access kind of every register, through the header's addresses
  task automatic test_reset_values();
    int unsigned errors_at_start = errors;
    int count = aq_reg_build(NUM_FEEDLINES, QUBITS_PER_FEEDLINE);
    data_t data;
    logic [1:0] resp;

    check(count > 0, "empty register table");
    for (int i = 0; i < count; i++) begin
      axi_read(addr_t'(aq_reg_addr(i)), data, resp);
      check(resp == resp_code("RESP_OKAY") && data == data_t'(aq_reg_reset(i)), $sformatf(
            "%s[%0d] at %05h: reset %08h resp %0d, expected %08h",
            aq_reg_name(
                i
            ),
            aq_reg_index(
                i
            ),
            aq_reg_addr(
                i
            ),
            data,
            resp,
            aq_reg_reset(
                i
            )
            ));
    end
    finish_test("reset_values", errors_at_start);
  endtask

  task automatic test_access_kinds();
    int unsigned errors_at_start = errors;
    int count = aq_reg_build(NUM_FEEDLINES, QUBITS_PER_FEEDLINE);
    data_t data;
    addr_t addr;
    data_t reset;
    data_t mask;
    data_t value;

    for (int i = 0; i < count; i++) begin
      addr  = addr_t'(aq_reg_addr(i));
      reset = data_t'(aq_reg_reset(i));
      mask  = data_t'(aq_reg_mask(i));
      value = data_t'(aq_reg_test_value(i));
      unique case (aq_reg_access(
          i
      ))
        AccessRo: begin
          write_ok(addr, ~reset);
          read_ok(addr, reset);
        end
        AccessRw: begin
          write_ok(addr, value);
          read_value(addr, data);
          check(data == (value & mask), $sformatf(
                "%s[%0d]: wrote %08h, read %08h, mask %08h",
                aq_reg_name(
                    i
                ),
                aq_reg_index(
                    i
                ),
                value,
                data,
                mask
                ));
          write_ok(addr, reset);
          read_ok(addr, reset);
        end
        AccessW1c: begin
          write_ok(addr, '1);
          read_ok(addr, '0);
        end
        AccessWo: begin
          write_ok(addr, '0);
          read_ok(addr, '0);
        end
        AccessW1s: begin
          write_ok(addr, '0);
          read_ok(addr, '0);
        end
        default: check(0, $sformatf("unknown access kind of %s", aq_reg_name(i)));
      endcase
    end
    finish_test("access_kinds", errors_at_start);
  endtask

  // Unmapped, unaligned and partial accesses
  task automatic test_decode_errors();
    int unsigned errors_at_start = errors;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    logic [1:0] decerr = resp_code("RESP_DECERR");

    write_ok(reg_addr("SCRATCH"), 32'h600D_600D);
    read_expect(reg_addr("SCRATCH") + 2, '0, slverr);
    write_expect(reg_addr("SCRATCH") + 1, 32'hBAD0_0001, slverr);
    write_expect(reg_addr("SCRATCH"), 32'hBAD0_0002, slverr, 4'h3);
    read_ok(reg_addr("SCRATCH"), 32'h600D_600D);

    read_expect(18'h000F8, '0, decerr);
    write_expect(18'h000F8, '1, decerr);
    read_expect(18'h02000, '0, decerr);
    read_expect(reg_addr("QCFG_SHELVE", 0) + 4, '0, decerr);
    write_expect(reg_addr("QCFG_SHELVE", NumQubits - 1) + 4, '1, decerr);
    read_expect(reg_addr("QCFG_SHELVE", 0) + 'h88, '0, decerr);
    read_expect(reg_addr("GROUP_WATCHDOG", 0) + 4, '0, decerr);
    read_expect(reg_addr("QSTATUS_TRACK", 0) + 4, '0, decerr);
    read_expect(reg_addr("COUNTER_LRU", 0) + 4, '0, decerr);
    write_expect(reg_addr("COUNTER_LRU", NumQubits - 1) + 'hC, '1, decerr);
    read_expect(18'h06040, '0, decerr);
    write_expect(18'h060FC, '1, decerr);
    read_expect(18'h06FFC, '0, decerr);
    read_expect(18'h0700C, '0, decerr);
    write_expect(18'h0700C, '1, decerr);
    read_expect(reg_addr("SNAP_B2_C") + 4, '0, decerr);
    read_expect(18'h07FFC, '0, decerr);
    read_expect(18'h08000, '0, decerr);
    write_expect(reg_addr("TRACK_SNAP") + 2, '0, slverr);
    read_expect(18'h31000, '0, decerr);
    write_expect(18'h31000, '1, decerr);
    read_expect(18'h37FFC, '0, decerr);
    read_expect(18'h3C000, '0, decerr);
    write_expect(18'h3C000, '1, decerr);
    read_expect(18'h00108, '0, decerr);
    write_expect(18'h0010C, '1, decerr);
    read_expect(18'h00130, '0, decerr);
    read_expect(addr_t'(aq_trace_q(1, 5)) + 1, '0, slverr);
    write_expect(reg_addr("TRACE_CTRL") + 2, '0, slverr);
    write_expect(18'h3FFFC, '1, decerr);
    read_expect(addr_t'(aq_ff_entry(0, 0)) + 2, '0, slverr);
    write_expect(reg_addr("FF_MASK", 0) + 1, '0, slverr);
    if (NumQubits < MAX_QUBITS) begin
      read_expect(reg_addr("QCFG_NCO_FREQ", 0) + addr_t'(NumQubits * 'h100), '0, decerr);
      read_expect(addr_t'(aq_instr_lo(NumQubits, 0)), '0, decerr);
      write_expect(addr_t'(aq_kernel(NumQubits, 0)), '0, decerr);
      read_expect(reg_addr("GROUP_STATUS", 0) + addr_t'(NumQubits * 'h20), '0, decerr);
      read_expect(reg_addr("COUNTER_ATTEMPTS", 0) + addr_t'(NumQubits * 'h20), '0, decerr);
      write_expect(reg_addr("COUNTER_LRU", 0) + addr_t'(NumQubits * 'h20), '1, decerr);
    end
    read_ok(reg_addr("SCRATCH"), 32'h600D_600D);
    finish_test("decode_errors", errors_at_start);
  endtask

  // Shadows applied at a shot start, with the write split around the strobe
  task automatic test_apply_at_shot(input int q);
    int unsigned errors_at_start = errors;
    qubit_cfg_t old_cfg = qubit_cfg[q];
    qubit_cfg_t new_cfg = random_cfg();
    qubit_cfg_t other_cfg[NumQubits];
    shot_t shot_value = $urandom;
    logic [1:0] slverr = resp_code("RESP_SLVERR");

    for (int n = 0; n < NumQubits; n++) other_cfg[n] = qubit_cfg[n];
    qubit_idle[q] <= 1'b0;
    @(posedge clk);

    // The first half before the strobe, the second half after it
    for (int n = 0; n < 7; n++) begin
      write_ok(reg_addr(cfg_names[n], q), cfg_word(cfg_names[n], new_cfg));
    end
    shot[q] <= $urandom;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    @(posedge clk);
    check(qubit_cfg[q] == old_cfg, "half a set reached the active copy");
    for (int n = 7; n < CfgWords; n++) begin
      write_ok(reg_addr(cfg_names[n], q), cfg_word(cfg_names[n], new_cfg));
    end
    check(qubit_cfg[q] == old_cfg, "shadow write reached the active copy");

    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    read_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    write_expect(reg_addr("QCFG_NCO_FREQ", q), ~new_cfg.nco_freq, slverr);
    read_ok(reg_addr("QCFG_NCO_FREQ", q), new_cfg.nco_freq);
    wait_cycles($urandom_range(1, 20));
    check(qubit_cfg[q] == old_cfg, "applied before the shot start");

    // The copy lands at the end of the cycle after the shot start
    shot[q] <= shot_value;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    shot[q] <= ~shot_value;
    check(qubit_cfg[q] == old_cfg, "applied in the shot start cycle");
    @(posedge clk);
    check(qubit_cfg[q] == old_cfg, "applied in the cycle after the shot start");
    @(posedge clk);
    check(qubit_cfg[q] == new_cfg, $sformatf(
          "not applied after the shot start: %h, expected %h", qubit_cfg[q], new_cfg));
    for (int n = 0; n < NumQubits; n++) begin
      if (n != q) check(qubit_cfg[n] == other_cfg[n], $sformatf("qubit %0d changed", n));
    end
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    read_ok(reg_addr("QCFG_APPLIED_SHOT", q), shot_value);
    read_cfg(q, new_cfg);

    // A shot start one cycle before the APPLY write executes takes the copy
    old_cfg = new_cfg;
    new_cfg = random_cfg();
    write_cfg(q, new_cfg);
    shot_value = $urandom;
    fork
      write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
      begin
        at_write_cycle(1);
        shot[q] <= shot_value;
        shot_start[q] <= 1'b1;
        @(posedge clk);
        shot_start[q] <= 1'b0;
        check(qubit_cfg[q] == old_cfg, "changed before the apply executed");
      end
    join
    check(qubit_cfg[q] == new_cfg, "APPLY missed a shot start in its cycle 1");
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    read_ok(reg_addr("QCFG_APPLIED_SHOT", q), shot_value);

    // One in the handshake cycle comes too early, and the copy waits for the next shot start.
    // The bus is idle, so the handshake completes at the first edge.
    old_cfg = new_cfg;
    new_cfg = random_cfg();
    write_cfg(q, new_cfg);
    @(posedge clk);
    fork
      write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
      begin
        shot[q] <= ~shot_value;
        shot_start[q] <= 1'b1;
        @(posedge clk);
        check(awvalid && awready && wvalid && wready, "APPLY handshake not in the first cycle");
        shot_start[q] <= 1'b0;
      end
    join
    wait_cycles(2);
    check(qubit_cfg[q] == old_cfg, "APPLY took a shot start of its handshake cycle");
    read_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    shot_value = $urandom;
    shot[q] <= shot_value;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    wait_cycles(2);
    check(qubit_cfg[q] == new_cfg, "pending APPLY missed the next shot start");
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    read_ok(reg_addr("QCFG_APPLIED_SHOT", q), shot_value);
    finish_test($sformatf("apply_at_shot q%0d", q), errors_at_start);
  endtask

  // Apply at once while idle, and as soon as a busy qubit becomes idle
  task automatic test_apply_idle(input int q);
    int unsigned errors_at_start = errors;
    qubit_cfg_t old_cfg;
    qubit_cfg_t new_cfg = random_cfg();
    shot_t shot_value = $urandom;

    // APPLIED_SHOT of an idle copy is the shot latched at the lane's last shot start
    qubit_idle[q] <= 1'b0;
    shot[q] <= shot_value;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    shot[q] <= ~shot_value;
    qubit_idle[q] <= 1'b1;
    write_cfg(q, new_cfg);
    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    check(qubit_cfg[q] == new_cfg, "idle apply not done by the write response");
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    read_ok(reg_addr("QCFG_APPLIED_SHOT", q), shot_value);

    old_cfg = new_cfg;
    new_cfg = random_cfg();
    qubit_idle[q] <= 1'b0;
    write_cfg(q, new_cfg);
    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    wait_cycles($urandom_range(1, 10));
    check(qubit_cfg[q] == old_cfg, "applied while busy");
    shot[q] <= $urandom;
    qubit_idle[q] <= 1'b1;
    @(posedge clk);
    check(qubit_cfg[q] == old_cfg, "applied in the first idle cycle");
    @(posedge clk);
    check(qubit_cfg[q] == old_cfg, "applied in the second idle cycle");
    @(posedge clk);
    check(qubit_cfg[q] == new_cfg, "not applied when the qubit became idle");
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    read_ok(reg_addr("QCFG_APPLIED_SHOT", q), shot_value);

    // A group this build does not have is refused
    if (NumGroups < 16) begin
      write_expect(reg_addr("QCFG_GROUP", q), NumGroups, resp_code("RESP_SLVERR"));
      read_ok(reg_addr("QCFG_GROUP", q), data_t'(new_cfg.group));
    end
    qubit_idle[q] <= 1'b0;
    finish_test($sformatf("apply_idle q%0d", q), errors_at_start);
  endtask

  // Host windows onto the RAMs, refused while the qubit is busy
  task automatic test_ram_windows(input int q);
    int unsigned errors_at_start = errors;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    int unsigned busy_before = ram_busy_access;
    logic [INSTR_WIDTH-1:0] word;
    kernel_word_t weight;
    int i;
    int j;

    for (int n = 0; n < INSTR_DEPTH; n++) instr_mem[q][n] = INSTR_WIDTH'({$urandom, $urandom});
    for (int n = 0; n < KERNEL_DEPTH; n++) kernel_mem[q][n] = $urandom;

    // Busy: refused, nothing reaches the RAM
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    i = $urandom_range(0, INSTR_DEPTH - 1);
    j = $urandom_range(0, KERNEL_DEPTH - 1);
    word = instr_mem[q][i];
    weight = kernel_mem[q][j];
    read_expect(addr_t'(aq_instr_lo(q, i)), '0, slverr);
    read_expect(addr_t'(aq_instr_hi(q, i)), '0, slverr);
    write_expect(addr_t'(aq_instr_lo(q, i)), ~word[31:0], slverr);
    write_expect(addr_t'(aq_instr_hi(q, i)), data_t'(16'(~word[47:32])), slverr);
    read_expect(addr_t'(aq_kernel(q, j)), '0, slverr);
    write_expect(addr_t'(aq_kernel(q, j)), ~weight, slverr);
    check(instr_mem[q][i] == word && kernel_mem[q][j] == weight, "refused write reached a RAM");

    // Idle: reads return the RAM, writes commit
    qubit_idle[q] <= 1'b1;
    @(posedge clk);
    read_ok(addr_t'(aq_instr_lo(q, i)), word[31:0]);
    read_ok(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]));
    read_ok(addr_t'(aq_kernel(q, j)), weight);
    for (int n = 0; n < 8; n++) begin
      i = (n == 0) ? 0 : (n == 1) ? INSTR_DEPTH - 1 : $urandom_range(0, INSTR_DEPTH - 1);
      j = (n == 0) ? 0 : (n == 1) ? KERNEL_DEPTH - 1 : $urandom_range(0, KERNEL_DEPTH - 1);
      word = INSTR_WIDTH'({$urandom, $urandom});
      weight = $urandom;
      write_ok(addr_t'(aq_instr_lo(q, i)), word[31:0]);
      check(instr_mem[q][i] != word, "low word committed on its own");
      write_ok(addr_t'(aq_instr_hi(q, i)), {16'hFFFF, word[47:32]});
      write_ok(addr_t'(aq_kernel(q, j)), weight);
      wait_cycles(2);
      check(instr_mem[q][i] == word, $sformatf(
            "instruction %0d: RAM %012h, expected %012h", i, instr_mem[q][i], word));
      check(kernel_mem[q][j] == weight, $sformatf(
            "weight %0d: RAM %08h, expected %08h", j, kernel_mem[q][j], weight));
      read_ok(addr_t'(aq_instr_lo(q, i)), word[31:0]);
      read_ok(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]));
      read_ok(addr_t'(aq_kernel(q, j)), weight);
    end

    // A refused low word leaves the staged one alone
    i = $urandom_range(0, INSTR_DEPTH - 1);
    word = INSTR_WIDTH'({$urandom, $urandom});
    write_ok(addr_t'(aq_instr_lo(q, i)), word[31:0]);
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    write_expect(addr_t'(aq_instr_lo(q, i)), ~word[31:0], slverr);
    qubit_idle[q] <= 1'b1;
    @(posedge clk);
    write_ok(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]));
    read_ok(addr_t'(aq_instr_lo(q, i)), word[31:0]);

    // A window read and a window write meeting on the shared RAM port
    for (int delay = 0; delay < 4; delay++) begin
      data_t data;
      logic [1:0] resp;
      j = $urandom_range(0, KERNEL_DEPTH - 2);
      weight = $urandom;
      fork
        write_ok(addr_t'(aq_kernel(q, j)), weight);
        begin
          axi_read(addr_t'(aq_kernel(q, j + 1)), data, resp, delay);
          check(resp == resp_code("RESP_OKAY") && data == kernel_mem[q][j+1], $sformatf(
                "window read beside a write (delay %0d): %08h", delay, data));
        end
      join
      wait_cycles(2);
      check(kernel_mem[q][j] == weight, $sformatf("window write beside a read (delay %0d)", delay));
    end

    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    read_expect(addr_t'(aq_kernel(q, 1)), '0, slverr);
    check(ram_busy_access == busy_before, "RAM request while the qubit was busy");
    finish_test($sformatf("ram_windows q%0d", q), errors_at_start);
  endtask

  // Saturation, and a clear or load that meets an increment in its execute cycle
  task automatic pulse_counter_event(input int q, input int c);
    counter_event[q][c] <= 1'b1;
    @(posedge clk);
    counter_event[q][c] <= 1'b0;
  endtask

  // Counter registers in the order of their counter_event_t bits
  string counter_names[NumCounters] = '{
      "COUNTER_ATTEMPTS",
      "COUNTER_HERALD_FAIL",
      "COUNTER_LEAKAGE",
      "COUNTER_DISCARD",
      "COUNTER_LRU"
  };

  task automatic test_counters(input int q);
    int unsigned errors_at_start = errors;
    string names[NumCounters] = counter_names;
    data_t max = data_t'(aq_const("COUNTER_MAX"));
    int high_cycles;
    int length;

    for (int c = 0; c < NumCounters; c++) begin
      addr_t addr = reg_addr(names[c], q);
      int events = $urandom_range(1, 20);

      write_ok(addr, max - 1);
      pulse_counter_event(q, c);
      @(posedge clk);
      read_ok(addr, max);
      pulse_counter_event(q, c);
      @(posedge clk);
      counter_event[q][c] <= 1'b1;
      wait_cycles(3);
      counter_event[q][c] <= 1'b0;
      @(posedge clk);
      read_ok(addr, max);

      fork
        write_ok(addr, '0);
        begin
          at_write_cycle(1);
          counter_event[q][c] <= 1'b1;
          @(posedge clk);
          counter_event[q][c] <= 1'b0;
        end
      join
      read_ok(addr, 1);

      fork
        write_ok(addr, 32'h0000_0100);
        begin
          at_write_cycle(1);
          counter_event[q][c] <= 1'b1;
          @(posedge clk);
          counter_event[q][c] <= 1'b0;
        end
      join
      read_ok(addr, 32'h0000_0101);

      write_ok(addr, '0);
      high_cycles = 0;
      for (int n = 0; n < events; n++) begin
        length = $urandom_range(1, 3);
        counter_event[q][c] <= 1'b1;
        wait_cycles(length);
        counter_event[q][c] <= 1'b0;
        high_cycles += length;
        wait_cycles($urandom_range(1, 2));
      end
      @(posedge clk);
      read_ok(addr, high_cycles);
    end

    // The clear command meets an event on each counter in turn
    for (int hit = 0; hit < NumCounters; hit++) begin
      for (int c = 0; c < NumCounters; c++) write_ok(reg_addr(names[c], q), 32'h55);
      fork
        write_ok(reg_addr("CMD"), aq_const("CMD_COUNTER_CLEAR"));
        begin
          at_write_cycle(1);
          counter_event[q][hit] <= 1'b1;
          @(posedge clk);
          counter_event[q][hit] <= 1'b0;
        end
      join
      for (int c = 0; c < NumCounters; c++) read_ok(reg_addr(names[c], q), (c == hit) ? 1 : 0);
    end
    finish_test($sformatf("counters q%0d", q), errors_at_start);
  endtask

  // Counter block layout and the PULSE field against the numbers of the register map, not the
  // header: base 0x04000, 0x20 per qubit, counters 4 bytes apart in counter_event_t bit order
  task automatic test_counter_layout();
    int unsigned errors_at_start = errors;
    addr_t literal;
    data_t value;
    int ends[2] = '{0, NumQubits - 1};

    check(aq_const("COUNTER_STRIDE") == 'h20, "header counter stride");
    check(aq_const("PULSE_LRU_SHIFT") == 16, "header lru pulse field");
    for (int q = 0; q < NumQubits; q++) begin
      for (int c = 0; c < NumCounters; c++) begin
        literal = addr_t'('h04000 + 'h20 * q + 4 * c);
        check(reg_addr(counter_names[c], q) == literal, $sformatf(
              "%s[%0d] at %05h, map says %05h", counter_names[c], q, reg_addr(counter_names[c], q),
              literal));
        write_ok(literal, {8'(q), 8'(c), 16'hC0DE});
      end
    end
    for (int q = 0; q < NumQubits; q++) begin
      for (int c = 0; c < NumCounters; c++) begin
        read_ok(reg_addr(counter_names[c], q), {8'(q), 8'(c), 16'hC0DE});
      end
    end

    // The lru event reaches the LRU counter of its own qubit and nothing else
    foreach (ends[k]) begin
      int q = ends[k];
      counter_event[q].lru <= 1'b1;
      @(posedge clk);
      counter_event[q].lru <= 1'b0;
      wait_cycles(2);
      for (int n = 0; n < NumQubits; n++) begin
        for (int c = 0; c < NumCounters; c++) begin
          value = {8'(n), 8'(c), 16'hC0DE};
          if (counter_names[c] == "COUNTER_LRU" && (n == q || n == ends[0])) value++;
          read_ok(reg_addr(counter_names[c], n), value);
        end
      end
    end
    write_ok(reg_addr("CMD"), aq_const("CMD_COUNTER_CLEAR"));
    for (int c = 0; c < NumCounters; c++) begin
      read_ok(reg_addr(counter_names[c], NumQubits - 1), '0);
    end
    finish_test("counter_layout", errors_at_start);
  endtask

  task automatic pulse_drop(input int q);
    drop <= 1'b1;
    drop_qubit <= qubit_id_t'(q);
    @(posedge clk);
    drop <= 1'b0;
  endtask

  task automatic test_drop_counter();
    int unsigned errors_at_start = errors;
    addr_t addr = reg_addr("DROP_COUNT");
    data_t max = data_t'(aq_const("COUNTER_MAX"));

    write_ok(addr, max - 1);
    pulse_drop(0);
    pulse_drop(1);
    pulse_drop(0);
    @(posedge clk);
    read_ok(addr, max);
    fork
      write_ok(addr, '0);
      begin
        at_write_cycle(1);
        pulse_drop(NumQubits - 1);
      end
    join
    read_ok(addr, 1);
    fork
      write_ok(reg_addr("CMD"), aq_const("CMD_COUNTER_CLEAR"));
      begin
        at_write_cycle(1);
        pulse_drop(0);
      end
    join
    read_ok(addr, 1);
    write_ok(reg_addr("CMD"), aq_const("CMD_COUNTER_CLEAR") | aq_const("CMD_ERROR_CLEAR"));
    read_ok(addr, 0);
    finish_test("drop_counter", errors_at_start);
  endtask

  // Sticky errors, with a set and a clear in the same cycle
  task automatic test_sticky(input int q);
    int unsigned errors_at_start = errors;
    data_t timeout = aq_const("CAUSE_TIMEOUT");
    data_t late = aq_const("CAUSE_LATE");
    data_t overflow = aq_const("CAUSE_OVERFLOW");
    addr_t status = reg_addr("QSTATUS_ERROR", q);

    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
    write_ok(reg_addr("INT_STATUS"), '1);
    read_ok(status, '0);

    cause_event[q] <= cause_bits("CAUSE_TIMEOUT", "CAUSE_LATE");
    @(posedge clk);
    cause_event[q] <= '0;
    @(posedge clk);
    read_ok(status, timeout | late);
    read_ok(reg_addr("ERROR_CAUSE"), timeout | late);
    read_ok(reg_addr("ERROR_QUBIT"), data_t'(1) << q);
    read_ok(reg_addr("INT_STATUS"), aq_const("INT_ERROR"));

    fork
      write_ok(status, timeout | late);
      begin
        at_write_cycle(1);
        cause_event[q] <= cause_bits("CAUSE_TIMEOUT");
        @(posedge clk);
        cause_event[q] <= '0;
      end
    join
    read_ok(status, timeout);
    write_ok(status, '0);
    read_ok(status, timeout);
    write_ok(status, timeout);
    read_ok(status, '0);
    read_ok(reg_addr("ERROR_QUBIT"), '0);

    fork
      write_ok(reg_addr("ERROR_CAUSE"), '1);
      begin
        at_write_cycle(1);
        cause_event[q] <= cause_bits("CAUSE_ADC");
        @(posedge clk);
        cause_event[q] <= '0;
      end
    join
    read_ok(reg_addr("ERROR_CAUSE"), aq_const("CAUSE_ADC"));

    pulse_drop(q);
    @(posedge clk);
    read_ok(status, aq_const("CAUSE_ADC") | overflow);
    for (int n = 0; n < NumQubits; n++) begin
      if (n != q) read_ok(reg_addr("QSTATUS_ERROR", n), '0);
    end
    read_ok(reg_addr("ERROR_CAUSE"), aq_const("CAUSE_ADC") | overflow);

    fork
      write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
      begin
        at_write_cycle(1);
        cause_event[q] <= cause_bits("CAUSE_HALT");
        @(posedge clk);
        cause_event[q] <= '0;
      end
    join
    read_ok(status, aq_const("CAUSE_HALT"));
    read_ok(reg_addr("ERROR_CAUSE"), aq_const("CAUSE_HALT"));

    // Exhausted retries and a drop of the same qubit in one cycle
    cause_event[q] <= cause_bits("CAUSE_EXHAUSTED");
    drop <= 1'b1;
    drop_qubit <= qubit_id_t'(q);
    @(posedge clk);
    cause_event[q] <= '0;
    drop <= 1'b0;
    @(posedge clk);
    read_ok(status, aq_const("CAUSE_HALT") | aq_const("CAUSE_EXHAUSTED") | overflow);
    read_ok(reg_addr("ERROR_CAUSE"), aq_const("CAUSE_HALT") | aq_const("CAUSE_EXHAUSTED"
            ) | overflow);
    write_ok(status, aq_const("CAUSE_EXHAUSTED"));
    read_ok(status, aq_const("CAUSE_HALT") | overflow);
    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR") | aq_const("CMD_COUNTER_CLEAR"));
    write_ok(reg_addr("INT_STATUS"), '1);
    read_ok(status, '0);
    read_ok(reg_addr("ERROR_CAUSE"), '0);
    finish_test($sformatf("sticky q%0d", q), errors_at_start);
  endtask

  // Tracking settings against the numbers of the register map, written to the shadows and applied
  // with a reload in the first cycle of the new set. A copy reloads even when it changes nothing.
  task automatic test_track_config(input int q);
    int unsigned errors_at_start = errors;
    addr_t base = addr_t'('h01000 + 'h100 * q);
    string names[11] = '{
        "QCFG_TRACK_CTRL",
        "QCFG_TRACK_LIMIT_I",
        "QCFG_TRACK_LIMIT_Q",
        "QCFG_TRACK_MARGIN01",
        "QCFG_TRACK_MARGIN2",
        "QCFG_REF_GROUND_I",
        "QCFG_REF_GROUND_Q",
        "QCFG_REF_EXCITED_I",
        "QCFG_REF_EXCITED_Q",
        "QCFG_REF_LEAKAGE_I",
        "QCFG_REF_LEAKAGE_Q"
    };
    qubit_cfg_t old_cfg = qubit_cfg[q];
    qubit_cfg_t new_cfg = old_cfg;
    int unsigned reloads_before[NumQubits];
    int unsigned other_reloads;

    foreach (names[n]) begin
      check(reg_addr(names[n], q) == base + addr_t'('h44 + 4 * n), $sformatf(
            "%s[%0d] at %05h, map says %05h",
            names[n],
            q,
            reg_addr(
                names[n], q
            ),
            base + addr_t'('h44 + 4 * n)
            ));
    end
    check(aq_const("TRACK_CTRL_SHIFT_SHIFT") == 4 && aq_const("TRACK_CTRL_LENGTH_SHIFT"
          ) == 16 && aq_const("TRACK_MARGIN_ODD_SHIFT") == 16, "header tracking fields");

    // The literal words of the map land in the named fields
    new_cfg.track_enable = 1'b1;
    new_cfg.track_shift = 4'hF;
    new_cfg.track_length = 11'h400;
    new_cfg.track_limit_i = 32'h8000_0001;
    new_cfg.track_limit_q = 32'h0000_7FFF;
    new_cfg.track_margin[0] = -16'sd3;
    new_cfg.track_margin[1] = 16'sd5;
    new_cfg.track_margin[2] = -16'sd32768;
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      new_cfg.track_ref[j].i = $urandom;
      new_cfg.track_ref[j].q = $urandom;
    end
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    write_cfg(q, old_cfg);
    write_ok(base + 'h44, 32'hFC00_FFF1);
    write_ok(base + 'h48, 32'h8000_0001);
    write_ok(base + 'h4C, 32'h0000_7FFF);
    write_ok(base + 'h50, 32'h0005_FFFD);
    write_ok(base + 'h54, 32'hFFFF_8000);
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      write_ok(base + addr_t'('h58 + 8 * j), new_cfg.track_ref[j].i);
      write_ok(base + addr_t'('h5C + 8 * j), new_cfg.track_ref[j].q);
    end
    read_ok(base + 'h44, 32'h0400_00F1);
    read_ok(base + 'h54, 32'h0000_8000);
    foreach (names[n]) read_ok(reg_addr(names[n], q), cfg_word(names[n], new_cfg));
    check(qubit_cfg[q] == old_cfg, "tracking settings reached the active copy without APPLY");

    // Copy at a shot start: the set shows two cycles after the strobe, with the reload
    for (int n = 0; n < NumQubits; n++) reloads_before[n] = reloads[n];
    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    write_expect(base + 'h44, '0, resp_code("RESP_SLVERR"));
    wait_cycles(3);
    check(reloads[q] == reloads_before[q], "reload before the copy");
    shot[q] <= $urandom;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    check(!reload[q], "reload in the shot start cycle");
    @(posedge clk);
    check(!reload[q] && qubit_cfg[q] == old_cfg,
          "reload or copy in the cycle after the shot start");
    @(posedge clk);
    check(reload[q] && qubit_cfg[q] == new_cfg, $sformatf(
          "new set %0b, reload %0b two cycles after the shot start",
          qubit_cfg[q] == new_cfg,
          reload[q]
          ));
    @(posedge clk);
    check(!reload[q], "reload longer than one cycle");
    check(reloads[q] == reloads_before[q] + 1, "not exactly one reload for one copy");

    // An idle copy of the same set reloads too, by the time the write has its response
    qubit_idle[q] <= 1'b1;
    @(posedge clk);
    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    check(reload[q], "no reload in the response cycle of an idle copy");
    @(posedge clk);
    check(reloads[q] == reloads_before[q] + 2, "an idle copy of an unchanged set did not reload");
    check(qubit_cfg[q] == new_cfg, "idle copy changed the set");
    other_reloads = 0;
    for (int n = 0; n < NumQubits; n++) begin
      if (n != q) other_reloads += reloads[n] - reloads_before[n];
    end
    check(other_reloads == 0, $sformatf("%0d reloads of other qubits", other_reloads));
    check(cfg_without_reload == 0, $sformatf(
          "%0d active set changes without a reload", cfg_without_reload));
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    finish_test($sformatf("track_config q%0d", q), errors_at_start);
  endtask

  function automatic data_t track_status_word(track_status_t status);
    return (data_t'(status.running) << aq_const("TRACK_RUNNING_SHIFT")) |
        (data_t'(status.alarm) << aq_const("TRACK_ALARM_SHIFT")) |
        (data_t'(status.kind.drift_i) << aq_const("TRACK_DRIFT_I_SHIFT")) |
        (data_t'(status.kind.drift_q) << aq_const("TRACK_DRIFT_Q_SHIFT")) |
        (data_t'(status.kind.saturate) << aq_const("TRACK_SATURATE_SHIFT")) |
        (data_t'(status.epoch) << aq_const("TRACK_EPOCH_SHIFT")) |
        (data_t'(status.generation) << aq_const("TRACK_GENERATION_SHIFT"));
  endfunction

  // TRACK_STATUS shows the tracker's status of its own qubit as it is in the read's cycle 2
  task automatic test_track_status(input int q);
    int unsigned errors_at_start = errors;
    addr_t status = reg_addr("QSTATUS_TRACK", q);
    track_status_t first;
    track_status_t second;

    check(status == addr_t'('h05008 + 'h10 * q), $sformatf("TRACK_STATUS[%0d] at %05h", q, status));
    check(track_status_word(
          '{generation: 8'hA5, epoch: 8'h3C, kind: 3'b101, alarm: 1'b1, running: 1'b0}
          ) == 32'h00A5_3C16, "header tracking status fields");
    for (int n = 0; n < 4; n++) begin
      first = track_status_t'($urandom);
      track_status[q] <= first;
      @(posedge clk);
      read_ok(status, track_status_word(first));
      for (int other = 0; other < NumQubits; other++) begin
        if (other != q) read_ok(reg_addr("QSTATUS_TRACK", other), '0);
      end
    end

    for (int at = 1; at <= 3; at++) begin
      data_t data;
      logic [1:0] resp;
      first  = track_status_t'($urandom);
      second = ~first;
      track_status[q] <= first;
      @(posedge clk);
      fork
        axi_read(status, data, resp);
        begin
          at_read_cycle(at);
          track_status[q] <= second;
        end
      join
      check(data == track_status_word((at <= 2) ? second : first), $sformatf(
            "status changed in read cycle %0d: %08h", at, data));
    end
    track_status[q] <= '0;
    @(posedge clk);
    finish_test($sformatf("track_status q%0d", q), errors_at_start);
  endtask

  task automatic pulse_track_alarm(input int q);
    track_alarm[q] <= 1'b1;
    @(posedge clk);
    track_alarm[q] <= 1'b0;
  endtask

  // An applied alarm sets the qubit's sticky TRACK bit, ERROR_CAUSE and the ERROR interrupt, and a
  // clear that meets it leaves it set
  task automatic test_track_alarm(input int q);
    int unsigned errors_at_start = errors;
    data_t track = aq_const("CAUSE_TRACK");
    addr_t status = reg_addr("QSTATUS_ERROR", q);

    check(track == 32'h100, "header TRACK error bit");
    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
    write_ok(reg_addr("INT_STATUS"), '1);
    write_ok(reg_addr("INT_ENABLE"), aq_const("INT_ERROR"));
    expect_irq(0, "before a tracking alarm");

    pulse_track_alarm(q);
    expect_irq(1, "after a tracking alarm");
    read_ok(status, track);
    read_ok(reg_addr("ERROR_CAUSE"), track);
    read_ok(reg_addr("ERROR_QUBIT"), data_t'(1) << q);
    read_ok(reg_addr("INT_STATUS"), aq_const("INT_ERROR"));
    for (int n = 0; n < NumQubits; n++) begin
      if (n != q) read_ok(reg_addr("QSTATUS_ERROR", n), '0);
    end

    fork
      write_ok(status, track);
      begin
        at_write_cycle(1);
        pulse_track_alarm(q);
      end
    join
    read_ok(status, track);
    write_ok(status, aq_const("CAUSE_OVERFLOW"));
    read_ok(status, track);
    write_ok(status, track);
    read_ok(status, '0);
    read_ok(reg_addr("ERROR_QUBIT"), '0);

    // With a cause of another qubit in the same cycle, and cleared by the command
    cause_event[(q+1)%NumQubits] <= cause_bits("CAUSE_STATE");
    pulse_track_alarm(q);
    cause_event[(q+1)%NumQubits] <= '0;
    @(posedge clk);
    read_ok(reg_addr("ERROR_CAUSE"), track | aq_const("CAUSE_STATE"));
    read_ok(status, track);
    fork
      write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
      begin
        at_write_cycle(1);
        pulse_track_alarm(q);
      end
    join
    read_ok(status, track);
    read_ok(reg_addr("ERROR_CAUSE"), track);
    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
    write_ok(reg_addr("INT_STATUS"), '1);
    write_ok(reg_addr("INT_ENABLE"), '0);
    read_ok(status, '0);
    read_ok(reg_addr("ERROR_CAUSE"), '0);
    finish_test($sformatf("track_alarm q%0d", q), errors_at_start);
  endtask

  // Snapshot request in the write's execute cycle, readback of every snapshot register through
  // the header, and the refusal of a qubit the build does not have
  task automatic snapshot_expect(input int q, input data_t time_low);
    track_status_t status = track_status[q];
    read_ok(reg_addr("TRACK_SNAP"), data_t'(q));
    read_ok(reg_addr("SNAP_STATUS"), track_status_word(status));
    read_ok(reg_addr("SNAP_TIME"), time_low);
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      string names_i[3] = '{"SNAP_GROUND_I", "SNAP_EXCITED_I", "SNAP_LEAKAGE_I"};
      string names_q[3] = '{"SNAP_GROUND_Q", "SNAP_EXCITED_Q", "SNAP_LEAKAGE_Q"};
      read_ok(reg_addr(names_i[j]), track_centroid[q][j].i);
      read_ok(reg_addr(names_q[j]), track_centroid[q][j].q);
    end
    for (int k = 0; k < NUM_BOUNDARIES; k++) begin
      string names_ab[3] = '{"SNAP_B0_AB", "SNAP_B1_AB", "SNAP_B2_AB"};
      string names_c [3] = '{"SNAP_B0_C", "SNAP_B1_C", "SNAP_B2_C"};
      read_ok(reg_addr(names_ab[k]), {track_coef[q].b[k], track_coef[q].a[k]});
      read_ok(reg_addr(names_c[k]), data_t'($unsigned(track_coef[q].c[k])));
    end
  endtask

  task automatic test_track_snapshot();
    int unsigned errors_at_start = errors;
    int unsigned requests;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    addr_t snap = reg_addr("TRACK_SNAP");
    int q;
    data_t now_at_handshake;

    check(snap == 'h07000 && reg_addr("SNAP_TIME") == 'h07008 && reg_addr("SNAP_GROUND_I"
          ) == 'h07010 && reg_addr("SNAP_LEAKAGE_Q") == 'h07024 && reg_addr("SNAP_B0_AB"
          ) == 'h07028 && reg_addr("SNAP_B2_C") == 'h0703C, "snapshot registers off the map");
    for (int n = 0; n < NumQubits; n++) begin
      track_status[n] <= track_status_t'($urandom);
      for (int j = 0; j < NUM_CENTROIDS; j++) track_centroid[n][j] <= {$urandom, $urandom};
      track_coef[n] <= {$urandom, $urandom, $urandom, $urandom, $urandom};
    end
    now_start <= 48'h0000_FFFF_FF00;
    now_load  <= 1'b1;
    @(posedge clk);
    now_load <= 1'b0;
    now_run  <= 1'b1;
    @(posedge clk);

    // One request per write, in cycle 2, and NOW of cycle 3 in the snapshot
    for (int n = 0; n < 4; n++) begin
      q = (n == 0) ? NumQubits - 1 : (n == 1) ? 0 : $urandom_range(0, NumQubits - 1);
      requests = snap_requests;
      write_ok(snap, (data_t'($urandom) << 4) | data_t'(q));
      check(snap_requests == requests + 1, $sformatf(
            "%0d snapshot requests for one write", snap_requests - requests));
      check(snap_cycle == handshake_cycle + 2, $sformatf(
            "snapshot request in write cycle %0d", snap_cycle - handshake_cycle));
      now_at_handshake = data_t'(now - time_t'(cycle - handshake_cycle));
      snapshot_expect(q, now_at_handshake + 3);
    end

    // The snapshot holds while the tracker moves on, and a read right after the response sees
    // the next one
    q = $urandom_range(0, NumQubits - 1);
    write_ok(snap, data_t'(q));
    now_at_handshake = data_t'(now - time_t'(cycle - handshake_cycle));
    begin
      track_status_t old_status = track_status[q];
      iq_t old_excited_q = track_centroid[q][1].q;
      coef_t old_c2 = track_coef[q].c[2];

      track_status[q] <= ~old_status;
      track_centroid[q][1].q <= ~old_excited_q;
      track_coef[q].c[2] <= ~old_c2;
      @(posedge clk);
      read_ok(reg_addr("SNAP_STATUS"), track_status_word(old_status));
      read_ok(reg_addr("SNAP_EXCITED_Q"), old_excited_q);
      read_ok(reg_addr("SNAP_B2_C"), data_t'($unsigned(old_c2)));
      read_ok(reg_addr("SNAP_TIME"), now_at_handshake + 3);
    end
    write_ok(snap, data_t'(q));
    now_at_handshake = data_t'(now - time_t'(cycle - handshake_cycle));
    snapshot_expect(q, now_at_handshake + 3);

    // A qubit beyond the build is refused and takes no snapshot
    requests = snap_requests;
    for (int bad = NumQubits; bad < MAX_QUBITS; bad++) begin
      write_expect(snap, data_t'(bad), slverr);
      read_ok(snap, data_t'(q));
    end
    write_expect(snap + 1, data_t'(0), slverr);
    check(snap_requests == requests, $sformatf(
          "%0d snapshot requests from refused writes", snap_requests - requests));
    snapshot_expect(q, now_at_handshake + 3);

    // The snapshot registers ignore writes
    write_ok(reg_addr("SNAP_STATUS"), '1);
    write_ok(reg_addr("SNAP_B0_AB"), '1);
    check(snap_requests == requests, "write of a snapshot register took a snapshot");

    // Leave a zero snapshot, as after reset
    now_run <= 1'b0;
    now_start <= '0;
    now_load <= 1'b1;
    track_status <= '0;
    track_centroid <= '0;
    track_coef <= '0;
    @(posedge clk);
    now_load <= 1'b0;
    @(posedge clk);
    write_ok(snap, '0);
    snapshot_expect(0, '0);
    finish_test("track_snapshot", errors_at_start);
  endtask

  // Interrupt level from the enabled status bits. An event on the port in cycle c sets its status
  // bit from cycle c + 2 and moves irq_o in cycle c + 3.
  task automatic expect_irq(input logic level, input string what);
    wait_cycles(4);
    check(irq == level, $sformatf("irq %0b, expected %0b %s", irq, level, what));
  endtask

  task automatic test_interrupts();
    int unsigned errors_at_start = errors;
    int g = NumGroups - 1;
    data_t status;

    write_ok(reg_addr("INT_STATUS"), '1);
    write_ok(reg_addr("INT_ENABLE"), '0);
    expect_irq(0, "with nothing pending");

    cause_event[0] <= cause_bits("CAUSE_CHANNEL");
    @(posedge clk);
    cause_event[0] <= '0;
    expect_irq(0, "with the source disabled");
    read_ok(reg_addr("INT_STATUS"), aq_const("INT_ERROR"));
    write_ok(reg_addr("INT_ENABLE"), aq_const("INT_ERROR"));
    expect_irq(1, "after enabling a pending source");
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_ERROR"));
    expect_irq(0, "after clearing the status");
    pulse_drop(NumQubits - 1);
    expect_irq(1, "after a dropped record");
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_ERROR"));
    expect_irq(0, "after clearing the drop");

    // Group halt, with its status registers
    write_ok(reg_addr("INT_ENABLE"), aq_const("INT_GROUP_HALT"));
    group_halted[g] <= 1'b1;
    group_halt_cause[g] <= HALT_WATCHDOG;
    group_halt_lane[g] <= qubit_id_t'(NumQubits - 1);
    group_halt_pc[g] <= pc_t'(9'h1A5);
    expect_irq(1, "after a group halt");
    read_ok(reg_addr("GROUP_HALTED"), data_t'(1) << g);
    status = (data_t'(1) << aq_const("GROUP_STATUS_HALTED_SHIFT")) |
        (data_t'(HALT_WATCHDOG) << aq_const("GROUP_STATUS_CAUSE_SHIFT")) |
        (data_t'(NumQubits - 1) << aq_const("GROUP_STATUS_LANE_SHIFT")) |
        (data_t'(9'h1A5) << aq_const("GROUP_STATUS_PC_SHIFT"));
    read_ok(reg_addr("GROUP_STATUS", g), status);
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_GROUP_HALT"));
    expect_irq(0, "after clearing a halt that is still high");
    group_halted[g] <= 1'b0;
    group_halt_cause[g] <= HALT_NONE;
    group_halt_lane[g] <= '0;
    group_halt_pc[g] <= '0;

    // Stream error and timebase done are edges too
    write_ok(reg_addr("INT_ENABLE"), aq_const("INT_STREAM_ERROR") | aq_const("INT_TIMEBASE_DONE"));
    stream_error <= 1'b1;
    expect_irq(1, "after a stream error");
    read_ok(reg_addr("STREAM_STATUS"), aq_const("STREAM_STATUS_ERROR"));
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_STREAM_ERROR"));
    expect_irq(0, "after clearing a stream error that is still high");
    stream_error <= 1'b0;
    stream_tail_error <= 1'b1;
    expect_irq(1, "after a tail error");
    read_ok(reg_addr("STREAM_STATUS"), aq_const("STREAM_STATUS_TAIL_ERROR"));
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_STREAM_ERROR"));
    expect_irq(0, "after clearing a tail error that is still high");
    stream_error <= 1'b1;
    expect_irq(1, "after a stream error on top of a tail error");
    read_ok(reg_addr("STREAM_STATUS"), aq_const("STREAM_STATUS_ERROR") | aq_const(
            "STREAM_STATUS_TAIL_ERROR"));
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_STREAM_ERROR"));
    stream_error <= 1'b0;
    stream_tail_error <= 1'b0;
    timebase_done <= 1'b1;
    @(posedge clk);
    timebase_done <= 1'b0;
    expect_irq(1, "after timebase done");
    read_ok(reg_addr("INT_STATUS"), aq_const("INT_TIMEBASE_DONE"));

    // Set and clear in one cycle leaves the bit set
    fork
      write_ok(reg_addr("INT_STATUS"), aq_const("INT_TIMEBASE_DONE"));
      begin
        at_write_cycle(1);
        timebase_done <= 1'b1;
        @(posedge clk);
        timebase_done <= 1'b0;
      end
    join
    read_ok(reg_addr("INT_STATUS"), aq_const("INT_TIMEBASE_DONE"));
    write_ok(reg_addr("INT_ENABLE"), '0);
    expect_irq(0, "after disabling");
    write_ok(reg_addr("INT_STATUS"), '1);
    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
    finish_test("interrupts", errors_at_start);
  endtask

  // Commands are single pulses, and a write naming two commands issues none
  task automatic test_commands();
    int unsigned errors_at_start = errors;
    int unsigned runs[NumGroups];
    int unsigned stops[NumGroups];
    int unsigned restarts[NumGroups];
    int g = $urandom_range(0, NumGroups - 1);

    for (int n = 0; n < NumGroups; n++) begin
      runs[n] = run_count[n];
      stops[n] = stop_count[n];
      restarts[n] = restart_count[n];
    end
    write_ok(reg_addr("GROUP_CMD", g), aq_const("GROUP_CMD_RUN"));
    write_ok(reg_addr("GROUP_CMD", g), aq_const("GROUP_CMD_STOP"));
    write_ok(reg_addr("GROUP_CMD", g), aq_const("GROUP_CMD_RESTART"));
    write_ok(reg_addr("GROUP_CMD", g), '0);
    write_expect(reg_addr("GROUP_CMD", g), aq_const("GROUP_CMD_RUN") | aq_const("GROUP_CMD_STOP"),
                 resp_code("RESP_SLVERR"));
    write_ok(reg_addr("GROUP_CMD", 0), aq_const("GROUP_CMD_RUN"));
    wait_cycles(2);
    for (int n = 0; n < NumGroups; n++) begin
      check(run_count[n] - runs[n] == 32'(n == g) + 32'(n == 0), $sformatf(
            "group %0d: %0d runs", n, run_count[n] - runs[n]));
      check(stop_count[n] - stops[n] == 32'(n == g), $sformatf(
            "group %0d: %0d stops", n, stop_count[n] - stops[n]));
      check(restart_count[n] - restarts[n] == 32'(n == g), $sformatf(
            "group %0d: %0d restarts", n, restart_count[n] - restarts[n]));
    end

    write_ok(reg_addr("GROUP_WATCHDOG", g), 32'hFF12_3456);
    check(watchdog[g] == 24'h12_3456, "watchdog limit not on its port");

    begin
      int unsigned starts = tb_start_count;
      int unsigned stops_tb = tb_stop_count;
      int unsigned shots = tb_soft_shot_count;
      write_ok(reg_addr("TB_CMD"), aq_const("TB_CMD_START"));
      write_ok(reg_addr("TB_CMD"), aq_const("TB_CMD_SOFT_SHOT"));
      write_ok(reg_addr("TB_CMD"), aq_const("TB_CMD_SOFT_SHOT"));
      write_expect(reg_addr("TB_CMD"), aq_const("TB_CMD_START") | aq_const("TB_CMD_STOP"),
                   resp_code("RESP_SLVERR"));
      write_ok(reg_addr("TB_CMD"), aq_const("TB_CMD_STOP"));
      wait_cycles(2);
      check(
          tb_start_count - starts == 1 && tb_stop_count - stops_tb == 1 &&
            tb_soft_shot_count - shots == 2,
          "timebase command pulses");
    end

    write_ok(reg_addr("TB_SOURCE"), 2);
    write_ok(reg_addr("TB_PERIOD"), 266);
    write_ok(reg_addr("TB_REPEAT"), 1000);
    write_expect(reg_addr("TB_SOURCE"), 3, resp_code("RESP_SLVERR"));
    check(
        timebase_cfg.source == SHOT_PERIODIC && timebase_cfg.period == 266 &&
          timebase_cfg.repetitions == 1000,
        "timebase configuration not on its port");
    write_ok(reg_addr("TB_SOURCE"), 0);
    timebase_running <= 1'b1;
    timebase_done <= 1'b1;
    @(posedge clk);
    read_ok(reg_addr("TB_STATUS"), aq_const("TB_STATUS_RUNNING") | aq_const("TB_STATUS_DONE"));
    timebase_running <= 1'b0;
    timebase_done <= 1'b0;
    write_ok(reg_addr("INT_STATUS"), '1);

    write_ok(reg_addr("ROTATION"), 32'hFFFF_FFE6);
    for (int f = 0; f < NUM_FEEDLINES; f++) begin
      check(rotation[f] == ROTATION_WIDTH'(32'hFFFF_FFE6 >> (2 * f)), "rotation not on its port");
    end
    write_ok(reg_addr("ROTATION"), 0);
    finish_test("commands", errors_at_start);
  endtask

  // Stream control rules
  task automatic test_stream();
    int unsigned errors_at_start = errors;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    data_t enable = aq_const("STREAM_ENABLE");
    data_t full = aq_const("STREAM_FULL_MODE");

    write_expect(reg_addr("RING_SIZE"), aq_const("RING_SIZE_MIN") - 1, slverr);
    write_expect(reg_addr("RING_SIZE"), aq_const("RING_SIZE_MAX") + 1, slverr);
    read_ok(reg_addr("RING_SIZE"), aq_const("RING_SIZE_MIN"));
    write_ok(reg_addr("RING_SIZE"), 16);
    write_ok(reg_addr("RING_BASE_HI"), 32'h0000_00AB);
    write_ok(reg_addr("RING_BASE_LO"), 32'h1234_5000);
    write_expect(reg_addr("STREAM_CTRL"), enable, slverr);
    check(!stream_cfg.enable, "enabled with a misaligned base");
    write_ok(reg_addr("RING_BASE_LO"), 32'h1234_0000);
    write_ok(reg_addr("STREAM_CTRL"), enable | full);
    check(
        stream_cfg.enable && stream_cfg.full_mode && stream_cfg.ring_base == 40'hAB_1234_0000 &&
          stream_cfg.ring_size_log2 == 16,
        "stream configuration not on its port");

    write_expect(reg_addr("STREAM_CTRL"), enable, slverr);
    write_expect(reg_addr("STREAM_CTRL"), '0, slverr);
    write_expect(reg_addr("RING_BASE_LO"), '0, slverr);
    write_expect(reg_addr("RING_BASE_HI"), '0, slverr);
    write_expect(reg_addr("RING_SIZE"), 12, slverr);
    read_ok(reg_addr("STREAM_CTRL"), enable | full);
    read_ok(reg_addr("RING_BASE_LO"), 32'h1234_0000);
    write_ok(reg_addr("STREAM_CTRL"), enable | full);
    write_ok(reg_addr("STREAM_TAIL"), 32'h0000_0400);
    check(stream_cfg.tail == 32'h400, "tail not on its port");
    stream_head <= 32'h0000_0380;
    stream_busy <= 1'b1;
    @(posedge clk);
    read_ok(reg_addr("STREAM_HEAD"), 32'h380);
    read_ok(reg_addr("STREAM_STATUS"), aq_const("STREAM_STATUS_BUSY"));
    stream_busy <= 1'b0;
    stream_head <= '0;

    write_ok(reg_addr("STREAM_CTRL"), full);
    write_ok(reg_addr("STREAM_CTRL"), '0);
    check(!stream_cfg.enable && !stream_cfg.full_mode, "stream not disabled");
    write_ok(reg_addr("RING_SIZE"), 12);
    write_ok(reg_addr("RING_BASE_LO"), 0);
    write_ok(reg_addr("RING_BASE_HI"), 0);
    finish_test("stream", errors_at_start);
  endtask

  // NOW reads atomically across a carry out of the low word
  task automatic test_now();
    int unsigned errors_at_start = errors;
    data_t low;
    data_t high;
    time_t expected;
    logic [1:0] resp;

    now_start <= 48'h0001_FFFF_FFF8;
    now_load  <= 1'b1;
    @(posedge clk);
    now_load <= 1'b0;
    now_run  <= 1'b1;
    @(posedge clk);
    for (int n = 0; n < 3; n++) begin
      axi_read(reg_addr("NOW_LO"), low, resp);
      expected = now - time_t'(cycle - ar_edge) + 1;
      wait_cycles($urandom_range(5, 20));
      read_value(reg_addr("NOW_HI"), high);
      check({high[15:0], low} == expected, $sformatf(
            "NOW read %04h_%08h, expected %012h", high[15:0], low, expected));
    end
    now_run <= 1'b0;
    now_start <= '0;
    now_load <= 1'b1;
    shot_number <= 32'hC0FF_EE00;
    @(posedge clk);
    now_load <= 1'b0;
    read_ok(reg_addr("SHOT_NUMBER"), 32'hC0FF_EE00);
    shot_number <= '0;
    finish_test("now", errors_at_start);
  endtask

  // A read sampled in the execute cycle of a write returns the old value
  task automatic test_ordering();
    int unsigned errors_at_start = errors;
    data_t data;
    logic [1:0] resp;

    for (int delay = 0; delay < 3; delay++) begin
      write_ok(reg_addr("SCRATCH"), 32'hAAAA_0000 + delay);
      fork
        write_ok(reg_addr("SCRATCH"), 32'hBBBB_0000 + delay);
        begin
          axi_read(reg_addr("SCRATCH"), data, resp, delay);
          check(data == ((delay == 0) ? 32'hAAAA_0000 + delay : 32'hBBBB_0000 + delay), $sformatf(
                "read %0d cycles after a write returned %08h", delay, data));
        end
      join
    end
    finish_test("ordering", errors_at_start);
  endtask

  // A random SHELVE word with a lead of 0 would be refused, so it takes a lead of 1 instead
  function automatic data_t legal_word(int i, data_t value);
    data_t lead_mask = aq_const("SHELVE_LEAD_MASK");
    if (aq_reg_name(i) == "QCFG_SHELVE" && (value & lead_mask) == '0) begin
      value |= data_t'(1) << aq_const("SHELVE_LEAD_SHIFT");
    end
    return value;
  endfunction

  // Reads and writes on both channels at once, with handshake delays and backpressure
  task automatic test_random_traffic();
    int unsigned errors_at_start = errors;
    int count = aq_reg_build(NUM_FEEDLINES, QUBITS_PER_FEEDLINE);
    int written[$];
    int fixed[$];
    data_t model[int];

    response_delay = 3;
    for (int i = 0; i < count; i++) begin
      string name = aq_reg_name(i);
      if (aq_reg_access(
              i
          ) == AccessRw && name.substr(
              0, 4
          ) == "QCFG_" && name != "QCFG_GROUP") begin
        if ($urandom_range(0, 1) == 1) written.push_back(i);
        else fixed.push_back(i);
      end
    end
    foreach (fixed[n]) begin
      model[fixed[n]] = legal_word(fixed[n], $urandom) & aq_reg_mask(fixed[n]);
      write_ok(addr_t'(aq_reg_addr(fixed[n])), model[fixed[n]]);
    end

    fork
      for (int n = 0; n < 150; n++) begin
        int i = written[$urandom_range(0, written.size()-1)];
        data_t value = legal_word(i, $urandom);
        logic [1:0] resp;
        axi_write(addr_t'(aq_reg_addr(i)), value, resp, 4'hF, $urandom_range(0, 3), $urandom_range(
                  0, 3));
        check(resp == resp_code("RESP_OKAY"), "random write refused");
        model[i] = value & aq_reg_mask(i);
      end
      for (int n = 0; n < 150; n++) begin
        int i = fixed[$urandom_range(0, fixed.size()-1)];
        data_t data;
        logic [1:0] resp;
        axi_read(addr_t'(aq_reg_addr(i)), data, resp, $urandom_range(0, 3));
        check(resp == resp_code("RESP_OKAY") && data == model[i], $sformatf(
              "%s[%0d]: %08h, expected %08h", aq_reg_name(i), aq_reg_index(i), data, model[i]));
      end
    join
    foreach (written[n]) begin
      if (model.exists(written[n])) read_ok(addr_t'(aq_reg_addr(written[n])), model[written[n]]);
    end
    response_delay = 0;
    finish_test("random_traffic", errors_at_start);
  endtask

  // Response cycles counted from the handshake (cycle 0), with the bus otherwise idle
  task automatic write_timed(input addr_t addr, input data_t data, input logic [1:0] expected,
                             input int cycles);
    logic [1:0] resp;
    int seen = 0;
    fork
      axi_write(addr, data, resp);
      begin
        @(posedge clk iff (awvalid && awready && wvalid && wready));
        do begin
          @(posedge clk);
          seen++;
        end while (!bvalid);
      end
    join
    check(resp == expected, $sformatf(
          "write %05h <= %08h: resp %0d, expected %0d", addr, data, resp, expected));
    check(seen == cycles, $sformatf(
          "write %05h: BVALID in cycle %0d, expected %0d", addr, seen, cycles));
  endtask

  task automatic read_timed(input addr_t addr, input data_t expected,
                            input logic [1:0] resp_expected, input int cycles);
    data_t data;
    logic [1:0] resp;
    int seen = 0;
    fork
      axi_read(addr, data, resp);
      begin
        @(posedge clk iff (arvalid && arready));
        do begin
          @(posedge clk);
          seen++;
        end while (!rvalid);
      end
    join
    check(resp == resp_expected && data == expected, $sformatf(
          "read %05h: %08h resp %0d, expected %08h resp %0d",
          addr,
          data,
          resp,
          expected,
          resp_expected
          ));
    check(seen == cycles, $sformatf(
          "read %05h: RVALID in cycle %0d, expected %0d", addr, seen, cycles));
  endtask

  task automatic at_read_cycle(input int n);
    @(posedge clk iff (arvalid && arready));
    repeat (n - 1) @(posedge clk);
  endtask

  task automatic pulse_lane_refuse(input int q);
    lane_refuse[q] <= 1'b1;
    @(posedge clk);
    lane_refuse[q] <= 1'b0;
  endtask

  // The lane's refusal of an instruction window access. A commit reaches the lane in cycle 4 of
  // its write and answers in cycle 6, and a read reaches it in cycle 3 and answers in cycle 6.
  task automatic test_lane_refusal(input int q);
    int unsigned errors_at_start = errors;
    int unsigned refusals_before = lane_refusals;
    int unsigned busy_before = ram_busy_access;
    logic [1:0] okay = resp_code("RESP_OKAY");
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    logic [INSTR_WIDTH-1:0] word;
    logic [INSTR_WIDTH-1:0] stored;
    kernel_word_t weight;
    int i = $urandom_range(0, INSTR_DEPTH - 2);
    int j = $urandom_range(0, KERNEL_DEPTH - 1);

    qubit_idle[q] <= 1'b1;
    @(posedge clk);

    // Accepted accesses and their timing
    word   = INSTR_WIDTH'({$urandom, $urandom});
    weight = $urandom;
    write_timed(addr_t'(aq_instr_lo(q, i)), word[31:0], okay, 3);
    write_timed(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]), okay, 6);
    write_timed(addr_t'(aq_kernel(q, j)), weight, okay, 3);
    wait_cycles(2);
    check(instr_mem[q][i] == word, "accepted commit did not reach the RAM");
    read_timed(addr_t'(aq_instr_lo(q, i)), word[31:0], okay, 6);
    read_timed(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]), okay, 6);
    stored = word;

    // A lane that refuses throughout: nothing is written and reads return 0. The staging register
    // and the kernel RAM are not the lane's, so they still take their accesses.
    lane_refuse[q] <= 1'b1;
    word = ~stored;
    write_timed(addr_t'(aq_instr_lo(q, i)), word[31:0], okay, 3);
    write_timed(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]), slverr, 6);
    read_timed(addr_t'(aq_instr_lo(q, i)), '0, slverr, 6);
    read_timed(addr_t'(aq_instr_hi(q, i)), '0, slverr, 6);
    read_timed(addr_t'(aq_kernel(q, j)), weight, okay, 6);
    lane_refuse[q] <= 1'b0;
    wait_cycles(2);
    check(instr_mem[q][i] == stored, "refused commit reached the RAM");
    read_ok(addr_t'(aq_instr_lo(q, i)), stored[31:0]);

    // Only the cycle in which the commit reaches the lane counts
    for (int at = 3; at <= 5; at++) begin
      word = INSTR_WIDTH'({$urandom, $urandom});
      write_ok(addr_t'(aq_instr_lo(q, i)), word[31:0]);
      fork
        write_expect(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]), (at == 4) ? slverr : okay);
        begin
          at_write_cycle(at);
          pulse_lane_refuse(q);
        end
      join
      wait_cycles(2);
      if (at != 4) stored = word;
      check(instr_mem[q][i] == stored, $sformatf(
            "refusal in write cycle %0d: RAM %012h, expected %012h", at, instr_mem[q][i], stored));
    end

    // and the cycle in which a read reaches it
    for (int at = 2; at <= 4; at++) begin
      data_t data;
      logic [1:0] resp;
      fork
        axi_read(addr_t'(aq_instr_hi(q, i)), data, resp);
        begin
          at_read_cycle(at);
          pulse_lane_refuse(q);
        end
      join
      if (at == 3) begin
        check(resp == slverr && data == '0, $sformatf(
              "refusal in read cycle 3: %08h resp %0d", data, resp));
      end else begin
        check(resp == okay && data == data_t'(stored[47:32]), $sformatf(
              "refusal in read cycle %0d: %08h resp %0d", at, data, resp));
      end
    end

    // A refused commit beside a read of the next word: each answer belongs to its own access
    for (int delay = 0; delay < 6; delay++) begin
      data_t data;
      logic [1:0] resp;
      word = INSTR_WIDTH'({$urandom, $urandom});
      write_ok(addr_t'(aq_instr_lo(q, i)), word[31:0]);
      instr_mem[q][i+1] = INSTR_WIDTH'({$urandom, $urandom});
      fork
        write_expect(addr_t'(aq_instr_hi(q, i)), data_t'(word[47:32]), delay[0] ? slverr : okay);
        begin
          if (delay[0]) begin
            at_write_cycle(4);
            pulse_lane_refuse(q);
          end
        end
        begin
          axi_read(addr_t'(aq_instr_lo(q, i + 1)), data, resp, delay);
          check(resp == okay && data == instr_mem[q][i+1][31:0], $sformatf(
                "read beside a commit (delay %0d): %08h resp %0d", delay, data, resp));
        end
      join
      wait_cycles(2);
      if (!delay[0]) stored = word;
      check(instr_mem[q][i] == stored, $sformatf("commit beside a read (delay %0d)", delay));
    end

    check(lane_refusals - refusals_before == 8, $sformatf(
          "%0d lane refusals, expected 8", lane_refusals - refusals_before));
    check(ram_busy_access == busy_before, "RAM request while the qubit was busy");
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    finish_test($sformatf("lane_refusal q%0d", q), errors_at_start);
  endtask

  // FF_PULSE against the numbers of the register map, written to the shadow and applied at a shot
  // start like the other pulse IDs
  task automatic test_ff_pulse(input int q);
    int unsigned errors_at_start = errors;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    addr_t literal = addr_t'('h01000 + 'h100 * q + 'h40);
    qubit_cfg_t old_cfg = qubit_cfg[q];
    qubit_cfg_t new_cfg = old_cfg;
    pulse_id_t pulses[FF_PULSES];
    data_t value;

    check(reg_addr("QCFG_FF_PULSE", q) == literal, $sformatf(
          "FF_PULSE[%0d] at %05h, map says %05h", q, reg_addr("QCFG_FF_PULSE", q), literal));
    check(aq_const("FF_PULSE_FF1_SHIFT") == 0 && aq_const("FF_PULSE_FF2_SHIFT") == 8 && aq_const(
          "FF_PULSE_FF3_SHIFT") == 16, "header ff pulse fields");

    foreach (pulses[k]) begin
      pulses[k] = pulse_id_t'($urandom);
      new_cfg.ff_pulse[k] = pulses[k];
    end
    value = {8'h00, pulses[2], pulses[1], pulses[0]};
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    write_ok(literal, value | 32'hFF00_0000);
    read_ok(literal, value);
    wait_cycles(2);
    check(qubit_cfg[q] == old_cfg, "FF_PULSE reached the active copy without APPLY");

    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    write_expect(literal, ~value, slverr);
    read_ok(literal, value);
    shot[q] <= $urandom;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    @(posedge clk);
    check(qubit_cfg[q] == old_cfg, "FF_PULSE applied in the cycle after the shot start");
    @(posedge clk);
    check(qubit_cfg[q] == new_cfg, $sformatf(
          "FF_PULSE not applied: ff pulses %h, expected %h", qubit_cfg[q].ff_pulse, new_cfg.ff_pulse
          ));
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    finish_test($sformatf("ff_pulse q%0d", q), errors_at_start);
  endtask

  // Depletion pulse (PULSE bits 31:24) and delay (DEPLETION) against the numbers of the register
  // map, shadowed and copied with the set like every other field, and the channel cause in ERROR
  // bit 3
  task automatic test_depletion(input int q);
    int unsigned errors_at_start = errors;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    addr_t pulse = addr_t'('h01000 + 'h100 * q + 'h0C);
    addr_t delay = addr_t'('h01000 + 'h100 * q + 'h70);
    addr_t status = reg_addr("QSTATUS_ERROR", q);
    qubit_cfg_t old_cfg = qubit_cfg[q];
    qubit_cfg_t new_cfg = old_cfg;
    data_t pulse_word;
    data_t delay_word;
    shot_t shot_value = $urandom;

    check(reg_addr("QCFG_PULSE", q) == pulse && reg_addr("QCFG_DEPLETION", q) == delay, $sformatf(
          "PULSE[%0d] at %05h and DEPLETION at %05h, map says %05h and %05h", q, reg_addr(
          "QCFG_PULSE", q), reg_addr("QCFG_DEPLETION", q), pulse, delay));
    check(aq_const("PULSE_DEPLETION_SHIFT") == 24 && aq_const("PULSE_DEPLETION_MASK"
          ) == 32'hFF00_0000 && aq_const("DEPLETION_DELAY_SHIFT") == 0 && aq_const(
          "DEPLETION_DELAY_MASK") == 32'h0000_00FF, "header depletion fields");
    read_ok(reg_addr("VERSION"), 32'h0001_0007);

    // The longest delay, copied at a shot start. The other pulse IDs keep their values.
    new_cfg.depletion_pulse = old_cfg.depletion_pulse ^ pulse_id_t'($urandom_range(1, 255));
    new_cfg.depletion_delay = 8'hFF;
    pulse_word = cfg_word("QCFG_PULSE", new_cfg);
    delay_word = cfg_word("QCFG_DEPLETION", new_cfg);
    check(pulse_word[31:24] == new_cfg.depletion_pulse && delay_word == 32'h0000_00FF,
          "header words of the depletion fields");
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    write_cfg(q, old_cfg);
    write_ok(pulse, pulse_word);
    write_ok(delay, 32'h5A5A_5A00 | delay_word);
    read_ok(pulse, pulse_word);
    read_ok(delay, delay_word);
    read_ok(reg_addr("QCFG_FF_PULSE", q), cfg_word("QCFG_FF_PULSE", old_cfg));
    wait_cycles(2);
    check(qubit_cfg[q] == old_cfg, "depletion settings reached the active copy without APPLY");

    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    write_expect(pulse, ~pulse_word, slverr);
    write_expect(delay, ~delay_word, slverr);
    read_ok(pulse, pulse_word);
    read_ok(delay, delay_word);
    shot[q] <= shot_value;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    @(posedge clk);
    check(qubit_cfg[q] == old_cfg, "depletion settings applied in the cycle after the shot start");
    @(posedge clk);
    check(qubit_cfg[q] == new_cfg, $sformatf(
          "depletion settings not applied: pulse %02h delay %02h, expected %02h %02h",
          qubit_cfg[q].depletion_pulse, qubit_cfg[q].depletion_delay, new_cfg.depletion_pulse,
          new_cfg.depletion_delay));
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    read_ok(reg_addr("QCFG_APPLIED_SHOT", q), shot_value);

    // A delay of 0 and a new pulse, copied at once while idle
    old_cfg = new_cfg;
    new_cfg.depletion_pulse = ~old_cfg.depletion_pulse;
    new_cfg.depletion_delay = '0;
    write_ok(pulse, cfg_word("QCFG_PULSE", new_cfg));
    write_ok(delay, 32'hFFFF_FF00);
    read_ok(delay, '0);
    qubit_idle[q] <= 1'b1;
    @(posedge clk);
    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    check(qubit_cfg[q] == new_cfg, "idle copy of the depletion settings not done by the response");
    read_ok(reg_addr("QCFG_APPLY", q), '0);
    qubit_idle[q] <= 1'b0;

    // The channel cause sets bit 3 of the qubit's ERROR and of ERROR_CAUSE
    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
    check(aq_const("CAUSE_CHANNEL") == 32'h0000_0008, "header channel cause bit");
    cause_event[q].channel <= 1'b1;
    @(posedge clk);
    cause_event[q] <= '0;
    @(posedge clk);
    read_ok(status, 32'h0000_0008);
    read_ok(reg_addr("ERROR_CAUSE"), 32'h0000_0008);
    write_ok(status, aq_const("CAUSE_CHANNEL"));
    read_ok(status, '0);
    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
    write_ok(reg_addr("INT_STATUS"), '1);
    finish_test($sformatf("depletion q%0d", q), errors_at_start);
  endtask

  // Shelve settings of every qubit as they are after a reset, shadow and active copy
  task automatic test_shelve_reset();
    int unsigned errors_at_start = errors;
    for (int q = 0; q < NumQubits; q++) begin
      read_ok(reg_addr("QCFG_SHELVE", q), 32'hD401_0000);
      check(qubit_cfg[q].shelve_pulse == 8'h00 && qubit_cfg[q].shelved_pi_pulse == 8'h00
            && qubit_cfg[q].shelve_lead == 8'd1, $sformatf(
            "qubit %0d shelve reset: pulse %02h pi %02h lead %0d", q, qubit_cfg[q].shelve_pulse,
            qubit_cfg[q].shelved_pi_pulse, qubit_cfg[q].shelve_lead));
      check(qubit_cfg[q].shelve_map[0] == STATE_GROUND && qubit_cfg[q].shelve_map[1] == STATE_EXCITED
            && qubit_cfg[q].shelve_map[2] == STATE_EXCITED
            && qubit_cfg[q].shelve_map[3] == STATE_AMBIGUOUS, $sformatf(
            "qubit %0d shelve map reset %h", q, qubit_cfg[q].shelve_map));
    end
    finish_test("shelve_reset", errors_at_start);
  endtask

  // SHELVE against the numbers of the register map: each field in its place of the active set,
  // shadowed and copied with APPLY, and a write with a lead below SHELVE_LEAD_MIN refused
  task automatic test_shelve(input int q);
    int unsigned errors_at_start = errors;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    addr_t literal = addr_t'('h01000 + 'h100 * q + 'h74);
    int leads[2] = '{1, 255};
    qubit_cfg_t old_cfg;
    qubit_cfg_t new_cfg;
    data_t value;

    check(reg_addr("QCFG_SHELVE", q) == literal, $sformatf(
          "SHELVE[%0d] at %05h, map says %05h", q, reg_addr("QCFG_SHELVE", q), literal));
    check(aq_const("SHELVE_PULSE_SHIFT") == 0 && aq_const("SHELVE_PULSE_MASK") == 32'h0000_00FF
          && aq_const("SHELVE_PI_SHIFT") == 8 && aq_const("SHELVE_PI_MASK") == 32'h0000_FF00
          && aq_const("SHELVE_LEAD_SHIFT") == 16 && aq_const("SHELVE_LEAD_MASK") == 32'h00FF_0000
          && aq_const("SHELVE_MAP_SHIFT") == 24 && aq_const("SHELVE_MAP_MASK") == 32'hFF00_0000,
          "header shelve fields");
    for (int j = 0; j < 4; j++) begin
      check(aq_const($sformatf("SHELVE_MAP_ENTRY_SHIFT_%0d", j)) == 24 + 2 * j, $sformatf(
            "header shelve map entry %0d", j));
    end
    check(aq_const("SHELVE_MAP_ENTRY_MASK_3") == 32'hC000_0000, "header shelve map entry mask");
    check(aq_const("SHELVE_LEAD_MIN") == 1 && SHELVE_LEAD_MIN == 1, "shelve lead minimum");
    check(aq_const("SHELVE_RESET") == 32'hD401_0000, "header shelve reset value");
    read_ok(reg_addr("VERSION"), 32'h0001_0007);

    // A distinct value in every field, and a map that moves every class, so that a swapped field
    // or entry shows. Physical leakage reads ambiguous here, ambiguous excited, and so on.
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    old_cfg = qubit_cfg[q];
    new_cfg = old_cfg;
    new_cfg.shelve_pulse = 8'h5A;
    new_cfg.shelved_pi_pulse = 8'hC3;
    new_cfg.shelve_lead = 8'd30;
    new_cfg.shelve_map[0] = STATE_LEAKAGE;
    new_cfg.shelve_map[1] = STATE_GROUND;
    new_cfg.shelve_map[2] = STATE_AMBIGUOUS;
    new_cfg.shelve_map[3] = STATE_EXCITED;
    value = 32'h721E_C35A;
    check(cfg_word("QCFG_SHELVE", new_cfg) == value, $sformatf(
          "header word of the shelve fields %08h, expected %08h", cfg_word("QCFG_SHELVE", new_cfg),
          value));
    write_ok(literal, value);
    read_ok(literal, value);
    wait_cycles(2);
    check(qubit_cfg[q] == old_cfg, "SHELVE reached the active copy without APPLY");

    // Lead 0 is refused and changes nothing, whatever the other fields hold
    write_expect(literal, 32'hFF00_FFFF, slverr);
    write_expect(literal, value & ~data_t'(aq_const("SHELVE_LEAD_MASK")), slverr);
    read_ok(literal, value);

    // Copied at a shot start, into the fields named by the specification
    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    write_expect(literal, ~value, slverr);
    read_ok(literal, value);
    shot[q] <= $urandom;
    shot_start[q] <= 1'b1;
    @(posedge clk);
    shot_start[q] <= 1'b0;
    @(posedge clk);
    check(qubit_cfg[q] == old_cfg, "SHELVE applied in the cycle after the shot start");
    @(posedge clk);
    check(qubit_cfg[q] == new_cfg, "SHELVE not applied with the set");
    check(qubit_cfg[q].shelve_pulse == 8'h5A && qubit_cfg[q].shelved_pi_pulse == 8'hC3
          && qubit_cfg[q].shelve_lead == 8'd30, $sformatf(
          "shelve fields pulse %02h pi %02h lead %0d", qubit_cfg[q].shelve_pulse,
          qubit_cfg[q].shelved_pi_pulse, qubit_cfg[q].shelve_lead));
    check(qubit_cfg[q].shelve_map[STATE_GROUND] == STATE_LEAKAGE
          && qubit_cfg[q].shelve_map[STATE_EXCITED] == STATE_GROUND
          && qubit_cfg[q].shelve_map[STATE_LEAKAGE] == STATE_AMBIGUOUS
          && qubit_cfg[q].shelve_map[STATE_AMBIGUOUS] == STATE_EXCITED, $sformatf(
          "shelve map %h", qubit_cfg[q].shelve_map));
    read_ok(reg_addr("QCFG_APPLY", q), '0);

    // The shortest and the longest lead are taken, and copied at once while idle
    foreach (leads[n]) begin
      new_cfg.shelve_lead = SHELVE_LEAD_WIDTH'(leads[n]);
      new_cfg.shelve_pulse = ~new_cfg.shelve_pulse;
      new_cfg.shelve_map[n] = qstate_e'(n + 1);
      value = cfg_word("QCFG_SHELVE", new_cfg);
      write_ok(literal, value);
      read_ok(literal, value);
      qubit_idle[q] <= 1'b1;
      @(posedge clk);
      write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
      check(qubit_cfg[q] == new_cfg && qubit_cfg[q].shelve_lead == 8'(leads[n]), $sformatf(
            "lead %0d not applied while idle: lead %0d", leads[n], qubit_cfg[q].shelve_lead));
      qubit_idle[q] <= 1'b0;
      @(posedge clk);
    end

    // A refused write followed by APPLY copies the set as it was
    write_expect(literal, value & ~data_t'(aq_const("SHELVE_LEAD_MASK")), slverr);
    qubit_idle[q] <= 1'b1;
    @(posedge clk);
    write_ok(reg_addr("QCFG_APPLY", q), aq_const("APPLY"));
    check(qubit_cfg[q] == new_cfg, "refused SHELVE write reached the active copy");
    read_ok(literal, value);
    qubit_idle[q] <= 1'b0;
    @(posedge clk);
    finish_test($sformatf("shelve q%0d", q), errors_at_start);
  endtask

  task automatic pulse_ff_busy(input int t);
    ff_busy[t] <= 1'b1;
    @(posedge clk);
    ff_busy[t] <= 1'b0;
  endtask

  function automatic ff_table_cfg_t table_cfg(logic enable, data_t mask, data_t states);
    return '{enable: enable, mask: mask[MAX_QUBITS-1:0], states: states[3:0]};
  endfunction

  // Table settings: the map, the eight-source limit, and every refusal while the table is
  // enabled or has a lookup in flight. The enable itself is always taken.
  task automatic test_ff_settings(input int t);
    int unsigned errors_at_start = errors;
    int unsigned closed_before = ff_closed_access;
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    data_t enable = aq_const("FF_CTRL_ENABLE");
    data_t open = aq_const("FF_STATUS_OPEN");
    addr_t ctrl = reg_addr("FF_CTRL", t);
    addr_t mask = reg_addr("FF_MASK", t);
    addr_t states = reg_addr("FF_STATES", t);
    addr_t status = reg_addr("FF_STATUS", t);
    int e = $urandom_range(0, FF_TABLE_DEPTH - 1);
    ff_entry_t entry = $urandom;
    int other = (t + 1) % FF_TABLES;

    check(
        ctrl == addr_t'('h06000 + 'h10 * t) && mask == ctrl + 4 && states == ctrl + 8 &&
            status == ctrl + 'hC,
        $sformatf("table %0d registers at %05h", t, ctrl));
    check(aq_const("FF_TABLES") == FF_TABLES && aq_const("FF_MAX_SOURCES") == FF_MAX_SOURCES,
          "header table constants");
    for (int n = 0; n < FF_TABLE_DEPTH; n += 85) begin
      check(aq_ff_entry(t, n) == 'h30000 + 'h400 * t + 4 * n, $sformatf(
            "table %0d entry %0d at %05h", t, n, aq_ff_entry(t, n)));
    end
    ff_mem[t][e] = entry;

    // Eight sources at most, counted in bits 15:0 only. A qubit that the build lacks is a
    // source like any other.
    write_ok(mask, 32'h0000_00FF);
    check(ff_cfg[t].mask == 16'h00FF, "eight sources not on the port");
    write_expect(mask, 32'h0000_01FF, slverr);
    write_expect(mask, 32'hFFFF_FFFF, slverr);
    write_expect(mask, 32'h0000_8F0F, slverr);
    read_ok(mask, 32'h0000_00FF);
    write_ok(mask, 32'hFFFF_8001);
    read_ok(mask, 32'h0000_8001);
    write_ok(states, 32'hFFFF_FFF0 | (data_t'(1) << aq_const("STATE_EXCITED")));
    read_ok(states, data_t'(1) << aq_const("STATE_EXCITED"));
    read_ok(status, open);
    check(ff_cfg[t] == table_cfg(0, 32'h8001, 32'h2), "settings not on the port");

    // Enabled: the settings and the entries refuse reads and writes
    write_ok(ctrl, 32'hFFFF_FFFF);
    check(ff_cfg[t] == table_cfg(1, 32'h8001, 32'h2), "enable not on the port");
    read_ok(ctrl, enable);
    read_ok(status, '0);
    write_expect(mask, 32'h0000_0003, slverr);
    write_expect(mask, 32'h0000_01FF, slverr);
    read_expect(mask, '0, slverr);
    write_expect(states, 32'h0000_0001, slverr);
    read_expect(states, '0, slverr);
    write_expect(addr_t'(aq_ff_entry(t, e)), ~entry, slverr);
    read_expect(addr_t'(aq_ff_entry(t, e)), '0, slverr);
    write_ok(ctrl, enable);
    read_ok(reg_addr("FF_STATUS", other), open);
    read_ok(reg_addr("FF_MASK", other), ff_cfg[other].mask);
    check(ff_cfg[t] == table_cfg(1, 32'h8001, 32'h2), "refused writes changed the table");
    check(ff_mem[t][e] == entry, "refused entry write reached the RAM");

    // Disabled with a lookup in flight: still closed
    ff_busy[t] <= 1'b1;
    write_ok(ctrl, '0);
    read_ok(ctrl, '0);
    read_ok(status, '0);
    write_expect(mask, 32'h0000_0003, slverr);
    read_expect(mask, '0, slverr);
    write_expect(states, 32'h0000_0001, slverr);
    read_expect(states, '0, slverr);
    write_expect(addr_t'(aq_ff_entry(t, e)), ~entry, slverr);
    read_expect(addr_t'(aq_ff_entry(t, e)), '0, slverr);
    check(ff_cfg[t] == table_cfg(0, 32'h8001, 32'h2), "refused writes changed the table");
    ff_busy[t] <= 1'b0;
    @(posedge clk);

    // Open again: everything is taken
    read_ok(status, open);
    write_ok(mask, 32'h0000_0003);
    write_ok(states, 32'h0000_000C);
    read_ok(mask, 32'h0000_0003);
    read_ok(states, 32'h0000_000C);
    read_ok(addr_t'(aq_ff_entry(t, e)), entry);
    write_ok(addr_t'(aq_ff_entry(t, e)), ~entry);
    wait_cycles(2);
    check(ff_mem[t][e] == ~entry, "entry write of an open table lost");
    read_ok(addr_t'(aq_ff_entry(t, e)), ~entry);
    check(ff_cfg[t] == table_cfg(0, 32'h3, 32'hC), "settings not on the port once open");

    write_ok(mask, '0);
    write_ok(states, '0);
    check(ff_closed_access == closed_before, "entry request of a closed table");
    finish_test($sformatf("ff_settings t%0d", t), errors_at_start);
  endtask

  // The cycle of each open check: cycle 2 for a write and a settings read, cycle 1 for an entry
  // read. The table is closed for one cycle, the check cycle or a neighbour of it.
  task automatic test_ff_check_cycles(input int t);
    int unsigned errors_at_start = errors;
    int unsigned closed_before = ff_closed_access;
    logic [1:0] okay = resp_code("RESP_OKAY");
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    addr_t mask = reg_addr("FF_MASK", t);
    addr_t states = reg_addr("FF_STATES", t);
    data_t stored_mask = 32'h0000_0101;
    data_t stored_states = 32'h0000_0001;
    int e = $urandom_range(0, FF_TABLE_DEPTH - 1);
    ff_entry_t stored_entry = $urandom;

    write_ok(mask, stored_mask);
    write_ok(states, stored_states);
    ff_mem[t][e] = stored_entry;

    for (int at = 1; at <= 3; at++) begin
      data_t value = data_t'(1) << (at + 4);
      ff_entry_t entry = $urandom;
      logic [1:0] expected = (at == 2) ? slverr : okay;

      fork
        write_expect(mask, value, expected);
        begin
          at_write_cycle(at);
          pulse_ff_busy(t);
        end
      join
      if (at != 2) stored_mask = value;
      read_ok(mask, stored_mask);

      fork
        write_expect(states, data_t'(at), expected);
        begin
          at_write_cycle(at);
          pulse_ff_busy(t);
        end
      join
      if (at != 2) stored_states = data_t'(at);
      read_ok(states, stored_states);

      fork
        write_expect(addr_t'(aq_ff_entry(t, e)), entry, expected);
        begin
          at_write_cycle(at);
          pulse_ff_busy(t);
        end
      join
      wait_cycles(2);
      if (at != 2) stored_entry = entry;
      check(
          ff_mem[t][e] == stored_entry, $sformatf(
          "entry write closed in cycle %0d: RAM %08h, expected %08h", at, ff_mem[t][e], stored_entry
          ));
    end

    for (int at = 1; at <= 3; at++) begin
      data_t data;
      logic [1:0] resp;

      fork
        axi_read(mask, data, resp);
        begin
          at_read_cycle(at);
          pulse_ff_busy(t);
        end
      join
      check((at == 2) ? (resp == slverr && data == '0) : (resp == okay && data == stored_mask),
            $sformatf("mask read closed in cycle %0d: %08h resp %0d", at, data, resp));

      fork
        axi_read(reg_addr("FF_STATUS", t), data, resp);
        begin
          at_read_cycle(at);
          pulse_ff_busy(t);
        end
      join
      check(resp == okay && data == ((at == 2) ? '0 : data_t'(aq_const("FF_STATUS_OPEN"))),
            $sformatf("status read closed in cycle %0d: %08h resp %0d", at, data, resp));

      fork
        axi_read(addr_t'(aq_ff_entry(t, e)), data, resp);
        begin
          at_read_cycle(at);
          pulse_ff_busy(t);
        end
      join
      check((at == 1) ? (resp == slverr && data == '0) : (resp == okay && data == stored_entry),
            $sformatf("entry read closed in cycle %0d: %08h resp %0d", at, data, resp));
    end

    // FF_CTRL is taken whatever the table's state
    fork
      write_ok(reg_addr("FF_CTRL", t), '0);
      begin
        at_write_cycle(2);
        pulse_ff_busy(t);
      end
    join

    write_ok(mask, '0);
    write_ok(states, '0);
    check(ff_closed_access == closed_before, "entry request of a closed table");
    finish_test($sformatf("ff_check_cycles t%0d", t), errors_at_start);
  endtask

  // Returns the response of a read and the cycle of RVALID, counted from the AR handshake
  task automatic read_counted(input addr_t addr, output data_t data, output logic [1:0] resp,
                              output int cycles, input int ar_delay);
    int seen = 0;
    fork
      axi_read(addr, data, resp, ar_delay);
      begin
        @(posedge clk iff (arvalid && arready));
        do begin
          @(posedge clk);
          seen++;
        end while (!rvalid);
      end
    join
    cycles = seen;
  endtask

  // Entries written and read back through the window, with the window timing, a read beside a
  // write on the shared port, and a read beside the FF_CTRL write that enables the table
  task automatic test_ff_entries(input int t);
    int unsigned errors_at_start = errors;
    int unsigned closed_before = ff_closed_access;
    int unsigned collisions_before = ff_collisions;
    logic [1:0] okay = resp_code("RESP_OKAY");
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    addr_t ctrl = reg_addr("FF_CTRL", t);
    ff_entry_t entry;
    int e;

    for (int n = 0; n < FF_TABLE_DEPTH; n++) ff_mem[t][n] = $urandom;
    read_timed(addr_t'(aq_ff_entry(t, 0)), ff_mem[t][0], okay, 6);
    read_timed(addr_t'(aq_ff_entry(t, FF_TABLE_DEPTH - 1)), ff_mem[t][FF_TABLE_DEPTH-1], okay, 6);
    for (int n = 0; n < 8; n++) begin
      e = (n == 0) ? 0 : (n == 1) ? FF_TABLE_DEPTH - 1 : $urandom_range(0, FF_TABLE_DEPTH - 1);
      entry = $urandom;
      write_timed(addr_t'(aq_ff_entry(t, e)), entry, okay, 3);
      wait_cycles(2);
      check(ff_mem[t][e] == entry, $sformatf(
            "table %0d entry %0d: RAM %08h, expected %08h", t, e, ff_mem[t][e], entry));
      read_timed(addr_t'(aq_ff_entry(t, e)), entry, okay, 6);
    end

    // The same entry of every other table, each its own word
    for (int other = 0; other < FF_TABLES; other++) begin
      if (other != t) ff_mem[other][e] = $urandom;
    end
    for (int other = 0; other < FF_TABLES; other++) begin
      read_ok(addr_t'(aq_ff_entry(other, e)), ff_mem[other][e]);
    end

    // A read whose cycle 1 meets the execute cycle of an entry write waits one cycle
    for (int delay = 0; delay < 4; delay++) begin
      data_t data;
      logic [1:0] resp;
      int cycles;
      e = $urandom_range(0, FF_TABLE_DEPTH - 2);
      entry = $urandom;
      fork
        write_ok(addr_t'(aq_ff_entry(t, e)), entry);
        begin
          read_counted(addr_t'(aq_ff_entry(t, e + 1)), data, resp, cycles, delay);
          check(resp == okay && data == ff_mem[t][e+1], $sformatf(
                "entry read beside a write (delay %0d): %08h resp %0d", delay, data, resp));
          check(cycles == ((delay == 1) ? 7 : 6), $sformatf(
                "entry read beside a write (delay %0d): RVALID in cycle %0d", delay, cycles));
        end
      join
      wait_cycles(2);
      check(ff_mem[t][e] == entry, $sformatf("entry write beside a read (delay %0d)", delay));
    end

    // The same for an FF_CTRL write. The read waits until the new enable closes the table, so it
    // is refused unless its check came before the write's execute cycle.
    for (int delay = 0; delay < 4; delay++) begin
      data_t data;
      logic [1:0] resp;
      int cycles;
      e = $urandom_range(0, FF_TABLE_DEPTH - 1);
      fork
        write_ok(ctrl, aq_const("FF_CTRL_ENABLE"));
        begin
          read_counted(addr_t'(aq_ff_entry(t, e)), data, resp, cycles, delay);
          if (delay == 0) begin
            check(resp == okay && data == ff_mem[t][e], $sformatf(
                  "entry read before an enable: %08h resp %0d", data, resp));
          end else begin
            check(resp == slverr && data == '0, $sformatf(
                  "entry read beside an enable (delay %0d): %08h resp %0d", delay, data, resp));
          end
          check(cycles == ((delay == 1) ? 7 : 6), $sformatf(
                "entry read beside an enable (delay %0d): RVALID in cycle %0d", delay, cycles));
        end
      join
      write_ok(ctrl, '0);
    end

    check(ff_collisions == collisions_before, $sformatf(
          "%0d host requests met a lookup", ff_collisions - collisions_before));
    check(ff_closed_access == closed_before, "entry request of a closed table");
    finish_test($sformatf("ff_entries t%0d", t), errors_at_start);
  endtask

  // Counters and DROP_COUNT preloaded near the top, alone and with events in the load's cycle
  function automatic data_t saturated(data_t value, int unsigned events);
    longint unsigned sum = longint'(value) + longint'(events);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : data_t'(sum);
  endfunction

  task automatic test_counter_preload(input int q);
    int unsigned errors_at_start = errors;
    string names[NumCounters+1] = '{
        "COUNTER_ATTEMPTS",
        "COUNTER_HERALD_FAIL",
        "COUNTER_LEAKAGE",
        "COUNTER_DISCARD",
        "COUNTER_LRU",
        "DROP_COUNT"
    };
    data_t max = data_t'(aq_const("COUNTER_MAX"));
    data_t loads[6] = '{max, max - 1, max - 2, max - 16, 32'h0FFF_FFFF, 32'h7FFF_FFFF};

    for (int c = 0; c <= NumCounters; c++) begin
      addr_t addr = reg_addr(names[c], (c < NumCounters) ? q : 0);
      foreach (loads[n]) begin
        write_ok(addr, loads[n]);
        read_ok(addr, loads[n]);

        fork
          write_ok(addr, loads[n]);
          begin
            at_write_cycle(1);
            if (c < NumCounters) pulse_counter_event(q, c);
            else pulse_drop(q);
          end
        join
        read_ok(addr, saturated(loads[n], 1));

        if (c < NumCounters) counter_event[q][c] <= 1'b1;
        else begin
          drop <= 1'b1;
          drop_qubit <= qubit_id_t'(q);
        end
        wait_cycles(16);
        if (c < NumCounters) counter_event[q][c] <= 1'b0;
        else drop <= 1'b0;
        @(posedge clk);
        read_ok(addr, saturated(loads[n], 17));
      end
      write_ok(addr, '0);
    end
    write_ok(reg_addr("CMD"), aq_const("CMD_ERROR_CLEAR"));
    write_ok(reg_addr("INT_STATUS"), '1);
    finish_test($sformatf("counter_preload q%0d", q), errors_at_start);
  endtask

  // Decoder port settings from cycle 3 of their write, the counter load as a pulse in that cycle,
  // and DEC_DROP_COUNT with drops on top of loads and clears
  task automatic pulse_dec_drops(input int count);
    dec_drop_count <= 8'(count);
    @(posedge clk);
    dec_drop_count <= '0;
  endtask

  task automatic test_decoder();
    int unsigned errors_at_start = errors;
    addr_t drops = reg_addr("DEC_DROP_COUNT");
    data_t qubit_bits = (NumQubits >= 32) ? '1 : (data_t'(1) << NumQubits) - 1;

    // Settings
    wait_cycles(2);
    fork
      write_ok(reg_addr("DEC_CTRL"), aq_const("DEC_CTRL_ENABLE"));
      begin
        at_write_cycle(2);
        @(negedge clk);
        check(!decoder_cfg.enable, "DEC_CTRL on its port before cycle 3");
        @(negedge clk);
        check(decoder_cfg.enable, "DEC_CTRL not on its port in cycle 3");
      end
    join
    write_ok(reg_addr("DEC_MASK"), 32'hFFFF_5AC3);
    write_ok(reg_addr("DEC_HERALD"), 32'h0000_3C96);
    check(decoder_cfg.mask == MAX_QUBITS'(32'h5AC3 & qubit_bits), "DEC_MASK on its port");
    check(decoder_cfg.herald == MAX_QUBITS'(32'h3C96 & qubit_bits), "DEC_HERALD on its port");
    read_ok(reg_addr("DEC_MASK"), 32'h5AC3 & qubit_bits);
    write_ok(reg_addr("DEC_CTRL"), '0);
    write_ok(reg_addr("DEC_MASK"), '0);
    write_ok(reg_addr("DEC_HERALD"), '0);
    check(decoder_cfg == '0, "decoder settings cleared");

    // Counter load in cycle 3, and the counter read back
    fork
      write_ok(reg_addr("DEC_SEQ"), 32'hABCD_1234);
      begin
        at_write_cycle(2);
        @(negedge clk);
        check(!dec_seq_load, "DEC_SEQ load before cycle 3");
        @(negedge clk);
        check(dec_seq_load && dec_seq_value == 16'h1234, "DEC_SEQ load not in cycle 3");
        @(negedge clk);
        check(!dec_seq_load, "DEC_SEQ load longer than a cycle");
      end
    join
    read_ok(reg_addr("DEC_SEQ"), 32'h1234);

    // Status
    dec_status <= 2'b10;
    @(posedge clk);
    read_ok(reg_addr("DEC_STATUS"), aq_const("DEC_STATUS_HELD"));
    dec_status <= 2'b01;
    @(posedge clk);
    read_ok(reg_addr("DEC_STATUS"), aq_const("DEC_STATUS_WAITING"));
    dec_status <= 2'b00;

    // Drops count on their own, across the low byte and up to saturation
    write_ok(drops, 32'h0000_01FE);
    pulse_dec_drops(5);
    @(posedge clk);
    read_ok(drops, 32'h0000_0203);
    write_ok(drops, 32'h00FF_FFF8);
    pulse_dec_drops(16);
    pulse_dec_drops(1);
    @(posedge clk);
    read_ok(drops, 32'h0100_0009);
    write_ok(drops, 32'hFFFF_FFF0);
    pulse_dec_drops(15);
    pulse_dec_drops(16);
    @(posedge clk);
    read_ok(drops, 32'hFFFF_FFFF);

    // Drops on the port in cycle 1 act with the execute cycle 2 of a load or a clear
    fork
      write_ok(drops, '0);
      begin
        at_write_cycle(1);
        pulse_dec_drops(3);
      end
    join
    read_ok(drops, 3);
    fork
      write_ok(drops, 32'hFFFF_FFFE);
      begin
        at_write_cycle(1);
        pulse_dec_drops(16);
      end
    join
    read_ok(drops, 32'hFFFF_FFFF);
    fork
      write_ok(reg_addr("CMD"), aq_const("CMD_COUNTER_CLEAR"));
      begin
        at_write_cycle(1);
        pulse_dec_drops(2);
      end
    join
    read_ok(drops, 2);
    write_ok(reg_addr("CMD"), aq_const("CMD_COUNTER_CLEAR"));
    read_ok(drops, 0);
    write_ok(reg_addr("DEC_SEQ"), '0);
    finish_test("decoder", errors_at_start);
  endtask

  // TRACE_CTRL words as software composes them from the header
  function automatic data_t trace_word(logic arm, logic two_bins, int qubit, logic [6:0] skip,
                                       int windows);
    return (arm ? data_t'(aq_const("TRACE_CTRL_ARM")) : '0) |
        (two_bins ? data_t'(aq_const("TRACE_CTRL_TWO_BINS")) : '0) |
        (data_t'(qubit) << aq_const("TRACE_CTRL_QUBIT_SHIFT")) |
        (data_t'(skip) << aq_const("TRACE_CTRL_SKIP_SHIFT")) |
        (data_t'(windows) << aq_const("TRACE_CTRL_WINDOWS_SHIFT"));
  endfunction

  function automatic trace_cfg_t trace_cfg_of(data_t word);
    trace_cfg_t cfg;
    cfg.arm = word[0];
    cfg.two_bins = word[1];
    cfg.qubit = qubit_id_t'(word >> 4);
    cfg.skip_mask = cause_t'(CAUSE_WIDTH'(word >> 8));
    cfg.windows = TRACE_COUNT_WIDTH'(word >> 16);
    return cfg;
  endfunction

  function automatic trace_cfg_t trace_reset_cfg();
    return trace_cfg_of(aq_const("TRACE_CTRL_RESET"));
  endfunction

  // A TRACE_CTRL write that must be refused leaves the settings and the port as they were
  task automatic trace_refused(input data_t word, input string what);
    trace_cfg_t saved = trace_cfg;
    write_expect(reg_addr("TRACE_CTRL"), word, resp_code("RESP_SLVERR"));
    check(trace_cfg == saved, {"refused TRACE_CTRL write changed the settings: ", what});
  endtask

  // TRACE_CTRL: the fields against the numbers of the specification, the settings on the port from
  // cycle 3, and every refusal that the block decides
  task automatic test_trace_ctrl();
    int unsigned errors_at_start = errors;
    addr_t ctrl = reg_addr("TRACE_CTRL");
    data_t example = 32'h03E8_1A33;
    trace_cfg_t armed;

    check(ctrl == 18'h00100 && reg_addr("TRACE_STATUS") == 18'h00104, "trace register addresses");
    check(trace_cfg == trace_reset_cfg(), "trace settings after reset");
    check(trace_reset_cfg().windows == 1 && !trace_reset_cfg().arm && trace_reset_cfg().skip_mask ==
          (cause_bits("CAUSE_CHANNEL", "CAUSE_LATE") | cause_bits("CAUSE_TIMEOUT")),
          "TRACE_CTRL reset value");

    // The example of the specification: qubit 3, two bins, N = 1,000, the reset skip mask, armed.
    // It reaches the port in cycle 3 of the write.
    fork
      write_ok(ctrl, example);
      begin
        at_write_cycle(2);
        @(negedge clk);
        check(!trace_cfg.arm, "TRACE_CTRL on its port before cycle 3");
        @(negedge clk);
        check(trace_cfg.arm, "TRACE_CTRL not on its port in cycle 3");
      end
    join
    check(trace_cfg.two_bins && trace_cfg.qubit == 3 && trace_cfg.windows == 1000 &&
          trace_cfg.skip_mask == trace_reset_cfg().skip_mask, $sformatf(
          "TRACE_CTRL %08h: settings %p", example, trace_cfg));
    read_ok(ctrl, example);
    armed = trace_cfg;

    // Armed: a second arm is refused whatever its other fields, and so is a disarm while busy
    trace_refused(example, "arm while armed");
    trace_refused(trace_word(1, 0, 0, 7'h00, 5), "arm with other fields while armed");
    trace_status.busy <= 1'b1;
    trace_refused(trace_word(0, 0, 0, 7'h00, 1), "disarm while busy");
    trace_status.busy <= 1'b0;
    read_ok(ctrl, example);

    // A disarm changes ARM alone, and its other fields are not checked
    write_ok(ctrl, trace_word(0, 0, 0, 7'h7F, 16));
    armed.arm = 1'b0;
    check(trace_cfg == armed, $sformatf("disarm changed more than ARM: %p", trace_cfg));
    read_ok(ctrl, example & ~data_t'(aq_const("TRACE_CTRL_ARM")));
    write_ok(ctrl, example);
    write_ok(ctrl, trace_word(0, 1, MAX_QUBITS - 1, 7'h00, 0));
    check(trace_cfg == armed, $sformatf("disarm with N = 0 changed more than ARM: %p", trace_cfg));

    // Disarmed: every field is written, reserved bits are dropped, N runs from 1 to 16,384
    write_ok(ctrl, 32'hC000_FF0E | data_t'((NumQubits - 1) << 4));
    check(trace_cfg == trace_cfg_of(32'h4000_7F02 | data_t'((NumQubits - 1) << 4)), $sformatf(
          "TRACE_CTRL fields: %p", trace_cfg));
    write_ok(ctrl, trace_word(0, 0, 0, 7'h00, 1));
    check(trace_cfg.windows == 1 && trace_cfg.skip_mask == '0 && !trace_cfg.two_bins,
          "TRACE_CTRL with N = 1");
    trace_refused(trace_word(0, 1, 0, 7'h01, 0), "N = 0");
    trace_refused(trace_word(0, 1, 0, 7'h01, aq_const("TRACE_WINDOWS_MAX") + 1), "N = 16,385");
    trace_refused(trace_word(1, 1, 0, 7'h01, 32'h7FFF), "N = 32,767");
    trace_refused(trace_word(1, 0, 0, 7'h01, 0), "arm with N = 0");
    write_ok(ctrl, trace_word(0, 0, 0, 7'h00, aq_const("TRACE_WINDOWS_MAX")));
    check(32'(trace_cfg.windows) == TRACE_MAX_WINDOWS, "TRACE_CTRL with N = 16,384");

    // QUBIT must be below the number of qubits of the build
    for (int q = 0; q < MAX_QUBITS; q++) begin
      if (q < NumQubits) begin
        write_ok(ctrl, trace_word(0, 0, q, 7'h00, 2));
        check(trace_cfg.qubit == qubit_id_t'(q), $sformatf("TRACE_CTRL qubit %0d", q));
      end else begin
        trace_refused(trace_word(1, 0, q, 7'h00, 2), $sformatf("qubit %0d", q));
      end
    end

    // BUSY is checked in the execute cycle only, as it is in that cycle
    for (int busy_cycle = 1; busy_cycle <= 3; busy_cycle++) begin
      logic [1:0] resp;
      write_ok(ctrl, trace_word(0, 0, 0, 7'h00, 3));
      fork
        axi_write(ctrl, trace_word(1, 1, 0, 7'h3C, 9), resp);
        begin
          at_write_cycle(busy_cycle);
          trace_status.busy <= 1'b1;
          @(posedge clk);
          trace_status.busy <= 1'b0;
        end
      join
      if (busy_cycle == 2) begin
        check(resp == resp_code("RESP_SLVERR") && !trace_cfg.arm && trace_cfg.windows == 3,
              "TRACE_CTRL write taken while busy in its execute cycle");
      end else begin
        check(resp == resp_code("RESP_OKAY") && trace_cfg.arm && trace_cfg.windows == 9,
              $sformatf("TRACE_CTRL write refused with busy in cycle %0d", busy_cycle));
        write_ok(ctrl, trace_word(0, 0, 0, 7'h00, 3));
      end
    end

    write_ok(ctrl, aq_const("TRACE_CTRL_RESET"));
    check(trace_cfg == trace_reset_cfg(), "TRACE_CTRL back to its reset value");
    finish_test("trace_ctrl", errors_at_start);
  endtask

  // Status and bin counts against the numbers of the specification, as they are in the read's
  // cycle 2
  function automatic trace_bin_status_t trace_bin(int seed);
    trace_bin_status_t bin;
    bin.invalid = 1'(seed);
    bin.length = window_len_t'(4 + 97 * seed);
    bin.count = TRACE_COUNT_WIDTH'(32'h5A5A ^ (seed * 32'h1111));
    bin.tainted = TRACE_EVENT_WIDTH'(32'hBEEF + seed);
    bin.skipped = TRACE_EVENT_WIDTH'(32'h8001 ^ (seed << 4));
    bin.mismatch = TRACE_EVENT_WIDTH'(32'hFFFF - seed);
    return bin;
  endfunction

  task automatic test_trace_status();
    int unsigned errors_at_start = errors;
    trace_bin_status_t bin;
    data_t data;
    logic [1:0] resp;

    for (int seed = 0; seed < 4; seed++) begin
      trace_status.armed <= 1'(seed);
      trace_status.busy <= 1'(seed >> 1);
      trace_status.done <= 1'(seed + 1);
      trace_status.bin[0] <= trace_bin(seed);
      trace_status.bin[1] <= trace_bin(seed + 5);
      @(posedge clk);
      read_ok(18'h00104, data_t'(seed % 2) | (data_t'(seed >> 1) << 1) | (data_t'((seed + 1) % 2) << 2));
      for (int b = 0; b < TRACE_BINS; b++) begin
        bin = trace_bin(seed + 5 * b);
        read_ok(18'h00110 + addr_t'(16 * b), data_t'(bin.count) | (data_t'(bin.length) << 16) |
                (data_t'(bin.invalid) << 31));
        read_ok(18'h00114 + addr_t'(16 * b), data_t'(bin.tainted));
        read_ok(18'h00118 + addr_t'(16 * b), data_t'(bin.skipped));
        read_ok(18'h0011C + addr_t'(16 * b), data_t'(bin.mismatch));
        read_ok(reg_addr($sformatf("TRACE_COUNT%0d", b)), data_t'(bin.count) |
                (data_t'(bin.length) << aq_const("TRACE_COUNT_LENGTH_SHIFT")) |
                (data_t'(bin.invalid) << aq_const("TRACE_COUNT_INVALID_SHIFT")));
      end
    end

    // Sampled in cycle 2 of the read
    trace_status.bin[1].skipped <= 16'h0001;
    fork
      axi_read(reg_addr("TRACE_SKIPPED1"), data, resp);
      begin
        at_read_cycle(2);
        trace_status.bin[1].skipped <= 16'h0002;
        @(posedge clk);
        trace_status.bin[1].skipped <= 16'h0003;
      end
    join
    check(data == 2, $sformatf("TRACE_SKIPPED1 read %08h, expected the value of cycle 2", data));
    trace_status <= '0;
    @(posedge clk);
    finish_test("trace_status", errors_at_start);
  endtask

  // Trace window reads: the request in cycle 2 with byte address bits 13:2, the answer taken two
  // cycles later, a refusal as SLVERR with data 0, RVALID in cycle 6, and the wait of the window
  // space. Writes reach nothing and complete with OKAY.
  task automatic trace_read_expect(input addr_t addr, input data_t expected,
                                   input logic [1:0] resp_expected, input int cycles);
    int unsigned requests_before = trace_requests;
    read_timed(addr, expected, resp_expected, cycles);
    check(trace_requests == requests_before + 1, $sformatf(
          "trace read %05h: %0d requests", addr, trace_requests - requests_before));
    check(trace_request_cycle == ar_edge + longint'(cycles) - 4, $sformatf(
          "trace read %05h: request %0d cycles after the handshake", addr,
          trace_request_cycle - ar_edge));
    check(trace_addr == TRACE_ADDR_WIDTH'(addr >> 2), $sformatf(
          "trace read %05h: address %03h", addr, trace_addr));
  endtask

  task automatic test_trace_window();
    int unsigned errors_at_start = errors;
    int unsigned requests_before;
    logic [1:0] okay = resp_code("RESP_OKAY");
    logic [1:0] slverr = resp_code("RESP_SLVERR");
    int n;

    for (int a = 0; a < 2 ** TRACE_ADDR_WIDTH; a++) trace_mem[a] = $urandom;

    // The example of the specification and the corners of both bins, through the header
    check(aq_trace_q(1, 5) == 'h3A02C && aq_trace_i(0, 0) == 'h38000, "trace window addresses");
    trace_read_expect(18'h3A02C, trace_mem['h80B], okay, 6);
    for (int b = 0; b < TRACE_BINS; b++) begin
      for (int k = 0; k < 4; k++) begin
        n = (k == 0) ? 0 : (k == 1) ? TRACE_ENTRIES - 1 : $urandom_range(0, TRACE_ENTRIES - 1);
        trace_read_expect(addr_t'(aq_trace_i(b, n)), trace_mem[(b << 11) | (n << 1)], okay, 6);
        trace_read_expect(addr_t'(aq_trace_q(b, n)), trace_mem[(b << 11) | (n << 1) | 1], okay, 6);
      end
    end

    // Refused by the unit in cycle 3 of the read, and only then
    for (int refuse_cycle = 2; refuse_cycle <= 4; refuse_cycle++) begin
      n = $urandom_range(0, TRACE_ENTRIES - 1);
      fork
        trace_read_expect(addr_t'(aq_trace_i(1, n)), (refuse_cycle == 3) ? '0 :
                          trace_mem[(1 << 11) | (n << 1)], (refuse_cycle == 3) ? slverr : okay, 6);
        begin
          at_read_cycle(refuse_cycle);
          trace_refuse <= 1'b1;
          @(posedge clk);
          trace_refuse <= 1'b0;
        end
      join
    end

    // Writes are ignored
    requests_before = trace_requests;
    write_timed(addr_t'(aq_trace_i(0, 7)), 32'h1234_5678, okay, 3);
    write_ok(addr_t'(aq_trace_q(1, TRACE_ENTRIES - 1)), '1);
    check(trace_requests == requests_before, "a trace window write reached the unit");

    // A read whose cycle 1 meets the execute cycle of a kernel window write, an FF_CTRL write or a
    // trace window write waits one cycle
    qubit_idle[0] <= 1'b1;
    for (int kind = 0; kind < 3; kind++) begin
      for (int delay = 0; delay < 4; delay++) begin
        data_t data;
        logic [1:0] resp;
        int cycles;
        addr_t target = (kind == 0) ? addr_t'(aq_kernel(0, 3)) :
            (kind == 1) ? reg_addr("FF_CTRL", 0) : addr_t'(aq_trace_i(0, 3));
        n = $urandom_range(0, TRACE_ENTRIES - 1);
        fork
          write_ok(target, '0);
          begin
            read_counted(addr_t'(aq_trace_q(0, n)), data, resp, cycles, delay);
            check(resp == okay && data == trace_mem[(n << 1) | 1], $sformatf(
                  "trace read beside write %0d (delay %0d): %08h resp %0d", kind, delay, data,
                  resp));
            check(cycles == ((delay == 1) ? 7 : 6), $sformatf(
                  "trace read beside write %0d (delay %0d): RVALID in cycle %0d", kind, delay,
                  cycles));
          end
        join
      end
    end
    qubit_idle[0] <= 1'b0;
    @(posedge clk);
    finish_test("trace_window", errors_at_start);
  endtask

  // TRACE_DONE follows the rising edge of the unit's DONE: the status bit from cycle c + 2 and
  // irq_o in cycle c + 3, and a level that stays high does not set it again
  task automatic test_trace_interrupt();
    int unsigned errors_at_start = errors;

    check(aq_const("INT_TRACE_DONE") == 32'h10, "TRACE_DONE is INT_STATUS bit 4");
    write_ok(reg_addr("INT_STATUS"), '1);
    write_ok(reg_addr("INT_ENABLE"), aq_const("INT_TRACE_DONE"));
    expect_irq(0, "before the trace run is done");

    trace_status.done <= 1'b1;
    @(negedge clk);
    check(!irq, "irq in the cycle of DONE");
    @(negedge clk);
    check(!irq, "irq one cycle after DONE");
    @(negedge clk);
    check(!irq, "irq two cycles after DONE");
    @(negedge clk);
    check(irq, "no irq three cycles after DONE");
    read_ok(reg_addr("INT_STATUS"), aq_const("INT_TRACE_DONE"));
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_TRACE_DONE"));
    expect_irq(0, "after clearing TRACE_DONE while DONE stays high");
    read_ok(reg_addr("INT_STATUS"), '0);

    trace_status.done <= 1'b0;
    wait_cycles(2);
    trace_status.done <= 1'b1;
    expect_irq(1, "after DONE rose again");
    write_ok(reg_addr("INT_STATUS"), aq_const("INT_TRACE_DONE"));
    read_ok(reg_addr("INT_STATUS"), '0);

    // An edge in the execute cycle of the W1C that clears it leaves the bit set
    trace_status.done <= 1'b0;
    wait_cycles(2);
    fork
      write_ok(reg_addr("INT_STATUS"), aq_const("INT_TRACE_DONE"));
      begin
        at_write_cycle(1);
        trace_status.done <= 1'b1;
      end
    join
    read_ok(reg_addr("INT_STATUS"), aq_const("INT_TRACE_DONE"));
    trace_status.done <= 1'b0;
    write_ok(reg_addr("INT_ENABLE"), '0);
    write_ok(reg_addr("INT_STATUS"), '1);
    expect_irq(0, "after disabling");
    finish_test("trace_interrupt", errors_at_start);
  endtask

  initial begin
    check(aq_reg_build(NUM_FEEDLINES, QUBITS_PER_FEEDLINE) > 0, "empty register table");
    repeat (3) @(posedge clk);

    test_reset_first_cycle();
    test_reset_values();
    test_shelve_reset();
    test_access_kinds();
    test_decode_errors();
    test_apply_at_shot(NumQubits - 1);
    test_apply_at_shot(0);
    test_apply_idle(1 % NumQubits);
    test_ram_windows(NumQubits - 1);
    test_ram_windows(0);
    test_lane_refusal(NumQubits - 1);
    test_lane_refusal(0);
    test_ff_pulse(NumQubits - 1);
    test_ff_pulse(0);
    test_depletion(NumQubits - 1);
    test_depletion(0);
    test_shelve(NumQubits - 1);
    test_shelve(0);
    for (int t = 0; t < FF_TABLES; t++) test_ff_settings(t);
    test_ff_check_cycles(0);
    test_ff_check_cycles(FF_TABLES - 1);
    for (int t = 0; t < FF_TABLES; t++) test_ff_entries(t);
    test_counter_layout();
    test_counters(NumQubits / 2);
    test_counter_preload(NumQubits / 2 + 1);
    test_drop_counter();
    test_decoder();
    test_sticky(NumQubits - 1);
    test_track_config(NumQubits - 1);
    test_track_config(0);
    test_track_status(NumQubits - 1);
    test_track_status(0);
    test_track_alarm(NumQubits - 1);
    test_track_alarm(0);
    test_track_snapshot();
    test_interrupts();
    test_trace_ctrl();
    test_trace_status();
    test_trace_window();
    test_trace_interrupt();
    test_commands();
    test_stream();
    test_now();
    test_ordering();
    test_random_traffic();
    test_reset_mid_traffic();
    test_reset_values();
    test_shelve_reset();

    $display("regs_tb: %0d passed, %0d failed", passed, failed);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $finish;
  end

endmodule
