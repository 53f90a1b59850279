// Directed testbench of aq_qcu, driven by a case directory from the reference model

module tb_qcu #(
    parameter int unsigned NumFeedlines = 2,
    parameter int unsigned QubitsPerFeedline = 8
);
  import aq_pkg::*;

  localparam int unsigned NumQubits = NumFeedlines * QubitsPerFeedline;
  localparam int unsigned TraceDepth = 1 << 19;
  localparam int unsigned MaxBursts = STREAM_MAX_BURSTS;

  // Clock and cycle count, 0 in the first cycle out of the first reset
  logic clk = 1'b0;
  longint cycle = -6;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Case settings
  string case_dir;
  longint max_cycles = 100000;
  int drain_cycles = 200;

  // DUT ports
  logic rst_n;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [REG_ADDR_WIDTH-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [REG_DATA_WIDTH-1:0] s_axil_wdata;
  logic [REG_DATA_WIDTH/8-1:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [REG_ADDR_WIDTH-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [REG_DATA_WIDTH-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [NumFeedlines-1:0][SAMPLES_PER_WORD*ADC_WIDTH-1:0] adc_data;
  logic [NumFeedlines-1:0] adc_valid;
  logic [NumFeedlines-1:0][SAMPLES_PER_WORD-1:0] adc_overrange;
  logic [NumFeedlines-1:0][NumQubits-1:0] window_end;
  logic [NumQubits-1:0] window_end_any;
  logic trig;
  logic [NumQubits-1:0] drive_valid;
  logic [NumQubits-1:0][PULSE_ID_WIDTH-1:0] drive_pulse;
  logic [NumQubits-1:0] drive_phase_reset;
  logic [NumQubits-1:0] drive_ready;
  logic [NumQubits-1:0] readout_valid;
  logic [NumQubits-1:0][PULSE_ID_WIDTH-1:0] readout_pulse;
  logic [NumQubits-1:0] readout_ready;
  logic dec_tvalid;
  logic dec_tready;
  logic [DECODER_DATA_WIDTH-1:0] dec_tdata;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_WIDTH-1:0] m_axi_awid;
  logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_WIDTH-1:0] m_axi_wdata;
  logic [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_WIDTH-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic irq;

  int host_errors;
  int memory_errors;
  int memory_bursts;
  int drive_errors;
  int drive_seen;
  int readout_errors;
  int readout_seen;
  int readout_dropped;
  int decoder_errors;
  int decoder_taken;
  int decoder_kind;
  int qubit_checked;
  int port_errors = 0;

`ifdef NETLIST
  aq_qcu dut (
`else
  aq_qcu #(
      .NUM_FEEDLINES(NumFeedlines),
      .QUBITS_PER_FEEDLINE(QubitsPerFeedline)
  ) dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i(s_axil_awaddr),
      .s_axil_awprot_i(s_axil_awprot),
      .s_axil_wvalid_i(s_axil_wvalid),
      .s_axil_wready_o(s_axil_wready),
      .s_axil_wdata_i(s_axil_wdata),
      .s_axil_wstrb_i(s_axil_wstrb),
      .s_axil_bvalid_o(s_axil_bvalid),
      .s_axil_bready_i(s_axil_bready),
      .s_axil_bresp_o(s_axil_bresp),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i(s_axil_araddr),
      .s_axil_arprot_i(s_axil_arprot),
      .s_axil_rvalid_o(s_axil_rvalid),
      .s_axil_rready_i(s_axil_rready),
      .s_axil_rdata_o(s_axil_rdata),
      .s_axil_rresp_o(s_axil_rresp),
      .adc_data_i(adc_data),
      .adc_valid_i(adc_valid),
      .adc_overrange_i(adc_overrange),
      .trig_i(trig),
      .drive_valid_o(drive_valid),
      .drive_pulse_o(drive_pulse),
      .drive_phase_reset_o(drive_phase_reset),
      .drive_ready_i(drive_ready),
      .readout_valid_o(readout_valid),
      .readout_pulse_o(readout_pulse),
      .readout_ready_i(readout_ready),
      .dec_tvalid_o(dec_tvalid),
      .dec_tready_i(dec_tready),
      .dec_tdata_o(dec_tdata),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_awid_o(m_axi_awid),
      .m_axi_awaddr_o(m_axi_awaddr),
      .m_axi_awlen_o(m_axi_awlen),
      .m_axi_awsize_o(m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o(m_axi_awprot),
      .m_axi_wvalid_o(m_axi_wvalid),
      .m_axi_wready_i(m_axi_wready),
      .m_axi_wdata_o(m_axi_wdata),
      .m_axi_wstrb_o(m_axi_wstrb),
      .m_axi_wlast_o(m_axi_wlast),
      .m_axi_bvalid_i(m_axi_bvalid),
      .m_axi_bready_o(m_axi_bready),
      .m_axi_bid_i(m_axi_bid),
      .m_axi_bresp_i(m_axi_bresp),
      .irq_o(irq)
  );

  // Traces load once the case folder is known, one block per feedline
  bit traces_requested = 0;
  logic [NumFeedlines-1:0] traces_loaded = '0;

  for (genvar f = 0; f < NumFeedlines; f++) begin : g_adc
    tb_adc_phy #(
        .Feedline(f),
        .NumQubits(NumQubits),
        .Depth(TraceDepth)
    ) u_adc (
        .clk_i(clk),
        .cycle_i(cycle),
        .data_o(adc_data[f]),
        .valid_o(adc_valid[f]),
        .overrange_o(adc_overrange[f]),
        .window_end_o(window_end[f])
    );

    initial begin
      wait (traces_requested);
      u_adc.load(case_dir);
      traces_loaded[f] = 1'b1;
    end
  end

  always_comb begin
    window_end_any = '0;
    for (int f = 0; f < NumFeedlines; f++) window_end_any |= window_end[f];
  end

  tb_drive #(
      .NumQubits(NumQubits),
      .Depth(TraceDepth)
  ) u_drive (
      .clk_i(clk),
      .cycle_i(cycle),
      .valid_i(drive_valid),
      .pulse_i(drive_pulse),
      .phase_reset_i(drive_phase_reset),
      .ready_o(drive_ready),
      .trig_o(trig),
      .errors_o(drive_errors),
      .seen_o(drive_seen)
  );

  tb_readout #(
      .NumQubits(NumQubits),
      .Depth(TraceDepth)
  ) u_readout (
      .clk_i(clk),
      .cycle_i(cycle),
      .valid_i(readout_valid),
      .pulse_i(readout_pulse),
      .ready_o(readout_ready),
      .errors_o(readout_errors),
      .seen_o(readout_seen),
      .dropped_o(readout_dropped)
  );

  tb_decoder #(
      .Depth(TraceDepth)
  ) u_decoder (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cycle_i(cycle),
      .valid_i(dec_tvalid),
      .data_i(dec_tdata),
      .ready_o(dec_tready),
      .errors_o(decoder_errors),
      .taken_o(decoder_taken),
      .kind_o(decoder_kind)
  );

  tb_qubit #(
      .NumQubits(NumQubits)
  ) u_qubit (
      .clk_i(clk),
      .cycle_i(cycle),
      .window_end_i(window_end_any),
      .valid_i(drive_valid),
      .pulse_i(drive_pulse),
      .checked_o(qubit_checked)
  );

  tb_feedforward #(
      .NumQubits(NumQubits)
  ) u_feedforward (
      .clk_i(clk),
      .cycle_i(cycle),
      .valid_i(drive_valid)
  );

  tb_axi_mem u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cycle_i(cycle),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .awid_i(m_axi_awid),
      .awaddr_i(m_axi_awaddr),
      .awlen_i(m_axi_awlen),
      .awsize_i(m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awcache_i(m_axi_awcache),
      .awprot_i(m_axi_awprot),
      .wvalid_i(m_axi_wvalid),
      .wready_o(m_axi_wready),
      .wdata_i(m_axi_wdata),
      .wstrb_i(m_axi_wstrb),
      .wlast_i(m_axi_wlast),
      .bvalid_o(m_axi_bvalid),
      .bready_i(m_axi_bready),
      .bid_o(m_axi_bid),
      .bresp_o(m_axi_bresp),
      .errors_o(memory_errors),
      .bursts_o(memory_bursts)
  );

  tb_host #(
      .NumQubits(NumQubits)
  ) u_host (
      .clk_i(clk),
      .cycle_i(cycle),
      .rst_no(rst_n),
      .awvalid_o(s_axil_awvalid),
      .awready_i(s_axil_awready),
      .awaddr_o(s_axil_awaddr),
      .awprot_o(s_axil_awprot),
      .wvalid_o(s_axil_wvalid),
      .wready_i(s_axil_wready),
      .wdata_o(s_axil_wdata),
      .wstrb_o(s_axil_wstrb),
      .bvalid_i(s_axil_bvalid),
      .bready_o(s_axil_bready),
      .bresp_i(s_axil_bresp),
      .arvalid_o(s_axil_arvalid),
      .arready_i(s_axil_arready),
      .araddr_o(s_axil_araddr),
      .arprot_o(s_axil_arprot),
      .rvalid_i(s_axil_rvalid),
      .rready_o(s_axil_rready),
      .rdata_i(s_axil_rdata),
      .rresp_i(s_axil_rresp),
      .irq_i(irq),
      .errors_o(host_errors)
  );

  tb_cover #(
      .NumQubits(NumQubits)
  ) u_cover (
      .clk_i(clk),
      .rst_ni(rst_n),
      .awvalid_i(s_axil_awvalid),
      .awready_i(s_axil_awready),
      .awaddr_i(s_axil_awaddr),
      .wvalid_i(s_axil_wvalid),
      .wready_i(s_axil_wready),
      .wdata_i(s_axil_wdata),
      .bvalid_i(s_axil_bvalid),
      .bready_i(s_axil_bready),
      .bresp_i(s_axil_bresp),
      .m_awvalid_i(m_axi_awvalid),
      .m_awready_i(m_axi_awready),
      .m_awaddr_i(m_axi_awaddr),
      .m_awlen_i(m_axi_awlen),
      .m_wvalid_i(m_axi_wvalid),
      .m_wready_i(m_axi_wready),
      .m_wdata_i(m_axi_wdata),
      .m_bvalid_i(m_axi_bvalid),
      .m_bready_i(m_axi_bready),
      .m_bresp_i(m_axi_bresp),
      .arvalid_i(s_axil_arvalid),
      .arready_i(s_axil_arready),
      .araddr_i(s_axil_araddr),
      .rvalid_i(s_axil_rvalid),
      .rready_i(s_axil_rready),
      .rdata_i(s_axil_rdata),
      .rresp_i(s_axil_rresp),
      .drive_valid_i(drive_valid),
      .drive_pulse_i(drive_pulse),
      .drive_ready_i(drive_ready),
      .readout_valid_i(readout_valid),
      .readout_ready_i(readout_ready),
      .dec_valid_i(dec_tvalid),
      .dec_ready_i(dec_tready),
      .dec_kind_i(decoder_kind)
  );

  // Ports stay quiet from reset until the logic is out of it
  logic [1:0] release_count;
  logic in_reset;
  assign in_reset = !rst_n || release_count != 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= 2'd0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end

  // The first edge is skipped: a two-state simulator starts registers at random values, and a
  // synchronized reset that starts low has no edge to clear them before this clock
  always @(posedge clk) begin
    if (in_reset && cycle > -6) begin
      logic [5:0] outputs;
      outputs = {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                 m_axi_awvalid};
      if (outputs !== '0 || m_axi_wvalid !== 1'b0 || drive_valid !== '0 || readout_valid !== '0
          || irq !== 1'b0) begin
        port_errors++;
        $display("ERROR: ports active in reset at cycle %0d: axil %b awvalid/wvalid %b%b drive %h readout %h irq %b",
                 cycle, outputs[5:1], m_axi_awvalid, m_axi_wvalid, drive_valid, readout_valid, irq);
      end
    end
`ifdef NETLIST
    // Control outputs known from the first cycle out of reset
    if (!in_reset && $isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                                 s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, m_axi_bready, drive_valid,
                                 readout_valid, irq, dec_tvalid})) begin
      port_errors++;
      if (port_errors <= 20)
        $display("ERROR: unknown control output at cycle %0d: axil %b%b%b%b%b axi %b%b%b drive %b readout %b irq %b",
                 cycle, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                 m_axi_awvalid, m_axi_wvalid, m_axi_bready, drive_valid, readout_valid, irq);
    end
`endif
  end

  // Settings file: one name and value a line
  task automatic load_settings();
    string path;
    string name;
    longint value;
    int fd;
    path = {case_dir, "/settings.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%s %d\n", name, value) == 2) begin
      case (name)
        "max_cycles": max_cycles = value;
        "drain_cycles": drain_cycles = int'(value);
        "awready_percent": u_mem.awready_percent = int'(value);
        "wready_percent": u_mem.wready_percent = int'(value);
        "bdelay_max": u_mem.bdelay_max = int'(value);
        "error_burst": u_mem.error_burst = int'(value);
        "memory_seed": u_mem.seed = int'(value);
        "ring_base": u_mem.window_base = value;
        "ring_size": u_mem.window_size = value;
        "poll_gap_max": u_host.poll_gap_max = int'(value);
        "gap_check": u_host.gap_check = value != 0;
        default: $fatal(1, "unknown setting %s", name);
      endcase
    end
    $fclose(fd);
  endtask

  // Records held in the record FIFO, for the printed figures only. A netlist has no such name,
  // so its runs print no occupancy.
  int fifo_worst = 0;
