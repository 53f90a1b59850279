// Unit testbench of aq_trace: random windows, halts, runs and host reads against a reference

module trace_tb;
  import aq_pkg::*;

  parameter int NumQubits = MAX_QUBITS;
  parameter int Entries = TRACE_ENTRIES;
  parameter int SampleWidth = DDC_WIDTH;
  parameter int SumWidth = TRACE_SUM_WIDTH;
  parameter int Runs = 200;
  parameter int FullCountLength = 8;

  localparam int HostAddrWidth = TRACE_ADDR_WIDTH;
  localparam longint SumMask = (longint'(1) << SumWidth) - 1;

  typedef logic [2*SampleWidth-1:0] sample_t;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   watchdog_cycles = 3000000;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_cycles);
    end
  end

  // Errors
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
      if (errors >= 20) begin
        $fatal(1, "too many errors");
      end
    end
  endfunction

  // Device under test
  sample_t       [    NumQubits-1:0] sample = '0;
  window_tag_t   [    NumQubits-1:0] tag = '0;
  cause_t        [    NumQubits-1:0] causes = '0;
  logic          [    NumQubits-1:0] flush = '0;
  trace_cfg_t                        cfg = '0;
  trace_status_t                     status;
  logic                              host_req = 1'b0;
  logic          [HostAddrWidth-1:0] host_addr = '0;
  logic          [     SumWidth-1:0] host_rdata;
  logic                              host_error;

  aq_trace #(
      .NUM_QUBITS  (NumQubits),
      .ENTRIES     (Entries),
      .SAMPLE_WIDTH(SampleWidth),
      .SUM_WIDTH   (SumWidth)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .sample_i    (sample),
      .tag_i       (tag),
      .causes_i    (causes),
      .flush_i     (flush),
      .cfg_i       (cfg),
      .status_o    (status),
      .host_req_i  (host_req),
      .host_addr_i (host_addr),
      .host_rdata_o(host_rdata),
      .host_error_o(host_error)
  );

  // Run settings that steer the window generator
  int run_length[2];
  bit run_active = 1'b0;
  bit run_halts = 1'b0;

  // Full-count run: the selected qubit sends back-to-back bin 0 windows of extreme samples. No
  // decimated sample exceeds 4 x 2048 x 32767 / 2^11 = 131,068 in magnitude.
  localparam int ExtremeSample = 131068;
  bit full_count = 1'b0;

  // Entries 0 to 3 of each group of eight take I at the top of the range and Q at the bottom, the
  // next four the reverse, so every lane of a word adds both signs
  function automatic sample_t extreme_sample(int index);
    int i_value;
    i_value = ((index % 8) < 4) ? ExtremeSample : -ExtremeSample;
    return {SampleWidth'(-i_value), SampleWidth'(i_value)};
  endfunction

  // Window generator: each qubit sends windows of its own, back to back or with gaps, and a halt
  // ends the window in its cycle and pauses the qubit for a while
  bit gen_open  [NumQubits];
  int gen_index [NumQubits];
  int gen_length[NumQubits];
  bit gen_capture[NumQubits];
  bit gen_bin   [NumQubits];
  int gen_gap   [NumQubits];
  int gen_pause [NumQubits];
  int gen_shown [NumQubits];
  int gen_shown_length[NumQubits];
  int halts_aimed = 0;
  int windows_sent = 0;
  int windows_aimed = 0;
  int aim_qubit = -1;
  int hold_qubit = -1;

  function automatic int pick_length(int q);
    if (run_active && q == int'(cfg.qubit) && $urandom_range(0, 19) != 0) begin
      return run_length[gen_bin[q]];
    end
    return $urandom_range(MIN_WINDOW, (Entries < 40) ? Entries : 40);
  endfunction

  function automatic sample_t random_sample();
    return sample_t'({$urandom(), $urandom()});
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NumQubits; q++) begin
        gen_open[q]  = 1'b0;
        gen_gap[q]   = $urandom_range(0, 20);
        gen_pause[q] = 0;
        gen_shown[q] = -1;
      end
      tag   = '0;
      flush = '0;
    end else begin
      for (int q = 0; q < NumQubits; q++) begin
        bit selected;
        bit halt;
        bit aimed;

        selected = q == int'(cfg.qubit);
        halt = (run_halts || !selected) && $urandom_range(0, selected ? 799 : 4999) == 0;
        // Halts aimed at the tap cycles of the first, second-to-last and last samples
        if (run_halts && selected && gen_shown[q] >= 0 &&
            (gen_shown[q] == 0 || gen_shown[q] >= gen_shown_length[q] - 2) &&
            $urandom_range(
                0, 29
            ) == 0) begin
          halt = 1'b1;
          halts_aimed++;
        end
        gen_shown[q] = -1;
        flush[q] = halt;
        tag[q] = '0;

        // Causes change now and then, mostly to none
        if ($urandom_range(0, 299) == 0) begin
          causes[q] = ($urandom_range(0, 2) == 0) ? cause_t'(CAUSE_WIDTH'($urandom())) : '0;
        end

        // A window aimed at the first tap cycles of an arm starts now, whatever its gap
        aimed = aim_qubit == q && !gen_open[q];
        if (hold_qubit == q && !gen_open[q] && !aimed) begin
          gen_gap[q] = (gen_gap[q] > 0) ? gen_gap[q] : 1;
        end
        if (aimed) begin
          gen_pause[q] = 0;
          gen_gap[q]   = 0;
          halt         = 1'b0;
          flush[q]     = 1'b0;
          windows_aimed++;
        end

        if (gen_pause[q] > 0) begin
          gen_pause[q]--;
        end else if (gen_open[q] || gen_gap[q] == 0) begin
          if (!gen_open[q]) begin
            gen_open[q]    = 1'b1;
            gen_index[q]   = 0;
            gen_capture[q] = $urandom_range(0, 9) < (selected ? 8 : 5);
            gen_bin[q]     = $urandom_range(0, 1);
            gen_length[q]  = pick_length(q);
            if (aimed) begin
              gen_capture[q] = 1'b1;
              gen_length[q]  = run_length[gen_bin[q]];
            end
            if (full_count && selected) begin
              gen_capture[q] = 1'b1;
              gen_bin[q]     = 1'b0;
              gen_length[q]  = FullCountLength;
            end
            windows_sent++;
          end
          // A halted window may or may not show its sample in the halt cycle
          if (!halt || $urandom_range(0, 1) == 0) begin
            tag[q].in_window     = 1'b1;
            tag[q].first         = gen_index[q] == 0;
            tag[q].last          = gen_index[q] == gen_length[q] - 1;
            tag[q].fault         = $urandom_range(0, 299) == 0;
            tag[q].index         = kernel_addr_t'(gen_index[q]);
            tag[q].length        = window_len_t'(gen_length[q]);
            tag[q].trace.capture = gen_capture[q];
            tag[q].trace.bin     = gen_bin[q];
            tag[q].tag.index     = 8'($urandom());
            sample[q]            = (full_count && selected) ? extreme_sample(gen_index[q]) :
                random_sample();
            gen_shown[q]         = gen_index[q];
            gen_shown_length[q]  = gen_length[q];
          end
          gen_index[q]++;
          if (gen_index[q] == gen_length[q]) begin
            gen_open[q] = 1'b0;
            if (full_count && selected) begin
              gen_gap[q] = 0;
            end else if (selected) begin
              case ($urandom_range(
                  0, 19
              ))
                0, 1, 2: gen_gap[q] = $urandom_range(4, 12);
                3, 4, 5, 6, 7: gen_gap[q] = $urandom_range(1, 3);
                default: gen_gap[q] = 0;
              endcase
            end else begin
              gen_gap[q] = $urandom_range(0, 30);
            end
          end
        end else begin
          gen_gap[q]--;
        end

        if (halt) begin
          gen_open[q]  = 1'b0;
          gen_pause[q] = $urandom_range(1, 30);
          gen_gap[q]   = 0;
        end
      end
    end
  end

  // Host reads: the queue is served one read per cycle, and random reads fill idle cycles
  logic [HostAddrWidth-1:0] read_queue[$];
  bit random_reads = 1'b0;

  function automatic logic [HostAddrWidth-1:0] window_address(int bin, int entry, int half);
    return HostAddrWidth'((bin << (TRACE_ENTRY_WIDTH + 1)) | (entry << 1) | half);
  endfunction

  always @(negedge clk) begin
    host_req = 1'b0;
    if (rst_n && read_queue.size() > 0) begin
      host_req  = 1'b1;
      host_addr = read_queue.pop_front();
    end else if (rst_n && random_reads && $urandom_range(0, 29) == 0) begin
      host_req = 1'b1;
      host_addr = window_address(
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 15
        ) == 0 ? $urandom_range(
            0, 1023
        ) : $urandom_range(
            0, Entries - 1
        ),
        $urandom_range(
            0, 1)
      );
    end
  end

  // Reference model, stepped at every clock edge with the inputs of the cycle that ends there.
  // The tap of a cycle holds what the down-converter gave in the cycle before.
  longint                          ref_sum             [2] [Entries][2];
  int                              ref_count           [2];
  int                              ref_length          [2];
  bit                              ref_invalid         [2];
  int                              ref_tainted         [2];
  int                              ref_skipped         [2];
  int                              ref_mismatch        [2];
  bit                              ref_armed = 1'b0;
  bit                              window_open = 1'b0;
  int                              window_qubit;
  int                              window_bin;
  int                              window_index;
  bit                              window_fault;
  int                              busy_last = -1;

  window_tag_t [    NumQubits-1:0] tap_tag;
  sample_t     [    NumQubits-1:0] tap_sample;
  cause_t      [    NumQubits-1:0] tap_causes;
  logic        [    NumQubits-1:0] tap_valid = '0;
  int                              tap_qubit = 0;
  logic                            read_pending = 1'b0;
  logic        [HostAddrWidth-1:0] read_addr;
  bit                              answer_due = 1'b0;
  bit                              answer_error;
  bit                              answer_check_data;
  logic        [HostAddrWidth-1:0] answer_addr;
  longint                          answer_data;

  // Statistics
  int                              captured = 0;
  int                              captured_at_arm = 0;
  int                              stopped = 0;
  int                              stopped_first = 0;
  int                              unseen = 0;
  int                              samples_added = 0;
  int                              reads_answered = 0;
  int                              reads_refused = 0;
  int                              reads_nonzero = 0;
  int                              done_cycles = 0;
  bit                              exact_sums = 1'b0;
  int                              exact_reads = 0;

  function automatic int saturate(int events);
    return (events >= (1 << TRACE_EVENT_WIDTH) - 1) ? events : events + 1;
  endfunction

  function automatic longint signed_sample(logic [SampleWidth-1:0] value);
    return longint'($signed(value));
  endfunction

  task automatic add_sample(int bin, int index, sample_t value);
    ref_sum[bin][index][0] += signed_sample(value[SampleWidth-1:0]);
    ref_sum[bin][index][1] += signed_sample(value[2*SampleWidth-1:SampleWidth]);
    samples_added++;
  endtask

  task automatic end_window();
    window_open = 1'b0;
    busy_last   = cycle + TRACE_ADD_DEPTH;
  endtask

  task automatic reference_step();
    bit arm_rise;
    bit busy;
    bit done;
    int count_now[2];
    int bin;
    int q;

    arm_rise = cfg.arm && !ref_armed;
    busy = window_open || cycle <= busy_last;
    for (int b = 0; b < 2; b++) begin
      count_now[b] = arm_rise ? 0 : ref_count[b];
    end
    done = cfg.arm && !busy && count_now[0] == int'(cfg.windows) &&
        (!cfg.two_bins || count_now[1] == int'(cfg.windows));
    if (done) begin
      done_cycles++;
    end

    // Status of this cycle
    check(status.armed == cfg.arm, "ARMED");
    check(status.busy == busy, $sformatf("BUSY %0d, expected %0d", status.busy, busy));
    check(status.done == done, $sformatf("DONE %0d, expected %0d", status.done, done));
    for (int b = 0; b < 2; b++) begin
      check(int'(status.bin[b].count) == ref_count[b], $sformatf(
            "bin %0d count %0d, expected %0d", b, status.bin[b].count, ref_count[b]));
      check(int'(status.bin[b].length) == ref_length[b], $sformatf(
            "bin %0d length %0d, expected %0d", b, status.bin[b].length, ref_length[b]));
      check(status.bin[b].invalid == ref_invalid[b], $sformatf("bin %0d INVALID", b));
      check(int'(status.bin[b].tainted) == ref_tainted[b], $sformatf(
            "bin %0d tainted %0d, expected %0d", b, status.bin[b].tainted, ref_tainted[b]));
      check(int'(status.bin[b].skipped) == ref_skipped[b], $sformatf(
            "bin %0d skipped %0d, expected %0d", b, status.bin[b].skipped, ref_skipped[b]));
      check(int'(status.bin[b].mismatch) == ref_mismatch[b], $sformatf(
            "bin %0d mismatch %0d, expected %0d", b, status.bin[b].mismatch, ref_mismatch[b]));
    end

    // Host answer decided in the last cycle
    check(host_error == (answer_due && answer_error), "host read error");
    // Sums are compared wrapped to their width, except in the full-count run, where a sum that
    // left the signed range would fail
    if (answer_due && answer_check_data && exact_sums) begin
      check(longint'($signed(host_rdata)) == answer_data, $sformatf(
            "host read of %03x gave %0d, expected %0d", answer_addr, $signed(host_rdata),
            answer_data));
      if (answer_data != 0) begin
        exact_reads++;
      end
    end else if (answer_due && answer_check_data) begin
      check(longint'(host_rdata) == (answer_data & SumMask), $sformatf(
            "host read of %03x gave %x, expected %x", answer_addr, host_rdata, answer_data & SumMask
            ));
      if (host_rdata != '0) begin
        reads_nonzero++;
      end
    end
    answer_due = 1'b0;

    // Host read decided in this cycle
    if (read_pending) begin
      int read_bin;
      int read_entry;
      int read_half;
      read_half = int'(read_addr[0]);
      read_entry = int'(read_addr[TRACE_ENTRY_WIDTH:1]);
      read_bin = int'(read_addr[TRACE_ENTRY_WIDTH+1]);
      answer_due = 1'b1;
      answer_addr = read_addr;
      answer_error = (cfg.arm && !done) || busy || ref_invalid[read_bin];
      if (answer_error) begin
        reads_refused++;
        answer_check_data = 1'b1;
        answer_data = 0;
      end else begin
        reads_answered++;
        if (read_entry >= ref_length[read_bin]) begin
          answer_check_data = 1'b1;
          answer_data = 0;
        end else begin
          answer_check_data = 1'b1;
          answer_data = ref_sum[read_bin][read_entry][read_half];
        end
      end
    end

    // An arm starts a new run
    if (arm_rise) begin
      for (int b = 0; b < 2; b++) begin
        ref_count[b] = 0;
        ref_length[b] = 0;
        ref_invalid[b] = 1'b0;
        ref_tainted[b] = 0;
        ref_skipped[b] = 0;
        ref_mismatch[b] = 0;
      end
    end

    // Window being added, or a test at a first sample of the selected qubit
    if (window_open) begin
      q = window_qubit;
      if (!tap_valid[q] || tap_tag[q].first || int'(tap_tag[q].index) != window_index) begin
        check(1'b0, $sformatf("testbench: window of qubit %0d lost its sample %0d", q, window_index
              ));
        end_window();
      end else begin
        add_sample(window_bin, window_index, tap_sample[q]);
        window_fault |= tap_tag[q].fault;
        if (tap_tag[q].last) begin
          if (window_fault) begin
            ref_tainted[window_bin] = saturate(ref_tainted[window_bin]);
          end
          end_window();
        end else if (flush[q]) begin
          ref_invalid[window_bin] = 1'b1;
          stopped++;
          end_window();
        end else begin
          window_index++;
        end
      end
    end else begin
      // The tap holds the qubit selected in the cycle before, so a window of a qubit selected
      // only now is never tested
      q = int'(cfg.qubit);
      if (q != tap_qubit && tap_valid[q] && tap_tag[q].first && tap_tag[q].trace.capture) begin
        unseen++;
      end
      if (q == tap_qubit && tap_valid[q] && tap_tag[q].first && tap_tag[q].trace.capture) begin
        bin = int'(tap_tag[q].trace.bin);
        if (cfg.arm && (bin == 0 || cfg.two_bins) && ref_count[bin] < int'(cfg.windows)) begin
          if ((tap_causes[q] & cfg.skip_mask) != '0) begin
            ref_skipped[bin] = saturate(ref_skipped[bin]);
          end else if (ref_count[bin] != 0 && ref_length[bin] != int'(tap_tag[q].length)) begin
            ref_mismatch[bin] = saturate(ref_mismatch[bin]);
          end else begin
            if (ref_count[bin] == 0) begin
              for (int n = 0; n < Entries; n++) begin
                ref_sum[bin][n][0] = 0;
                ref_sum[bin][n][1] = 0;
              end
            end
            ref_count[bin]++;
            ref_length[bin] = int'(tap_tag[q].length);
            captured++;
            if (arm_rise) begin
              captured_at_arm++;
            end
            window_open  = 1'b1;
            window_qubit = q;
            window_bin   = bin;
            window_index = 1;
            window_fault = tap_tag[q].fault;
            add_sample(bin, 0, tap_sample[q]);
            if (flush[q]) begin
              ref_invalid[bin] = 1'b1;
              stopped++;
              stopped_first++;
              end_window();
            end
          end
        end
      end
    end

    ref_armed = cfg.arm;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      reference_step();
    end
    // The tap of the next cycle, with this cycle's flush taken off
    for (int q = 0; q < NumQubits; q++) begin
      tap_valid[q] = rst_n && tag[q].in_window && !flush[q];
    end
    tap_tag      = tag;
    tap_sample   = sample;
    tap_causes   = causes;
    tap_qubit    = int'(cfg.qubit);
    read_pending = rst_n && host_req;
    read_addr    = host_addr;
  end

  // Host side: writes are checked against BUSY in their execute cycle and take effect in the next
  // The task works between a rising edge and the next falling one, where the generator has not
  // yet driven the cycle. An arm may aim a window of its qubit at T(0) = 3 (never tested) or
  // T(0) = 4 (the first that can be).
  task automatic write_cfg(trace_cfg_t value, bit aim = 1'b0);
    int aim_cycle;
    aim_cycle = aim ? $urandom_range(2, 3) : 0;
    // Keep the qubit's windows back until the aimed one
    if (aim) begin
      hold_qubit = int'(value.qubit);
      while (gen_open[hold_qubit]) begin
        @(negedge clk);
      end
    end
    do begin
      @(posedge clk);
      #0.5;
    end while (status.busy);
    if (aim_cycle == 2) begin
      aim_qubit = int'(value.qubit);
    end
    @(posedge clk);
    #0.5;
    cfg = value;
    if (aim_cycle == 3) begin
      aim_qubit = int'(value.qubit);
    end
    @(negedge clk);
    aim_qubit  = -1;
    hold_qubit = -1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Every entry of both bins up to a few past the longer length, each half
  task automatic sweep();
    int last;
    last = (ref_length[0] > ref_length[1]) ? ref_length[0] : ref_length[1];
    last = (last + 3 < Entries) ? last + 3 : Entries - 1;
    random_reads = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int n = 0; n <= last; n++) begin
        read_queue.push_back(window_address(b, n, 0));
        read_queue.push_back(window_address(b, n, 1));
      end
    end
    while (read_queue.size() > 0) begin
      @(negedge clk);
    end
    wait_cycles(3);
  endtask

  task automatic run(int index);
    trace_cfg_t settings;
    int budget;
    int disarm_at;
    int longest;

    // Lengths of the run's bins: mostly short windows, which stress the buffer
    for (int b = 0; b < 2; b++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 55 || Entries <= 9) begin
        run_length[b] = $urandom_range(MIN_WINDOW, (Entries < 9) ? Entries : 9);
      end else if (choice < 85 || Entries <= 64) begin
        run_length[b] = $urandom_range(10, (Entries < 64) ? Entries : 64);
      end else begin
        run_length[b] = $urandom_range(65, Entries);
      end
    end
    longest           = (run_length[0] > run_length[1]) ? run_length[0] : run_length[1];

    settings          = '0;
    settings.qubit    = qubit_id_t'($urandom_range(0, NumQubits - 1));
    settings.two_bins = $urandom_range(0, 2) != 0;
    if (longest > 64) begin
      settings.windows = TRACE_COUNT_WIDTH'($urandom_range(1, 3));
    end else if (longest > 9) begin
      settings.windows = TRACE_COUNT_WIDTH'($urandom_range(1, 10));
    end else begin
      settings.windows = TRACE_COUNT_WIDTH'($urandom_range(1, 100));
    end
    case ($urandom_range(
        0, 3
    ))
      0: settings.skip_mask = '0;
      1: settings.skip_mask = cause_t'(CAUSE_WIDTH'($urandom()));
      default: settings.skip_mask = cause_t'(7'b0001101);
    endcase

    // The settings go in with the arm or in a write of their own before it
    if ($urandom_range(0, 1) == 0) begin
      write_cfg(settings);
    end
    run_active = 1'b1;
    run_halts = $urandom_range(0, 1);
    settings.arm = 1'b1;
    write_cfg(settings, $urandom_range(0, 1) == 0);

    budget = 4000 + 40 * int'(settings.windows) * (longest + 12);
    disarm_at = ($urandom_range(0, 6) == 0) ? $urandom_range(10, budget / 2) : budget;
    random_reads = 1'b1;
    for (int t = 0; t < budget && !status.done && t < disarm_at; t++) begin
      @(negedge clk);
    end
    if (status.done) begin
      wait_cycles($urandom_range(0, 20));
    end

    settings.arm = 1'b0;
    write_cfg(settings);
    run_active = 1'b0;
    while (status.busy) begin
      @(negedge clk);
    end
    wait_cycles($urandom_range(0, 3));
    sweep();
    $display("trace_tb: run %0d qubit %0d N %0d lengths %0d/%0d two bins %0d: counts %0d/%0d",
             index, settings.qubit, settings.windows, run_length[0], run_length[1],
             settings.two_bins, ref_count[0], ref_count[1]);
  endtask

  // One bin to TRACE_MAX_WINDOWS back-to-back windows of the down-converter's extreme samples,
  // while the other qubits go on at random
  task automatic full_count_run();
    trace_cfg_t settings;
    int start;
    int budget;
    longint expected;

    settings           = '0;
    settings.qubit     = qubit_id_t'($urandom_range(0, NumQubits - 1));
    settings.windows   = TRACE_COUNT_WIDTH'(TRACE_MAX_WINDOWS);
    settings.skip_mask = '0;
    write_cfg(settings);

    // A window that opened before the switch would set the bin's length
    run_halts  = 1'b0;
    full_count = 1'b1;
    while (gen_open[settings.qubit]) begin
      @(negedge clk);
    end
    wait_cycles(2);

    budget = TRACE_MAX_WINDOWS * FullCountLength + 10000;
    watchdog_cycles += budget;
    start = cycle;
    settings.arm = 1'b1;
    write_cfg(settings);
    for (int t = 0; t < budget && !status.done; t++) begin
      @(negedge clk);
    end
    check(status.done == 1'b1, "full-count run reaches DONE");
    $display("trace_tb: full-count run qubit %0d length %0d: DONE after %0d cycles", settings.qubit,
             FullCountLength, cycle - start);
    check(ref_count[0] == TRACE_MAX_WINDOWS && ref_length[0] == FullCountLength &&
          !ref_invalid[0] && ref_mismatch[0] == 0 && ref_skipped[0] == 0,
          "full-count run fills bin 0 alone");

    // The reference must hold exactly N times each extreme sample
    for (int n = 0; n < FullCountLength; n++) begin
      sample_t value;
      value = extreme_sample(n);
      for (int half = 0; half < 2; half++) begin
        expected = longint'(TRACE_MAX_WINDOWS) *
            signed_sample(value[half*SampleWidth+:SampleWidth]);
        check(ref_sum[0][n][half] == expected, $sformatf(
              "reference sum of entry %0d half %0d is %0d, expected %0d", n, half,
              ref_sum[0][n][half], expected));
      end
    end

    settings.arm = 1'b0;
    write_cfg(settings);
    full_count = 1'b0;
    while (status.busy) begin
      @(negedge clk);
    end
    exact_sums = 1'b1;
    sweep();
    exact_sums = 1'b0;
    check(exact_reads == 2 * FullCountLength, $sformatf(
          "%0d extreme sums read back, expected %0d", exact_reads, 2 * FullCountLength));
    $display("trace_tb: full-count run: %0d windows, %0d tainted, %0d sums of +/-%0d read back",
             ref_count[0], ref_tainted[0], exact_reads, longint'(TRACE_MAX_WINDOWS) * ExtremeSample);
  endtask

  initial begin
    for (int q = 0; q < NumQubits; q++) begin
      causes[q] = '0;
    end
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(20);

    for (int r = 0; r < Runs; r++) begin
      run(r);
    end
    if (SampleWidth == DDC_WIDTH && SumWidth == TRACE_SUM_WIDTH) begin
      full_count_run();
    end

    $display("trace_tb: %0d windows sent, %0d captured (%0d in an arm cycle), %0d stopped",
             windows_sent, captured, captured_at_arm, stopped);
    $display("trace_tb: %0d halts aimed at a window's edges, %0d stopped at the first sample",
             halts_aimed, stopped_first);
    $display("trace_tb: %0d windows aimed at an arm, %0d whose qubit was selected too late",
             windows_aimed, unseen);
    $display("trace_tb: %0d samples added, %0d reads answered (%0d nonzero), %0d refused",
             samples_added, reads_answered, reads_nonzero, reads_refused);
    $display("trace_tb: %0d cycles, %0d of them DONE", cycle, done_cycles);
    check(captured > 0 && stopped_first > 0 && reads_nonzero > 0 && reads_refused > 0,
          "the run covers captures, halts, answered and refused reads");
    $display("trace_tb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "trace_tb FAILED");
    end
    $display("trace_tb PASSED");
    $finish;
  end

endmodule
