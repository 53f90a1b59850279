// Unit testbench of aq_result_stream with an AXI4 memory and a ring consumer

module stream_tb;
  import aq_pkg::*;
  import stream_tb_pkg::*;

  localparam int unsigned NumQubits = 16;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned QuietCycles = 64;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef logic [NumQubits-1:0] mask_t;
  typedef logic [AXI_ADDR_WIDTH-1:0] address_t;
  typedef logic [AXI_DATA_WIDTH-1:0] beat_t;

  // Clock, reset and cycle count
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  // Errors
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Software configuration
  logic               sw_enable = 1'b0;
  logic               sw_full_mode = 1'b0;
  address_t           sw_base = '0;
  logic        [ 4:0] sw_size_log2 = 5'd12;
  logic        [31:0] sw_tail = '0;
  stream_cfg_t        cfg;

  assign cfg = '{
          enable: sw_enable,
          full_mode: sw_full_mode,
          ring_base: sw_base,
          ring_size_log2: sw_size_log2,
          tail: sw_tail
      };

  // Device under test
  mask_t                               record_valid = '0;
  record_desc_t [       NumQubits-1:0] record = '0;
  logic                                drop;
  qubit_id_t                           drop_qubit;
  logic         [                31:0] head;
  logic                                stream_error;
  logic                                tail_error;
  logic                                busy;
  logic                                awvalid;
  logic                                awready = 1'b0;
  logic         [    AXI_ID_WIDTH-1:0] awid;
  address_t                            awaddr;
  logic         [                 7:0] awlen;
  logic         [                 2:0] awsize;
  logic         [                 1:0] awburst;
  logic                                wvalid;
  logic                                wready = 1'b0;
  beat_t                               wdata;
  logic         [AXI_DATA_WIDTH/8-1:0] wstrb;
  logic                                wlast;
  logic                                bvalid = 1'b0;
  logic                                bready;
  logic         [    AXI_ID_WIDTH-1:0] bid = '0;
  logic         [                 1:0] bresp = RespOkay;

  aq_result_stream #(
      .NUM_QUBITS(NumQubits)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .record_valid_i (record_valid),
      .record_i       (record),
      .drop_o         (drop),
      .drop_qubit_o   (drop_qubit),
      .head_o         (head),
      .error_o        (stream_error),
      .tail_error_o   (tail_error),
      .busy_o         (busy),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp)
  );

  // Random streams, one per side so that the sides do not steer each other
  int unsigned         seed = 1;
  stream_random        stimulus_random;
  stream_random        axi_random;

  // Ring as the consumer sees it for the current run
  logic                run_full = 1'b0;
  address_t            run_base = '0;
  logic         [31:0] run_size = 32'd4096;

  // Host memory by beat address, emptied where the consumer has read
  beat_t               memory              [address_t];

  // Stimulus

  record_desc_t        expected            [NumQubits] [$];
  longint              sent_cycle          [NumQubits] [$];
  int unsigned         sent_total = 0;

  // A reset counts up to one lru pulse per round, a plain measure one at most, other records none
  localparam int unsigned LruCountMax = 2 ** RETRY_WIDTH;
  int lru_forced = -1;

  function automatic logic [LRU_COUNT_WIDTH-1:0] lru_count_of(record_type_e kind,
                                                             logic [15:0] bits);
    case (kind)
      REC_RESET: return LRU_COUNT_WIDTH'(bits % (LruCountMax + 1));
      REC_MEASURE: return LRU_COUNT_WIDTH'(bits[0]);
      default: return '0;
    endcase
  endfunction

  function automatic record_desc_t random_record(int unsigned qubit);
    record_desc_t r;
    logic [31:0] high;
    logic [31:0] low;
    high           = stimulus_random.next();
    low            = stimulus_random.next();
    r.kind         = record_type_e'(stimulus_random.below(4));
    r.qubit        = qubit_id_t'(qubit);
    r.shot         = stimulus_random.next();
    r.timestamp    = {high[15:0], low};
    r.state        = qstate_e'(stimulus_random.below(4));
    r.herald_state = qstate_e'(stimulus_random.below(4));
    r.attempts     = ATTEMPT_WIDTH'(stimulus_random.below(16));
    r.leakage_seen = 1'(stimulus_random.below(2));
    r.heralded     = 1'(stimulus_random.below(2));
    r.causes       = cause_t'(stimulus_random.below(128));
    r.discard      = 1'(stimulus_random.below(2));
    r.i            = iq_t'(stimulus_random.next());
    r.q            = iq_t'(stimulus_random.next());
    // The LRU count, the shelved bit, the epoch and the tracking alarm come from bits that the
    // timestamp leaves unused, so the draws and with them the traffic of every phase stay as they
    // were before these fields existed. Only measure and reset records can be shelved.
    r.lru_count    = lru_count_of(r.kind, high[31:16]);
    r.shelved      = r.kind inside {REC_MEASURE, REC_RESET} && high[19];
    r.epoch        = track_epoch_t'(high[31:24]);
    r.track_alarm  = high[17];
    if (lru_forced >= 0) begin
      r.kind      = REC_RESET;
      r.lru_count = LRU_COUNT_WIDTH'(lru_forced);
    end
    return r;
  endfunction

  // One cycle of descriptors, one per qubit in the mask. Inputs change on the
  // falling edge so that no simulator can race them against the sampling edge.
  task automatic drive(input mask_t mask);
    @(negedge clk);
    for (int unsigned q = 0; q < NumQubits; q++) begin
      if (mask[q]) begin
        record_desc_t r;
        r = random_record(q);
        record[q] = r;
        expected[q].push_back(r);
        sent_cycle[q].push_back(longint'(cycle));
        sent_total++;
      end
    end
    record_valid = mask;
    @(posedge clk);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) drive('0);
  endtask

  // Random traffic where every qubit waits at least min_gap cycles between records
  int unsigned traffic_cycle = 0;
  int unsigned traffic_last[NumQubits];

  function automatic mask_t random_mask(input int unsigned chance, input int unsigned min_gap);
    mask_t mask = '0;
    traffic_cycle++;
    for (int unsigned q = 0; q < NumQubits; q++) begin
      if (traffic_cycle - traffic_last[q] >= min_gap && stimulus_random.percent(chance)) begin
        mask[q] = 1'b1;
        traffic_last[q] = traffic_cycle;
      end
    end
    return mask;
  endfunction

  task automatic random_traffic(input int unsigned cycles, input int unsigned chance,
                                input int unsigned min_gap);
    repeat (cycles) drive(random_mask(chance, min_gap));
    drive('0);
  endtask

  // Drop monitor

  int unsigned drops_reported       [NumQubits];
  int unsigned drops_total = 0;
  longint      first_drop_used = -1;
  int unsigned first_drop_sent = 0;

  always @(posedge clk) begin
    if (rst_n && drop) begin
      drops_reported[drop_qubit]++;
      drops_total++;
      if (first_drop_used < 0) begin
        first_drop_used = longint'(32'(head - sw_tail));
        first_drop_sent = sent_total;
      end
    end
  end

  // Records held in the FIFO and bursts planned but not answered
  int unsigned fifo_max = 0;
  int unsigned flight_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_dut.u_fifo.reserved_q) > fifo_max) begin
        fifo_max = int'(u_dut.u_fifo.reserved_q);
      end
      if (int'(u_dut.u_writer.outstanding) > flight_max) begin
        flight_max = int'(u_dut.u_writer.outstanding);
      end
    end
  end

  // Software consumer

  logic               consumer_on = 1'b0;
  int unsigned        consumer_rate = 1;
  logic        [31:0] consumer_tail = '0;
  int unsigned        records_seen = 0;
  int unsigned        shelved_seen = 0;
  longint             last_arrival = 0;
  logic        [23:0] next_sequence = '0;
  longint             delivery_max = 0;
  longint             gaps_total = 0;
  int unsigned        skipped                   [NumQubits];
  bit                 drops_forbidden = 1'b0;
  // Software tail written apart from the consumer, and where a tail error is expected
  bit                 tail_override_on = 1'b0;
  logic        [31:0] tail_override = '0;
  bit                 tail_error_allowed = 1'b0;

  function automatic beat_t read_beat(address_t address);
    beat_t value;
    if (!memory.exists(address)) begin
      fail($sformatf("consumer reads beat 0x%0h that was never written", address));
      return '0;
    end
    value = memory[address];
    memory.delete(address);
    return value;
  endfunction

  function automatic bit same_record(record_desc_t a, record_desc_t b, bit full);
    return a.kind == b.kind && a.qubit == b.qubit && a.shot == b.shot
        && a.timestamp == b.timestamp && a.state == b.state && a.herald_state == b.herald_state
        && a.attempts == b.attempts && a.leakage_seen == b.leakage_seen
        && a.heralded == b.heralded && a.causes == b.causes && a.discard == b.discard
        && (!full || (a.i == b.i && a.q == b.q && a.lru_count == b.lru_count
                      && a.shelved == b.shelved && a.epoch == b.epoch
                      && a.track_alarm == b.track_alarm));
  endfunction

  function automatic void check_record(beat_t first, beat_t second, bit full);
    logic [31:0] word[4];
    logic [23:0] sequence_number;
    logic [23:0] gap;
    record_desc_t r;
    bit found;
    int unsigned q;

    for (int w = 0; w < 4; w++) begin
      word[w] = first[32*w+:32];
    end
    sequence_number = word[0][23:0];
    // Beat 1 word 2 holds the LRU count in [3:0], the shelved bit in [4], the epoch in [15:8] and
    // the tracking alarm in [16], and its other bits and word 3 are reserved
    if (full && (second[127:96] != '0 || second[95:81] != '0 || second[71:69] != '0)) begin
      fail($sformatf("reserved bits of beat 1 words 2 and 3 set: %08h %08h", second[127:96],
                     second[95:64]));
    end

    r.causes       = cause_t'(word[0][30:24]);
    r.heralded     = word[0][31];
    r.shot         = word[1];
    r.timestamp    = {word[3][15:0], word[2]};
    r.qubit        = word[3][19:16];
    r.kind         = record_type_e'(word[3][21:20]);
    r.state        = qstate_e'(word[3][23:22]);
    r.herald_state = qstate_e'(word[3][25:24]);
    r.attempts     = word[3][29:26];
    r.leakage_seen = word[3][30];
    r.discard      = word[3][31];
    r.i            = full ? iq_t'(second[31:0]) : '0;
    r.q            = full ? iq_t'(second[63:32]) : '0;
    r.lru_count    = full ? second[64+:LRU_COUNT_WIDTH] : '0;
    r.shelved      = full ? second[68] : 1'b0;
    r.epoch        = full ? second[72+:TRACK_EPOCH_WIDTH] : '0;
    r.track_alarm  = full ? second[80] : 1'b0;

    // Sequence numbers step by one plus the drops in between
    gap            = sequence_number - next_sequence;
    if (gap >= 24'h80_0000) begin
      fail($sformatf("sequence number %0d follows %0d", sequence_number, next_sequence - 1'b1));
    end else begin
      if (gap != 0 && drops_forbidden) begin
        fail($sformatf("gap of %0d before sequence number %0d", gap, sequence_number));
      end
      gaps_total += longint'(gap);
    end
    next_sequence = sequence_number + 1'b1;

    // Once and in order per qubit
    q = int'(r.qubit);
    found = 1'b0;
    while (expected[q].size() > 0) begin
      record_desc_t candidate;
      longint sent;
      candidate = expected[q].pop_front();
      sent = sent_cycle[q].pop_front();
      if (same_record(candidate, r, full)) begin
        found = 1'b1;
        if (longint'(cycle) - sent > delivery_max) begin
          delivery_max = longint'(cycle) - sent;
        end
        break;
      end
      skipped[q]++;
      if (drops_forbidden) begin
        fail($sformatf("record of qubit %0d missing before sequence number %0d", q, sequence_number
             ));
      end
    end
    if (!found) begin
      fail($sformatf(
           "record %0d of qubit %0d was never sent or came out of order", sequence_number, q));
    end
    records_seen++;
    if (full && r.shelved) begin
      shelved_seen++;
    end
    last_arrival = longint'(cycle);
  endfunction

  always @(posedge clk) begin
    if (rst_n && consumer_on) begin
      for (int unsigned n = 0; n < consumer_rate; n++) begin
        logic [31:0] record_bytes;
        logic [31:0] used;
        record_bytes = run_full ? 32'd32 : 32'd16;
        used = head - consumer_tail;
        if (used > run_size) begin
          fail($sformatf("head 0x%0h is more than a ring ahead of tail 0x%0h", head, consumer_tail
               ));
        end else if (used >= record_bytes) begin
          address_t address;
          beat_t first;
          beat_t second;
          address = run_base | address_t'(32'(consumer_tail & (run_size - 1)));
          first   = read_beat(address);
          second  = run_full ? read_beat(address + address_t'(BeatBytes)) : '0;
          check_record(first, second, run_full);
          consumer_tail += record_bytes;
        end
      end
    end
    sw_tail <= tail_override_on ? tail_override : consumer_tail;
  end

  // AXI4 slave memory

  typedef struct packed {
    address_t   address;
    logic [7:0] length;
  } address_beat_t;

  typedef struct packed {
    longint unsigned due;
    longint unsigned last_beat;
    address_t        address;
    logic [7:0]      length;
    logic [1:0]      response;
  } response_t;

  int unsigned                        aw_ready_chance = 100;
  int unsigned                        w_ready_chance = 100;
  int unsigned                        b_delay_low = 0;
  int unsigned                        b_delay_high = 0;
  int                                 fail_countdown = -1;
  logic            [             1:0] fail_response = RespSlverr;
  // Responses of the next bursts in order, and how many responses may still be sent (-1: any)
  logic            [             1:0] response_script            [$];
  int                                 b_allow = -1;

  address_beat_t                      address_queue              [$];
  logic            [AXI_DATA_WIDTH:0] data_queue                 [$];
  longint unsigned                    last_beat_queue            [$];
  response_t                          response_queue             [$];
  beat_t                              response_data              [$];
  longint unsigned                    last_due = 0;

  logic            [            31:0] issue_expected = '0;
  logic            [            31:0] head_expected = '0;
  logic            [            31:0] head_acknowledged = '0;
  bit                                 restart_pending = 1'b0;
  bit                                 slave_failed = 1'b0;
  longint unsigned                    failure_cycle = 0;
  int unsigned                        outstanding = 0;
  int unsigned                        outstanding_max = 0;
  longint unsigned                    latency_max = 0;
  int unsigned                        bursts_total = 0;
  int unsigned                        beats_total = 0;
  int unsigned                        disabled_cycles = 0;
  logic                               awvalid_before = 1'b0;
  logic                               aw_waiting = 1'b0;
  address_beat_t                      aw_before;
  logic                               w_waiting = 1'b0;
  logic            [AXI_DATA_WIDTH:0] w_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Head and busy as the memory saw the responses. The stream registers a response at the
      // port and moves head in the cycle after, so head shows a response two cycles after bvalid.
      if (restart_pending && head == '0) begin
        restart_pending   = 1'b0;
        head_expected     = '0;
        head_acknowledged = '0;
        issue_expected    = '0;
        slave_failed      = 1'b0;
      end
      if (!restart_pending && head != head_acknowledged) begin
        fail($sformatf("head 0x%0h, acknowledged bytes 0x%0h", head, head_acknowledged));
      end
      head_acknowledged = head_expected;
      if (outstanding != 0 && !busy) begin
        fail("busy is low while bursts are outstanding");
      end
      disabled_cycles = sw_enable ? 0 : disabled_cycles + 1;
      if (tail_error && !tail_error_allowed) begin
        fail("tail error without a misplaced tail");
      end

      // Handshakes held with stable payload
      if (aw_waiting && (!awvalid || {awaddr, awlen} != aw_before)) begin
        fail("write address changed or dropped before awready");
      end
      if (w_waiting && (!wvalid || {wlast, wdata} != w_before)) begin
        fail("write data changed or dropped before wready");
      end
      aw_waiting = awvalid && !awready;
      aw_before  = {awaddr, awlen};
      w_waiting  = wvalid && !wready;
      w_before   = {wlast, wdata};

      // No new burst once disabled or after a failed response. A burst planned in the cycle of
      // the failed response is still issued, because the stream takes the response a cycle later.
      if (awvalid && !awvalid_before) begin
        if (disabled_cycles >= 3) begin
          fail("burst issued while the stream is disabled");
        end
        if (slave_failed && cycle > failure_cycle + 1) begin
          fail("burst issued after a failed response");
        end
      end
      awvalid_before = awvalid;

      // Address channel
      if (awvalid && awready) begin
        logic [31:0] bytes;
        logic [31:0] offset;
        bytes  = (32'(awlen) + 1) * BeatBytes;
        offset = 32'(awaddr - run_base);
        if (awid != '0 || awsize != 3'd4 || awburst != 2'b01 || awlen > 8'd15) begin
          fail($sformatf("burst id %0d size %0d type %0d length %0d", awid, awsize, awburst, awlen
               ));
        end
        if (32'(awaddr[11:0]) + bytes > 32'd4096) begin
          fail($sformatf("burst at 0x%0h of %0d bytes crosses 4 KB", awaddr, bytes));
        end
        if (awaddr < run_base || offset + bytes > run_size) begin
          fail($sformatf("burst at 0x%0h of %0d bytes leaves the ring", awaddr, bytes));
        end
        if (offset != (issue_expected & (run_size - 1))) begin
          fail($sformatf(
               "burst at ring offset 0x%0h, expected 0x%0h", offset, issue_expected & (run_size - 1)
               ));
        end
        if (run_full && awlen[0] != 1'b1) begin
          fail("burst splits a full record");
        end
        issue_expected += bytes;
        if (issue_expected - sw_tail > run_size) begin
          fail($sformatf(
               "burst ends 0x%0h past tail 0x%0h, more than the ring", issue_expected, sw_tail));
        end
        address_queue.push_back('{address: awaddr, length: awlen});
        outstanding++;
        bursts_total++;
        if (outstanding > outstanding_max) begin
          outstanding_max = outstanding;
        end
      end

      // Data channel
      if (wvalid && wready) begin
        if (wstrb != '1) begin
          fail("write strobes are not all set");
        end
        data_queue.push_back({wlast, wdata});
        if (wlast) begin
          last_beat_queue.push_back(cycle);
        end
        beats_total++;
      end

      // Bursts whose address and data are both in
      while (address_queue.size() > 0 && data_queue.size() > int'(address_queue[0].length)) begin
        address_beat_t burst;
        response_t entry;
        logic [1:0] response;
        burst = address_queue.pop_front();
        for (int unsigned b = 0; b <= 32'(burst.length); b++) begin
          logic [AXI_DATA_WIDTH:0] beat;
          beat = data_queue.pop_front();
          if (beat[AXI_DATA_WIDTH] != (b == 32'(burst.length))) begin
            fail($sformatf("wlast wrong on beat %0d of a %0d-beat burst", b, burst.length + 1));
          end
          response_data.push_back(beat[AXI_DATA_WIDTH-1:0]);
        end
        response = RespOkay;
        if (response_script.size() > 0) begin
          response = response_script.pop_front();
        end else if (fail_countdown == 0) begin
          response = fail_response;
        end
        if (fail_countdown >= 0) begin
          fail_countdown--;
        end
        // The delay counts from the last beat, and the response never comes before the address
        entry.last_beat = last_beat_queue.pop_front();
        entry.due = entry.last_beat + longint'(axi_random.range(b_delay_low, b_delay_high));
        if (entry.due < cycle) begin
          entry.due = cycle;
        end
        if (entry.due < last_due) begin
          entry.due = last_due;
        end
        last_due = entry.due;
        entry.address = burst.address;
        entry.length = burst.length;
        entry.response = response;
        response_queue.push_back(entry);
      end

      // Response channel, writes land in memory with their OKAY
      if (bvalid && bready) begin
        response_t entry;
        entry = response_queue.pop_front();
        for (int unsigned b = 0; b <= 32'(entry.length); b++) begin
          beat_t beat;
          address_t address;
          beat = response_data.pop_front();
          address = entry.address + address_t'(b * BeatBytes);
          if (entry.response == RespOkay) begin
            if (memory.exists(address)) begin
              fail($sformatf("beat 0x%0h overwritten before the consumer read it", address));
            end
            memory[address] = beat;
          end
        end
        if (cycle - entry.last_beat > latency_max) begin
          latency_max = cycle - entry.last_beat;
        end
        if (entry.response != RespOkay) begin
          slave_failed  = 1'b1;
          failure_cycle = cycle;
        end else if (!slave_failed) begin
          head_expected += (32'(entry.length) + 1) * BeatBytes;
        end
        outstanding--;
      end
      if (!bvalid || bready) begin
        if (response_queue.size() > 0 && response_queue[0].due <= cycle && b_allow != 0) begin
          bvalid <= 1'b1;
          bresp  <= response_queue[0].response;
          if (b_allow > 0) begin
            b_allow--;
          end
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= axi_random.percent(aw_ready_chance);
      wready  <= axi_random.percent(w_ready_chance);
    end
  end

  // Phase helpers

  task automatic wait_quiet(input string phase, input int unsigned limit = 20000);
    int unsigned calm = 0;
    int unsigned waited = 0;
    while (calm < QuietCycles) begin
      @(posedge clk);
      waited++;
      if (!busy && !awvalid && !wvalid && !drop && record_valid == '0
          && (!sw_enable || consumer_tail == head)) begin
        calm++;
      end else begin
        calm = 0;
      end
      if (waited > limit) begin
        fail($sformatf("%s: stream did not settle in %0d cycles", phase, limit));
        return;
      end
    end
  endtask

  task automatic wait_idle_bus(input string phase);
    int unsigned waited = 0;
    while (busy || awvalid || wvalid) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("%s: bursts did not drain", phase));
        return;
      end
    end
  endtask

  // Stop, let the bursts drain and start a fresh ring
  task automatic start_ring(input bit full, input address_t base, input int unsigned size_log2);
    @(negedge clk);
    sw_enable = 1'b0;
    repeat (4) @(posedge clk);
    wait_idle_bus("restart");
    // The consumer takes what was acknowledged before the ring starts over
    while (consumer_on && consumer_tail != head) begin
      @(posedge clk);
    end
    consumer_on = 1'b0;
    @(posedge clk);
    memory.delete();
    run_full = full;
    run_base = base;
    run_size = 32'd1 << size_log2;
    consumer_tail = '0;
    @(negedge clk);
    sw_full_mode = full;
    sw_base = base;
    sw_size_log2 = 5'(size_log2);
    restart_pending = 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    sw_enable = 1'b1;
    while (restart_pending) begin
      @(posedge clk);
    end
    consumer_on = 1'b1;
  endtask

  task automatic set_axi(input int unsigned aw_chance, input int unsigned w_chance,
                         input int unsigned delay_low, input int unsigned delay_high);
    aw_ready_chance = aw_chance;
    w_ready_chance  = w_chance;
    b_delay_low     = delay_low;
    b_delay_high    = delay_high;
  endtask

  // Close a phase: a last record makes every counted drop visible as a gap
  typedef enum int {
    DROPS_NONE,
    DROPS_SOME,
    DROPS_ANY
  } drops_e;

  task automatic finish_phase(input string phase, input drops_e drops_expected);
    wait_quiet(phase);
    drive(mask_t'(1));
    drive('0);
    wait_quiet(phase);
    for (int unsigned q = 0; q < NumQubits; q++) begin
      skipped[q] += expected[q].size();
      expected[q].delete();
      sent_cycle[q].delete();
      if (skipped[q] != drops_reported[q]) begin
        fail($sformatf(
             "%s: qubit %0d lost %0d records but reported %0d drops",
             phase,
             q,
             skipped[q],
             drops_reported[q]
             ));
      end
    end
    if (gaps_total != longint'(drops_total)) begin
      fail($sformatf("%s: sequence gaps add up to %0d, drops to %0d", phase, gaps_total, drops_total
           ));
    end
    if (drops_expected == DROPS_SOME && drops_total == 0) begin
      fail($sformatf("%s: no drop although the ring was full", phase));
    end
    if (drops_expected == DROPS_NONE && drops_total != 0) begin
      fail($sformatf("%s: %0d drops", phase, drops_total));
    end
    $display("phase %s: records %6d  drops %5d  bursts %5d  beats %6d  outstanding max %0d", phase,
             records_seen, drops_total, bursts_total, beats_total, outstanding_max);
    records_seen = 0;
    drops_total = 0;
    gaps_total = 0;
    bursts_total = 0;
    beats_total = 0;
    outstanding_max = 0;
    first_drop_used = -1;
    drops_forbidden = 1'b0;
    for (int unsigned q = 0; q < NumQubits; q++) begin
      skipped[q] = 0;
      drops_reported[q] = 0;
    end
  endtask

  // Phases

  task automatic phase_random(input bit full, input int unsigned size_log2);
    string name;
    name = full ? "random_full" : "random_state";
    set_axi(60, 70, 0, 12);
    start_ring(full, full ? 40'h00_8000_6000 : 40'h12_3456_7000, size_log2);
    drops_forbidden = 1'b1;
    random_traffic(3000, full ? 1 : 3, 4);
    finish_phase(name, DROPS_NONE);
  endtask

  // Every qubit sends two records back to back
  task automatic phase_pairs();
    set_axi(80, 80, 0, 8);
    start_ring(1'b0, 40'h00_0004_0000, 14);
    drops_forbidden = 1'b1;
    drive('1);
    drive('1);
    idle(100);
    for (int unsigned q = 0; q < NumQubits + 1; q++) begin
      mask_t mask = '0;
      if (q < NumQubits) begin
        mask[q] = 1'b1;
      end
      if (q > 0) begin
        mask[q-1] = 1'b1;
      end
      drive(mask);
    end
    idle(100);
    // Shuffled starts within 16 cycles
    begin
      int unsigned start[NumQubits];
      for (int unsigned q = 0; q < NumQubits; q++) begin
        start[q] = stimulus_random.below(15);
      end
      for (int unsigned c = 0; c < 16; c++) begin
        mask_t mask = '0;
        for (int unsigned q = 0; q < NumQubits; q++) begin
          mask[q] = c == start[q] || c == start[q] + 1;
        end
        drive(mask);
      end
    end
    drive('0);
    finish_phase("pairs", DROPS_NONE);
  endtask

  // Resets with every LRU count from 0 to 8, in full mode and then in states-only mode, where
  // each record keeps its 16 bytes and carries no count
  task automatic phase_lru(input bit full);
    int unsigned record_bytes;
    record_bytes = full ? 32 : 16;
    set_axi(100, 100, 0, 4);
    start_ring(full, 40'h00_0020_0000, 12);
    drops_forbidden = 1'b1;
    for (int count = 0; count <= LruCountMax; count++) begin
      mask_t mask = '0;
      mask[count] = 1'b1;
      lru_forced = count;
      drive(mask);
    end
    lru_forced = -1;
    drive('0);
    wait_quiet(full ? "lru_full" : "lru_states");
    if (head != 32'((LruCountMax + 1) * record_bytes)) begin
      fail($sformatf("lru: %0d records took 0x%0h bytes of the ring", LruCountMax + 1, head));
    end
    finish_phase(full ? "lru_full" : "lru_states", DROPS_NONE);
  endtask

  // 16 full records every 266 cycles with wready on a quarter of the cycles
  task automatic phase_throughput();
    localparam int unsigned Period = 266;
    localparam int unsigned Periods = 40;
    longint worst = 0;
    longint total = 0;
    set_axi(50, 25, 0, 40);
    start_ring(1'b1, 40'h00_0010_0000, 16);
    drops_forbidden = 1'b1;
    for (int unsigned p = 0; p < Periods; p++) begin
      longint began;
      int unsigned seen_before;
      began = longint'(cycle);
      seen_before = records_seen;
      drive('1);
      for (int unsigned c = 1; c < Period; c++) begin
        drive('0);
      end
      if (records_seen - seen_before != NumQubits) begin
        fail($sformatf(
             "throughput: period %0d delivered %0d of 16 records", p, records_seen - seen_before));
      end
      if (last_arrival - began > worst) begin
        worst = last_arrival - began;
      end
      total += last_arrival - began;
    end
    $display(
        "throughput: 16 full records per %0d cycles at 25%% wready, worst %0d cycles, mean %0d",
        Period, worst, total / longint'(Periods));
    finish_phase("throughput", DROPS_NONE);
  endtask

  // Every qubit sends one record each period, all in the same cycle or each at its own offset,
  // while the memory takes a W beat on a w_chance share of cycles and answers each burst within
  // delay_max cycles of its last beat. Within the specified load nothing may drop, the FIFO keeps
  // half its entries free and a burst slot stays free. Past it, every drop must show as a gap of
  // its own.
  localparam int unsigned LoadPeriod = 266;
  localparam int unsigned ResponseLimit = 256;

  task automatic phase_load(input string name, input bit full, input bit together,
                            input int unsigned w_chance, input int unsigned delay_max,
                            input int unsigned periods, input bit within_target);
    int unsigned offset[NumQubits];
    int unsigned sent_before;
    int unsigned ring_bytes;
    int unsigned drops;
    string summary;
    set_axi(50, w_chance, 0, delay_max - 1);
    start_ring(full, 40'h00_0800_0000, 12);
    drops_forbidden = within_target;
    sent_before = sent_total;
    for (int unsigned q = 0; q < NumQubits; q++) begin
      offset[q] = together ? 0 : stimulus_random.below(LoadPeriod);
    end
    fifo_max = 0;
    flight_max = 0;
    latency_max = 0;
    delivery_max = 0;

    for (int unsigned p = 0; p < periods; p++) begin
      for (int unsigned c = 0; c < LoadPeriod; c++) begin
        mask_t mask = '0;
        for (int unsigned q = 0; q < NumQubits; q++) begin
          mask[q] = c == offset[q];
        end
        drive(mask);
      end
    end
    drive('0);
    wait_quiet(name);

    ring_bytes = (sent_total - sent_before) * (full ? 32 : 16);
    drops = drops_total;
    summary = $sformatf(
        "%s: %0d periods, %0d records, %0d drops, sequence gaps %0d, ring passes %0d",
        name,
        periods,
        sent_total - sent_before,
        drops,
        gaps_total,
        ring_bytes / run_size
    );
    summary = {
      summary,
      $sformatf(
          ", FIFO max %0d of %0d, bursts in flight max %0d of %0d",
          fifo_max,
          RECORD_FIFO_DEPTH,
          flight_max,
          STREAM_MAX_BURSTS
      )
    };
    summary = {
      summary,
      $sformatf(", response max %0d cycles, delivery max %0d cycles", latency_max, delivery_max)
    };
    $display("%s", summary);
    if (latency_max > longint'(delay_max)) begin
      fail($sformatf("%s: a response came %0d cycles after its last beat", name, latency_max));
    end
    if (latency_max < longint'(delay_max - delay_max / 16)) begin
      fail($sformatf(
           "%s: responses took %0d cycles at most, short of %0d", name, latency_max, delay_max));
    end
    if (ring_bytes < 8 * run_size) begin
      fail($sformatf("%s: the ring wrapped fewer than 8 times", name));
    end
    if (within_target && fifo_max > RECORD_FIFO_DEPTH / 2) begin
      fail($sformatf("%s: %0d records held, more than half the FIFO", name, fifo_max));
    end
    if (within_target && flight_max >= STREAM_MAX_BURSTS) begin
      fail($sformatf("%s: every burst slot was taken", name));
    end
    if (within_target && records_seen != sent_total - sent_before) begin
      fail($sformatf(
           "%s: %0d of %0d records delivered", name, records_seen, sent_total - sent_before));
    end
    finish_phase(name, within_target ? DROPS_NONE : DROPS_SOME);
  endtask

  // One record every cycle with a ready memory
  task automatic phase_saturate(input bit full);
    localparam int unsigned Cycles = 3000;
    longint began;
    int unsigned step;
    string name;
    name = full ? "saturate_ful" : "saturate_st";
    step = full ? 2 : 1;
    set_axi(100, 100, 2, 8);
    start_ring(full, 40'h00_0100_0000, 15);
    drops_forbidden = 1'b1;
    began = longint'(cycle);
    for (int unsigned c = 0; c < Cycles; c++) begin
      mask_t mask = '0;
      if (c % step == 0) begin
        mask[(c/step)%NumQubits] = 1'b1;
      end
      drive(mask);
    end
    drive('0);
    wait_quiet(name);
    $display("%s: %0d records in %0d cycles, %0.3f records per cycle", name, Cycles / step,
             last_arrival - began, real'(Cycles / step) / real'(last_arrival - began));
    finish_phase(name, DROPS_NONE);
  endtask

  // Long responses keep many bursts in flight
  task automatic phase_outstanding();
    set_axi(100, 100, 40, 60);
    start_ring(1'b0, 40'h00_0200_0000, 16);
    random_traffic(1500, 5, 4);
    if (outstanding_max < 4) begin
      fail($sformatf("outstanding: only %0d bursts were in flight", outstanding_max));
    end
    finish_phase("outstanding", DROPS_ANY);
  endtask

  // A stalled consumer fills the ring, then the FIFO, then drops
  task automatic phase_ring_full();
    int unsigned sent_before;
    set_axi(70, 70, 0, 10);
    start_ring(1'b0, 40'h00_0300_0000, 12);
    consumer_on = 1'b0;
    sent_before = sent_total;
    random_traffic(2500, 5, 4);
    if (head - consumer_tail != run_size) begin
      fail($sformatf("ring_full: ring holds 0x%0h bytes, not a full ring", head - consumer_tail));
    end
    if (drops_total == 0) begin
      fail("ring_full: no drops while the ring was full");
    end
    if (first_drop_used != longint'(run_size)) begin
      fail($sformatf("ring_full: first drop with 0x%0h bytes in the ring", first_drop_used));
    end
    // At the first drop the FIFO must have been full behind the full ring
    if (first_drop_sent - sent_before - run_size / BeatBytes < RECORD_FIFO_DEPTH) begin
      fail($sformatf(
           "ring_full: only %0d records were held when the first drop came",
           first_drop_sent - sent_before - run_size / BeatBytes
           ));
    end
    consumer_on = 1'b1;
    wait_quiet("ring_full");
    begin
      int unsigned drops_before;
      drops_before = drops_total;
      random_traffic(1500, 3, 4);
      wait_quiet("ring_full");
      if (drops_total != drops_before) begin
        fail("ring_full: drops after the consumer caught up");
      end
    end
    finish_phase("ring_full", DROPS_SOME);
  endtask

  // A failed response stops the stream until it is restarted
  task automatic phase_error(input logic [1:0] response, input int unsigned delay_high);
    logic [31:0] frozen;
    string name;
    int unsigned waited = 0;
    name = response == RespSlverr ? "slverr" : "decerr";
    set_axi(70, 70, 0, delay_high);
    start_ring(1'b0, 40'h00_0400_0000, 12);
    drops_forbidden = 1'b1;
    fail_response   = response;
    fail_countdown  = 12;
    while (!slave_failed && waited < 5000) begin
      drive(random_mask(3, 4));
      waited++;
    end
    drive('0);
    if (!slave_failed) begin
      fail($sformatf("%s: the failing response was never sent", name));
    end
    idle(2);
    if (!stream_error) begin
      fail($sformatf("%s: error is not set", name));
    end
    wait_idle_bus(name);
    // Records keep arriving and wait in the FIFO, which still holds the failed
    // bursts, so a long failure can end in counted drops
    drops_forbidden = 1'b0;
    frozen = head;
    random_traffic(40, 3, 4);
    idle(40);
    if (head != frozen) begin
      fail($sformatf("%s: head moved after the failure", name));
    end
    if (!stream_error) begin
      fail($sformatf("%s: error cleared without a restart", name));
    end
    if (busy || awvalid) begin
      fail($sformatf("%s: stream went on without a disable", name));
    end
    start_ring(1'b0, 40'h00_0400_0000, 12);
    idle(8);
    if (stream_error) begin
      fail($sformatf("%s: error still set after the restart", name));
    end
    random_traffic(800, 3, 4);
    finish_phase(name, DROPS_ANY);
  endtask

  // Disable with bursts in flight, change the mode meanwhile, and restart
  task automatic phase_disable();
    set_axi(50, 50, 5, 30);
    start_ring(1'b0, 40'h00_0500_0000, 13);
    fork
      random_traffic(1000, 3, 4);
      begin
        repeat (300) @(posedge clk);
        @(negedge clk);
        sw_full_mode = 1'b1;
        repeat (100) @(posedge clk);
        @(negedge clk);
        sw_enable = 1'b0;
        repeat (300) @(posedge clk);
        if (busy || awvalid || wvalid) begin
          fail("disable: bursts still running long after disable");
        end
      end
    join
    // Records kept in the FIFO while disabled come out as full records
    start_ring(1'b1, 40'h00_0500_0000, 13);
    random_traffic(800, 3, 4);
    finish_phase("disable", DROPS_ANY);
  endtask

  // Bursts A, B and C of eight full records each are outstanding when their responses come back
  // in order, one at a time. The first failed response freezes head, and no later OKAY moves it.
  // After the recovery steps every record held in the FIFO is written again from ring offset 0
  // with its own sequence number.
  task automatic phase_burst_errors(input string name, input logic [1:0] response_a,
                                    input logic [1:0] response_b, input logic [1:0] response_c);
    localparam int unsigned BurstRecords = 8;
    localparam int unsigned BurstBytes = 256;
    logic [1:0] responses[3];
    logic [31:0] head_model = '0;
    logic [23:0] first_sequence;
    bit failed = 1'b0;
    int unsigned acknowledged = 0;
    int unsigned seen_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    int unsigned drops_before;
    int unsigned waited;

    responses = '{response_a, response_b, response_c};
    set_axi(100, 100, 0, 0);
    start_ring(1'b1, 40'h00_0600_0000, 12);
    drops_forbidden = 1'b1;
    seen_before = records_seen;
    bursts_before = bursts_total;
    beats_before = beats_total;
    drops_before = drops_total;
    first_sequence = next_sequence;
    b_allow = 0;
    foreach (responses[k]) response_script.push_back(responses[k]);

    drive('1);
    drive(mask_t'(16'h00FF));
    waited = 0;
    while (response_queue.size() < 3 && waited < 500) begin
      drive('0);
      waited++;
    end
    idle(20);
    if (bursts_total - bursts_before != 3 || beats_total - beats_before != 6 * BurstRecords
        || response_queue.size() != 3) begin
      fail($sformatf(
           "%s: %0d bursts of %0d beats in all are outstanding, not three of 16",
           name,
           bursts_total - bursts_before,
           beats_total - beats_before
           ));
    end
    if (head != '0 || stream_error || records_seen != seen_before) begin
      fail($sformatf("%s: head 0x%0h before any response", name, head));
    end

    foreach (responses[k]) begin
      b_allow = 1;
      waited  = 0;
      while (response_queue.size() != 2 - k && waited < 100) begin
        drive('0);
        waited++;
      end
      idle(4);
      if (responses[k] != RespOkay) begin
        failed = 1'b1;
      end else if (!failed) begin
        head_model += BurstBytes;
        acknowledged += BurstRecords;
      end
      if (head != head_model) begin
        fail($sformatf(
             "%s: head 0x%0h after response %0d, expected 0x%0h", name, head, k, head_model));
      end
      if (stream_error != failed) begin
        fail($sformatf("%s: error %0b after response %0d", name, stream_error, k));
      end
    end
    b_allow = -1;
    idle(20);
    if (busy || awvalid) begin
      fail($sformatf("%s: stream went on after the responses", name));
    end
    if (records_seen - seen_before != acknowledged) begin
      fail($sformatf(
           "%s: consumer read %0d records before the recovery, expected %0d",
           name,
           records_seen - seen_before,
           acknowledged
           ));
    end

    // Recovery: disable, wait for busy to fall, read up to head, tail 0, enable
    start_ring(1'b1, 40'h00_0600_0000, 12);
    idle(8);
    if (stream_error) begin
      fail($sformatf("%s: error still set after the restart", name));
    end
    wait_quiet(name);
    if (records_seen - seen_before != 3 * BurstRecords) begin
      fail($sformatf(
           "%s: %0d of %0d records reached the ring",
           name,
           records_seen - seen_before,
           3 * BurstRecords
           ));
    end
    if (next_sequence != first_sequence + 24'(3 * BurstRecords)) begin
      fail($sformatf(
           "%s: sequence numbers end at %0d, expected %0d",
           name,
           next_sequence - 1'b1,
           first_sequence + 24'(3 * BurstRecords - 1)
           ));
    end
    if (head != (3 * BurstRecords - acknowledged) * 32) begin
      fail($sformatf("%s: head 0x%0h after the recovery", name, head));
    end
    if (drops_total != drops_before) begin
      fail($sformatf("%s: %0d drops", name, drops_total - drops_before));
    end
    finish_phase(name, DROPS_NONE);
  endtask

  // A tail that software moves past head is reported and stops new bursts until it is put
  // back. The error stays set until the next start.
  task automatic phase_tail_error();
    int unsigned bursts_before;
    set_axi(100, 100, 0, 4);
    start_ring(1'b0, 40'h00_0700_0000, 12);
    drops_forbidden = 1'b1;
    random_traffic(300, 3, 4);
    wait_quiet("tail_error");
    if (tail_error) begin
      fail("tail_error: set before the tail moved");
    end

    // The tail is on the port from cycle c, and the error is set from cycle c + 4
    @(negedge clk);
    tail_error_allowed = 1'b1;
    tail_override = head + 32'd16;
    tail_override_on = 1'b1;
    @(negedge clk);
    if (sw_tail != tail_override) begin
      fail("tail_error: tail not on the port");
    end
    repeat (3) @(negedge clk);
    if (tail_error) begin
      fail("tail_error: set before cycle c + 4");
    end
    @(negedge clk);
    if (!tail_error) begin
      fail("tail_error: tail ahead of head is not reported in cycle c + 4");
    end
    bursts_before = bursts_total;
    random_traffic(60, 3, 4);
    idle(40);
    if (bursts_total != bursts_before) begin
      fail("tail_error: burst planned with the tail ahead of head");
    end

    @(negedge clk);
    tail_override_on = 1'b0;
    wait_quiet("tail_error");
    if (!tail_error) begin
      fail("tail_error: error cleared without a restart");
    end
    start_ring(1'b0, 40'h00_0700_0000, 12);
    idle(8);
    if (tail_error) begin
      fail("tail_error: error still set after the restart");
    end
    tail_error_allowed = 1'b0;

    // A tail more than a ring behind head is reported as well
    random_traffic(300, 3, 4);
    wait_quiet("tail_error");
    @(negedge clk);
    tail_error_allowed = 1'b1;
    tail_override = head - run_size - 32'd16;
    tail_override_on = 1'b1;
    idle(8);
    if (!tail_error) begin
      fail("tail_error: tail more than a ring behind head is not reported");
    end
    @(negedge clk);
    tail_override_on = 1'b0;
    start_ring(1'b0, 40'h00_0700_0000, 12);
    idle(8);
    tail_error_allowed = 1'b0;
    random_traffic(200, 3, 4);
    finish_phase("tail_error", DROPS_NONE);
  endtask

  // Qubit 0 sends in every cycle and qubits 1 to 15 in turn, one of them in 15 cycles of 16, so
  // the round-robin reports about one drop of qubit 0 in 16 and its backlog passes 65,536. The
  // memory takes no address meanwhile, so no more than the FIFO and a staging queue of qubit 0's
  // records escape a drop. That bounds the backlog from below without looking into the unit.
  localparam int unsigned BacklogHalf = 65536;
  localparam int unsigned BacklogTarget = BacklogHalf + 64;
  localparam int unsigned BacklogHeld = RECORD_FIFO_DEPTH + 2;

  task automatic phase_backlog();
    int unsigned sent = 0;
    int unsigned quiet = 0;
    int unsigned waited = 0;
    longint over_cycle = -1;
    longint under_cycle = -1;

    set_axi(0, 100, 0, 4);
    start_ring(1'b0, 40'h00_0900_0000, 12);

    // Overload until the backlog is past the carry into the high half
    while (longint'(sent) - longint'(BacklogHeld) - longint'(drops_reported[0])
           < longint'(BacklogTarget)) begin
      mask_t mask = mask_t'(1);
      mask[sent%NumQubits] = 1'b1;
      drive(mask);
      sent++;
      if (sent > 2 * BacklogTarget) begin
        fail($sformatf("backlog: %0d drops of qubit 0 reported after %0d records",
                       drops_reported[0], sent));
        break;
      end
    end
    over_cycle = longint'(cycle);

    // Reports go on alone, and the backlog falls back through the borrow from the high half
    while (quiet < QuietCycles) begin
      drive('0);
      waited++;
      quiet = drop ? 0 : quiet + 1;
      if (under_cycle < 0 && sent - drops_reported[0] < BacklogHalf) begin
        under_cycle = longint'(cycle);
      end
      if (waited > 2 * BacklogTarget) begin
        fail("backlog: drops still reported long after the overload");
        break;
      end
    end
    if (under_cycle < 0) begin
      fail("backlog: the backlog of qubit 0 never came back under 65,536");
    end
    $display("backlog: %0d records of qubit 0, backlog over %0d in cycle %0d and under %0d in %0d",
             sent, BacklogTarget, over_cycle, BacklogHalf, under_cycle);

    // The held records go out and show every drop as a gap
    set_axi(100, 100, 0, 4);
    finish_phase("backlog", DROPS_SOME);
  endtask

  // Sequence

  initial begin
    void'($value$plusargs("seed=%d", seed));
    stimulus_random = new(seed * 32'h9e37_79b9 + 1);
    axi_random = new(seed * 32'h85eb_ca6b + 7);
    for (int unsigned q = 0; q < NumQubits; q++) begin
      drops_reported[q] = 0;
      skipped[q] = 0;
      traffic_last[q] = 0;
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    phase_random(1'b0, 12);
    phase_random(1'b1, 13);
    phase_pairs();
    phase_throughput();
    phase_load("load_full_together", 1'b1, 1'b1, 25, ResponseLimit, 300, 1'b1);
    phase_load("load_full_spread", 1'b1, 1'b0, 25, ResponseLimit, 300, 1'b1);
    phase_load("load_states_spread", 1'b0, 1'b0, 25, ResponseLimit, 300, 1'b1);
    phase_load("load_ready_10", 1'b1, 1'b1, 10, ResponseLimit, 80, 1'b0);
    phase_saturate(1'b0);
    phase_saturate(1'b1);
    phase_outstanding();
    phase_ring_full();
    phase_error(RespSlverr, 10);
    phase_error(RespDecerr, 50);
    phase_disable();
    phase_burst_errors("burst_a_fails", RespSlverr, RespOkay, RespOkay);
    phase_burst_errors("burst_c_fails", RespOkay, RespOkay, RespSlverr);
    phase_burst_errors("burst_b_fails", RespOkay, RespSlverr, RespOkay);
    phase_burst_errors("bursts_a_b_fail", RespSlverr, RespDecerr, RespOkay);
    phase_burst_errors("bursts_b_c_fail", RespOkay, RespSlverr, RespSlverr);
    phase_tail_error();
    phase_lru(1'b1);
    phase_lru(1'b0);
    phase_backlog();

    if (shelved_seen == 0) begin
      fail("no full record with the shelved bit set arrived");
    end
    $display("stream_tb: %0d records sent, %0d with the shelved bit seen, %0d errors, %0d cycles",
             sent_total, shelved_seen, errors, cycle);
    if (errors != 0) begin
      $fatal(1, "stream_tb FAILED");
    end
    $display("stream_tb PASSED");
    $finish;
  end

endmodule
