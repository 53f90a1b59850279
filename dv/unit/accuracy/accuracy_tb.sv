// Integrator and discriminator back to back against the model's samples and expected results
module accuracy_tb;
  import aq_pkg::*;

  localparam int unsigned NumQubits = 4;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned DrainCycles = 32;
  localparam int unsigned ReadWindow = 3;

  typedef struct {
    longint cycle;
    logic [IQ_WIDTH-1:0] i;
    logic [IQ_WIDTH-1:0] q;
    logic fault;
    logic [$bits(meas_tag_t)-1:0] tag;
    logic [1:0] state;
    logic [1:0] physical;
    window_len_t length;
  } expect_t;

  typedef struct {
    int qubit;
    kernel_word_t data;
    longint first;
    bit seen;
  } read_check_t;

  logic clk;
  logic rst_n = 1'b0;

  // Integrator inputs
  window_tag_t [NumQubits-1:0] kernel_tag;
  ddc_sample_t [NumQubits-1:0] sample;
  window_tag_t [NumQubits-1:0] tag;
  logic [NumQubits-1:0][INTEG_SHIFT_WIDTH-1:0] integ_shift;
  logic [NumQubits-1:0] flush;
  logic [NumQubits-1:0] host_req;
  logic host_we;
  kernel_addr_t host_addr;
  kernel_word_t host_wdata;
  kernel_word_t [NumQubits-1:0] host_rdata;

  // Integrator to discriminator
  logic [NumQubits-1:0] integ_valid;
  integ_result_t [NumQubits-1:0] integ_result;

  // Discriminator
  coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] coef_a;
  coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] coef_b;
  coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] coef_c;
  logic [NumQubits-1:0][THRESHOLD_SHIFT_WIDTH-1:0] disc_shift;
  qstate_e [NumQubits-1:0][2**$bits(qstate_e)-1:0] shelve_map;
  logic [NumQubits-1:0] disc_valid;
  result_t [NumQubits-1:0] disc_result;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  aq_integrator #(
      .NUM_QUBITS(NumQubits)
  ) integrator (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .kernel_tag_i  (kernel_tag),
      .sample_i      (sample),
      .tag_i         (tag),
      .shift_i       (integ_shift),
      .flush_i       (flush),
      .host_req_i    (host_req),
      .host_we_i     (host_we),
      .host_addr_i   (host_addr),
      .host_wdata_i  (host_wdata),
      .host_rdata_o  (host_rdata),
      .result_valid_o(integ_valid),
      .result_o      (integ_result)
  );

  aq_discriminator #(
      .NUM_QUBITS(NumQubits)
  ) discriminator (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .result_valid_i(integ_valid),
      .result_i      (integ_result),
      .coef_a_i      (coef_a),
      .coef_b_i      (coef_b),
      .coef_c_i      (coef_c),
      .shift_i       (disc_shift),
      .shelve_map_i  (shelve_map),
      .flush_i       (flush),
      .result_valid_o(disc_valid),
      .result_o      (disc_result)
  );

  expect_t expected_integ[NumQubits][$];
  expect_t expected_disc[NumQubits][$];
  read_check_t reads[$];
  longint cycle = 0;
  longint max_cycles = 1_000_000;
  int errors = 0;
  int integ_seen = 0;
  int disc_seen = 0;
  int reads_checked = 0;
  int capture_fd;

  // Cycle watchdog
  initial begin
    longint edges;
    edges = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1_000_000;
    forever begin
      @(posedge clk);
      edges++;
      if (edges > max_cycles) $fatal(1, "cycle watchdog: %0d cycles", edges);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic load_expected(input string path);
    int fd;
    int count;
    int unit;
    int qubit;
    expect_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", path);
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%d %d %d %h %h %d %h %d %d %d\n", unit, qubit, entry.cycle, entry.i,
                      entry.q, entry.fault, entry.tag, entry.state, entry.physical, entry.length);
      if (count != 10) break;
      if (qubit < 0 || qubit >= NumQubits) $fatal(1, "qubit %0d out of range in %s", qubit, path);
      if (unit == 0) expected_integ[qubit].push_back(entry);
      else expected_disc[qubit].push_back(entry);
    end
    $fclose(fd);
  endtask

  // Result check of one unit and qubit in this cycle
  task automatic check_result(input int unit, input int qubit, input logic valid,
                              input logic [IQ_WIDTH-1:0] i_value, input logic [IQ_WIDTH-1:0] q_value,
                              input logic fault, input logic [$bits(meas_tag_t)-1:0] meas,
                              input logic [1:0] state, input logic [1:0] physical,
                              input window_len_t length);
    expect_t head;
    string name;
    name = unit == 0 ? "integrator" : "discriminator";
    if ($isunknown(valid)) begin
      fail($sformatf("%s valid of qubit %0d unknown", name, qubit));
      return;
    end

    forever begin
      if (unit == 0 ? expected_integ[qubit].size() == 0 : expected_disc[qubit].size() == 0) break;
      head = unit == 0 ? expected_integ[qubit][0] : expected_disc[qubit][0];
      if (head.cycle >= cycle) break;
      fail($sformatf("%s qubit %0d: missing result due in cycle %0d (tag %0h)", name, qubit, head.cycle,
                     head.tag));
      if (unit == 0) void'(expected_integ[qubit].pop_front());
      else void'(expected_disc[qubit].pop_front());
    end

    if (!valid) return;
    if (unit == 0) integ_seen++;
    else disc_seen++;
    $fwrite(capture_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", unit, qubit, cycle,
            $signed(i_value), $signed(q_value), fault, meas, state, physical);
    if (head.cycle != cycle
        || (unit == 0 ? expected_integ[qubit].size() == 0 : expected_disc[qubit].size() == 0)) begin
      fail($sformatf("%s qubit %0d: unexpected result I %0d Q %0d tag %0h", name, qubit, $signed(i_value),
                     $signed(q_value), meas));
      return;
    end
    if (unit == 0) void'(expected_integ[qubit].pop_front());
    else void'(expected_disc[qubit].pop_front());
    if ($isunknown({i_value, q_value, fault, meas, state, physical}) || i_value !== head.i
        || q_value !== head.q || fault !== head.fault || meas !== head.tag
        || (unit == 1 && (state !== head.state || physical !== head.physical))) begin
      fail($sformatf("%s qubit %0d tag %0h: expected I %0d Q %0d fault %0b state %0d physical %0d, seen I %0d Q %0d fault %0b tag %0h state %0d physical %0d",
                     name, qubit, head.tag, $signed(head.i), $signed(head.q), head.fault, head.state,
                     head.physical, $signed(i_value), $signed(q_value), fault, meas, state, physical));
    end
    if (length !== head.length) begin
      fail($sformatf("%s qubit %0d tag %0h: length %0d, expected %0d", name, qubit, head.tag,
                     length, head.length));
    end
  endtask

  task automatic check_outputs();
    for (int qubit = 0; qubit < NumQubits; qubit++) begin
      check_result(0, qubit, integ_valid[qubit], integ_result[qubit].i, integ_result[qubit].q,
                   integ_result[qubit].adc_fault, integ_result[qubit].tag, 2'd0, 2'd0,
                   integ_result[qubit].length);
      check_result(1, qubit, disc_valid[qubit], disc_result[qubit].i, disc_result[qubit].q,
                   disc_result[qubit].adc_fault, disc_result[qubit].tag, disc_result[qubit].state,
                   disc_result[qubit].physical, disc_result[qubit].length);
    end

    // Host reads may answer in any of the three cycles after the request
    for (int n = reads.size() - 1; n >= 0; n--) begin
      if (cycle > reads[n].first + longint'(ReadWindow) - 1) begin
        if (!reads[n].seen) fail($sformatf("qubit %0d: host read never returned %08h", reads[n].qubit,
                                           reads[n].data));
        reads_checked++;
        reads.delete(n);
      end else if (host_rdata[reads[n].qubit] === reads[n].data) begin
        reads[n].seen = 1'b1;
      end
    end
  endtask

  task automatic idle_inputs();
    flush = '0;
    host_req = '0;
    host_we = 1'b0;
    host_addr = '0;
    host_wdata = '0;
    kernel_tag = '0;
    tag = '0;
    sample = '0;
  endtask

  // Stimulus
  // Each x line is one cycle. Outputs of the cycle are checked at its falling edge, then its inputs
  // are applied for the next rising edge. c lines change a qubit's configuration between cycles.
  initial begin
    string stimulus_path;
    string expected_path;
    string capture_path;
    string kind;
    int fd;
    int count;
    int qubit;
    int values[13];
    logic [31:0] flush_mask;
    logic [31:0] req_mask;
    logic [31:0] we;
    logic [31:0] address;
    logic [31:0] data;
    logic [$bits(window_tag_t)-1:0] ktag_bits;
    logic [$bits(window_tag_t)-1:0] tag_bits;
    logic [35:0] sample_bits;
    read_check_t read;
    logic [NumQubits-1:0][INTEG_SHIFT_WIDTH-1:0] next_integ_shift;
    coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] next_coef_a;
    coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] next_coef_b;
    coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] next_coef_c;
    logic [NumQubits-1:0][THRESHOLD_SHIFT_WIDTH-1:0] next_disc_shift;
    qstate_e [NumQubits-1:0][2**$bits(qstate_e)-1:0] next_shelve_map;

    if (!$value$plusargs("stimulus=%s", stimulus_path)) $fatal(1, "missing +stimulus=<file>");
    if (!$value$plusargs("expected=%s", expected_path)) $fatal(1, "missing +expected=<file>");
    if (!$value$plusargs("capture=%s", capture_path)) $fatal(1, "missing +capture=<file>");
    load_expected(expected_path);
    fd = $fopen(stimulus_path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", stimulus_path);
    capture_fd = $fopen(capture_path, "w");
    if (capture_fd == 0) $fatal(1, "cannot write %s", capture_path);

    idle_inputs();
    integ_shift = '0;
    disc_shift = '0;
    coef_a = '0;
    coef_b = '0;
    coef_c = '0;
    next_integ_shift = '0;
    next_disc_shift = '0;
    next_coef_a = '0;
    next_coef_b = '0;
    next_coef_c = '0;
    shelve_map = '0;
    next_shelve_map = '0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    while (!$feof(fd)) begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1) break;

      // Configuration takes effect with the next cycle line
      if (kind == "c") begin
        for (int n = 0; n < 13; n++) count = $fscanf(fd, "%d", values[n]);
        if (count != 1) $fatal(1, "short configuration line in %s", stimulus_path);
        qubit = values[0];
        next_integ_shift[qubit] = values[1][INTEG_SHIFT_WIDTH-1:0];
        for (int k = 0; k < NUM_BOUNDARIES; k++) begin
          next_coef_a[qubit][k] = coef_t'(values[2+k]);
          next_coef_b[qubit][k] = coef_t'(values[5+k]);
          next_coef_c[qubit][k] = coef_t'(values[8+k]);
        end
        next_disc_shift[qubit] = values[11][THRESHOLD_SHIFT_WIDTH-1:0];
        for (int j = 0; j < 2 ** $bits(qstate_e); j++) begin
          next_shelve_map[qubit][j] = qstate_e'(values[12][2*j+:2]);
        end
        continue;
      end
      if (kind != "x") $fatal(1, "unknown line kind '%s' in %s", kind, stimulus_path);

      count = $fscanf(fd, "%h %h %h %h %h", flush_mask, req_mask, we, address, data);
      if (count != 5) $fatal(1, "short cycle line in %s", stimulus_path);
      @(negedge clk);
      check_outputs();

      integ_shift = next_integ_shift;
      coef_a = next_coef_a;
      coef_b = next_coef_b;
      coef_c = next_coef_c;
      disc_shift = next_disc_shift;
      shelve_map = next_shelve_map;
      flush = flush_mask[NumQubits-1:0];
      host_req = req_mask[NumQubits-1:0];
      host_we = we[0];
      host_addr = address[KERNEL_ADDR_WIDTH-1:0];
      host_wdata = data;
      for (int n = 0; n < NumQubits; n++) begin
        count = $fscanf(fd, "%h %h %h", ktag_bits, tag_bits, sample_bits);
        if (count != 3) $fatal(1, "short cycle line in %s", stimulus_path);
        kernel_tag[n] = ktag_bits;
        tag[n] = tag_bits;
        sample[n] = sample_bits;
      end

      // A read carries the expected word in its data field
      if (req_mask != 0 && !we[0]) begin
        host_wdata = '0;
        for (int n = 0; n < NumQubits; n++) begin
          if (req_mask[n]) begin
            read.qubit = n;
            read.data = data;
            read.first = cycle + 1;
            read.seen = 1'b0;
            reads.push_back(read);
          end
        end
      end
      cycle++;
    end

    repeat (DrainCycles) begin
      @(negedge clk);
      check_outputs();
      idle_inputs();
      cycle++;
    end
    $fclose(fd);
    $fclose(capture_fd);

    for (int n = 0; n < NumQubits; n++) begin
      if (expected_integ[n].size() != 0 || expected_disc[n].size() != 0)
        fail($sformatf("qubit %0d: %0d integrator and %0d discriminator results never came", n,
                       expected_integ[n].size(), expected_disc[n].size()));
    end
    if (integ_seen == 0 || disc_seen == 0) fail("no results at all");
    $display("accuracy_tb: %0d cycles, %0d integrator and %0d discriminator results, %0d host reads, %0d errors",
             cycle, integ_seen, disc_seen, reads_checked, errors);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $finish;
  end

endmodule