`ifndef NETLIST
  always @(posedge clk) begin
    if (!in_reset && int'(dut.u_result_stream.u_fifo.reserved_q) > fifo_worst)
      fifo_worst = int'(dut.u_result_stream.u_fifo.reserved_q);
  end
`endif

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog: case %s still running at cycle %0d", case_dir, cycle);
      $fatal(1, "FAIL %s: watchdog", case_dir);
    end
  end

  initial begin
    int errors;
    string dump_file;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=<directory>");
    if ($value$plusargs("dump=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, tb_qcu);
    end
    load_settings();
    traces_requested = 1;
    wait (&traces_loaded);
    u_drive.load(case_dir);
    u_readout.load(case_dir);
    u_decoder.load(case_dir);
    u_qubit.load(case_dir);
    u_feedforward.load(case_dir);
    u_host.run_script(case_dir);
    if (u_host.gap_check) u_host.consumer_overflow_check();
    repeat (drain_cycles) @(posedge clk);

    errors = u_drive.missing() + u_readout.missing() + u_decoder.missing() + u_host.consumer_report();
    if (u_mem.most_in_flight > MaxBursts) begin
      errors++;
      $display("ERROR: %0d bursts in flight, at most %0d allowed", u_mem.most_in_flight, MaxBursts);
    end
    u_qubit.report();
    u_feedforward.report();
    errors += host_errors + memory_errors + drive_errors + readout_errors + u_qubit.errors
        + u_feedforward.errors + port_errors + decoder_errors;
    $display("case %s: %0d cycles, %0d triggers, %0d conditional checks, %0d bursts, %0d records",
             case_dir, cycle, drive_seen, qubit_checked, memory_bursts, u_host.records_checked);
    $display("readout: %0d depletion triggers, %0d met a low ready", readout_seen, readout_dropped);
    u_decoder.report();
    $display("stream: worst FIFO occupancy %0d, most bursts in flight %0d", fifo_worst,
             u_mem.most_in_flight);
    $display("stream: worst delivery %0d cycles (qubit %0d, shot %0d)", u_host.worst_delivery,
             u_host.worst_delivery_qubit, u_host.worst_delivery_shot);
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", case_dir, errors);
    $display("PASS %s", case_dir);
    $finish;
  end

endmodule
