  // Ring consumer, included in tb_host

  import "DPI-C" function int tb_mem_read(
    input longint addr,
    output bit [AXI_DATA_WIDTH-1:0] data
  );

  typedef struct {
    int kind;
    longint shot;
    longint timestamp;
    int state;
    int herald_state;
    int attempts;
    int leakage_seen;
    int heralded;
    int causes;
    int discard;
    longint i;
    longint q;
    real i_double;
    real q_double;
    // 0 must come, 1 may drop, 2 cut by a reset, 3 must drop at a full ring
    int droppable;
    int double_state;
    real margin;
    // Port cycle of the window's last word (-1 without a window) and of the descriptor
    longint window_last;
    longint descriptor;
    int lru_count;
    // Boundary epoch and tracking alarm of the qubit when the record was built
    int epoch;
    int alarm;
    int shelved;
  } expected_t;

  // A record of the ring or a drop, in the order of its qubit
  typedef struct {
    longint descriptor;
    longint number;
  } outcome_t;

  // Polling interval of the head register, in cycles, or drawn from 1 to poll_gap_max
  localparam int unsigned PollGap = 40;
  int poll_gap_max = 0;
  bit [31:0] poll_random = 32'h2545_F491;

  // Delivery, last window word at the port to the OKAY of the record's burst
  longint worst_delivery = -1;
  int worst_delivery_qubit = 0;
  longint worst_delivery_shot = 0;

  // Sequence numbers against the drops, kept only where a case checks the gaps
  bit gap_check = 0;
  outcome_t outcomes[NumQubits][$];
  longint sequence_base = 0;

  expected_t expected[NumQubits][$];
  longint ring_base = 0;
  longint ring_size = 4096;
  int record_bytes = 32;
  bit full_mode = 1;
  bit consuming = 0;
  bit consumer_busy = 0;
  bit consumer_started = 0;
  bit consumer_reading = 0;
  bit strict = 1;
  longint tail = 0;
  int records_checked = 0;
  int next_sequence = 0;
  int sequence_gaps = 0;
  int skipped = 0;

  task automatic load_records(input string dir);
    string path;
    int fd;
    int qubit;
    expected_t entry;
    path = {dir, "/records.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %f %f %d %d %f %d %d %d %d %d %d\n",
                   qubit, entry.kind, entry.shot, entry.timestamp, entry.state, entry.herald_state,
                   entry.attempts, entry.leakage_seen, entry.heralded, entry.causes, entry.discard,
                   entry.i, entry.q, entry.i_double, entry.q_double, entry.droppable,
                   entry.double_state, entry.margin, entry.window_last, entry.descriptor,
                   entry.lru_count, entry.epoch, entry.alarm, entry.shelved) == 24) begin
      expected[qubit].push_back(entry);
    end
    $fclose(fd);
  endtask

  task automatic consumer_setup(input longint base, input int size_log2, input int full,
                                input int gaps_allowed);
    strict = gaps_allowed == 0;
    sequence_gaps = 0;
    skipped = 0;
    ring_base = base;
    ring_size = longint'(1) << size_log2;
    full_mode = full != 0;
    record_bytes = full_mode ? 32 : 16;
    tail = 0;
    next_sequence = 0;
    if (!consumer_started) begin
      consumer_started = 1;
      fork
        consumer_loop();
      join_none
    end
  endtask

  // Records of a run cut short by reset that never came are forgotten
  function automatic void consumer_cut();
    for (int qubit = 0; qubit < NumQubits; qubit++)
      while (expected[qubit].size() != 0 && expected[qubit][0].droppable == 2)
        void'(expected[qubit].pop_front());
  endfunction

  task automatic consumer_enable(input bit on);
    consuming = on;
    if (!on) while (consumer_busy) @(posedge clk_i);
  endtask

  // Wait until `count` records came or showed as drops, or `limit` cycles passed
  task automatic consumer_wait(input int count, input longint limit);
    longint stop;
    stop = cycle_i + limit;
    while (records_checked + sequence_gaps < count && cycle_i < stop) @(posedge clk_i);
    if (records_checked + sequence_gaps < count)
      fail($sformatf("%0d records and %0d drops after %0d cycles, expected %0d in all",
                     records_checked, sequence_gaps, limit, count));
  endtask

  function automatic void compare(input string name, input int qubit, input int number,
                                  input longint seen, input longint want);
    if (seen != want)
      fail($sformatf("record %0d of qubit %0d: %s = %0d, expected %0d", number, qubit, name, seen,
                     want));
  endfunction

  function automatic void check_record(input bit [AXI_DATA_WIDTH-1:0] beat0,
                                       input bit [AXI_DATA_WIDTH-1:0] beat1,
                                       input longint location);
    int number;
    longint okay;
    int qubit;
    int gap;
    int kind;
    longint shot;
    longint timestamp;
    expected_t want;
    int position;
    longint i;
    longint q;

    number = int'(beat0[23:0]);
    qubit = int'(beat0[115:112]);
    kind = int'(beat0[117:116]);
    shot = longint'(beat0[63:32]);
    timestamp = longint'({beat0[111:96], beat0[95:64]});

    gap = (number - next_sequence) & 32'hFF_FFFF;
    if (gap != 0) begin
      sequence_gaps += gap;
      if (strict) fail($sformatf("sequence number %0d after %0d, %0d records lost", number, next_sequence - 1, gap));
    end
    next_sequence = (number + 1) & 32'hFF_FFFF;
    sequence_base = longint'(records_checked) + longint'(sequence_gaps);
    records_checked++;

    // Records of a qubit keep their order, less the ones that may drop
    position = -1;
    for (int n = 0; n < expected[qubit].size(); n++) begin
      if (expected[qubit][n].kind == kind && expected[qubit][n].shot == shot &&
          expected[qubit][n].timestamp == timestamp) begin
        position = n;
        break;
      end
    end
    if (position < 0) begin
      fail($sformatf("record %0d of qubit %0d (type %0d, shot %0d, timestamp %0d) was not expected",
                     number, qubit, kind, shot, timestamp));
      return;
    end
    if (expected[qubit][position].droppable == 3)
      fail($sformatf("record %0d of qubit %0d (type %0d, shot %0d, timestamp %0d) came to a full ring",
                     number, qubit, kind, shot, timestamp));
    repeat (position) begin
      want = expected[qubit].pop_front();
      if (want.droppable == 1 || want.droppable == 3) begin
        skipped++;
        if (gap_check) outcomes[qubit].push_back('{descriptor: want.descriptor, number: -1});
        if (want.discard != 0)
          $display("consumer: discard record of qubit %0d (shot %0d, timestamp %0d) dropped", qubit,
                   want.shot, want.timestamp);
      end else begin
        fail($sformatf("record of qubit %0d (type %0d, shot %0d, timestamp %0d) missing before record %0d",
                       qubit, want.kind, want.shot, want.timestamp, number));
      end
    end
    want = expected[qubit].pop_front();
    if (gap_check) outcomes[qubit].push_back('{descriptor: want.descriptor, number: sequence_base});

    // The ring's record is behind head, so the OKAY of its burst has come. The memory model sits
    // beside this host in the testbench top
    if (want.window_last >= 0) begin
      okay = tb_qcu.u_mem.okay_cycle_of(location);
      if (okay < 0) fail($sformatf("record %0d of qubit %0d at %h is behind head without an OKAY", number,
                                   qubit, location));
      else if (okay - want.window_last > worst_delivery) begin
        worst_delivery = okay - want.window_last;
        worst_delivery_qubit = qubit;
        worst_delivery_shot = want.shot;
      end
    end

    compare("type", qubit, number, longint'(kind), longint'(want.kind));
    compare("shot", qubit, number, longint'(shot), longint'(want.shot));
    compare("timestamp", qubit, number, longint'(timestamp), longint'(want.timestamp));
    compare("state", qubit, number, longint'(beat0[119:118]), longint'(want.state));
    compare("herald state", qubit, number, longint'(beat0[121:120]), longint'(want.herald_state));
    compare("attempts", qubit, number, longint'(beat0[125:122]), longint'(want.attempts));
    compare("leakage seen", qubit, number, longint'(beat0[126]), longint'(want.leakage_seen));
    compare("discard", qubit, number, longint'(beat0[127]), longint'(want.discard));
    compare("causes", qubit, number, longint'(beat0[30:24]), longint'(want.causes));
    compare("heralded", qubit, number, longint'(beat0[31]), longint'(want.heralded));
    if (full_mode) begin
      i = longint'($signed(beat1[31:0]));
      q = longint'($signed(beat1[63:32]));
      compare("I", qubit, number, longint'(i), longint'(want.i));
      compare("Q", qubit, number, longint'(q), longint'(want.q));
      // Word 2 carries the LRU count in bits 3:0, the shelved bit in bit 4, the epoch in 15:8 and
      // the alarm in bit 16, and the rest of words 2 and 3 is reserved
      compare("LRU count", qubit, number, longint'(beat1[64+:LRU_COUNT_WIDTH]),
              longint'(want.lru_count));
      compare("shelved", qubit, number, longint'(beat1[64+LRU_COUNT_WIDTH]), longint'(want.shelved));
      compare("epoch", qubit, number, longint'(beat1[72+:TRACK_EPOCH_WIDTH]), longint'(want.epoch));
      compare("tracking alarm", qubit, number, longint'(beat1[80]), longint'(want.alarm));
      compare("reserved bits", qubit, number,
              longint'(beat1[71:65+LRU_COUNT_WIDTH] != 0 || beat1[127:81] != 0), longint'(0));
      // Away from the boundaries the decision must be that of the double model
      if (want.margin > 2.0 && want.kind <= 1 && int'(beat0[119:118]) != want.double_state)
        fail($sformatf("record %0d of qubit %0d: state %0d, double model %0d at %.1f LSB from a boundary",
                       number, qubit, beat0[119:118], want.double_state, want.margin));
      if ((real'(i) - want.i_double) > 1.0 || (want.i_double - real'(i)) > 1.0 ||
          (real'(q) - want.q_double) > 1.0 || (want.q_double - real'(q)) > 1.0)
        fail($sformatf("record %0d of qubit %0d: I/Q %0d/%0d more than 1 LSB from %.3f/%.3f",
                       number, qubit, i, q, want.i_double, want.q_double));
    end
  endfunction

  // One pass up to head, then the new tail to the stream
  task automatic consumer_pass();
    logic [31:0] head;
    logic [1:0] resp;
    bit [AXI_DATA_WIDTH-1:0] beat0;
    bit [AXI_DATA_WIDTH-1:0] beat1;
    longint location;
    bit moved;
    read(address("REG_STREAM_HEAD", 0, 0), head, resp);
    if (!consumer_reading) $display("consumer: starts at cycle %0d with head %0d", cycle_i, head);
    consumer_reading = 1;
    moved = 0;
    while (((head - tail[31:0]) & 32'hFFFF_FFFF) >= record_bytes) begin
      location = ring_base + (tail % ring_size);
      if (tb_mem_read(location, beat0) == 0 ||
          (full_mode && tb_mem_read(location + 16, beat1) == 0))
        fail($sformatf("record at %h behind head %h was never written", location, head));
      check_record(beat0, beat1, location);
      tail += longint'(record_bytes);
      moved = 1;
    end
    if (moved) write(address("REG_STREAM_TAIL", 0, 0), tail[31:0], resp);
  endtask

  // After a stream error software restarts the ring from offset 0
  function automatic void consumer_rewind();
    tail = 0;
  endfunction

  // xorshift32, so both simulators poll alike
  function automatic int unsigned next_poll_gap();
    if (poll_gap_max == 0) return PollGap;
    poll_random ^= poll_random << 13;
    poll_random ^= poll_random >> 17;
    poll_random ^= poll_random << 5;
    return 1 + poll_random % poll_gap_max;
  endfunction

  task automatic consumer_loop();
    forever begin
      if (!consuming || in_reset) begin
        consumer_reading = 0;
        @(posedge clk_i);
        continue;
      end
      consumer_busy = 1;
      consumer_pass();
      consumer_busy = 0;
      repeat (next_poll_gap()) @(posedge clk_i);
    end
  endtask

  // Drops of every qubit, those the ring skipped and those that never came
  function automatic int drops_of(input int qubit);
    int count = 0;
    for (int n = 0; n < outcomes[qubit].size(); n++) count += outcomes[qubit][n].number < 0;
    for (int n = 0; n < expected[qubit].size(); n++)
      count += expected[qubit][n].droppable == 1 || expected[qubit][n].droppable == 3;
    return count;
  endfunction

  // The OVERFLOW error bit (7) of a qubit is set exactly when a record of that qubit dropped
  task automatic consumer_overflow_check();
    logic [31:0] data;
    logic [1:0] resp;
    for (int qubit = 0; qubit < NumQubits; qubit++) begin
      read(address("QSTATUS_ERROR", qubit, 0), data, resp);
      if (data[7] != (drops_of(qubit) != 0))
        fail($sformatf("qubit %0d: OVERFLOW bit %0d with %0d records dropped", qubit, data[7],
                       drops_of(qubit)));
    end
  endtask

  // Each number that the ring skipped must go to a drop that the numbering rules place there. A
  // drop in cycle t takes its number in t + 2 and a record no earlier than two cycles after its
  // descriptor, so a drop numbers below every record whose descriptor came later. The drop's own
  // queue held the two latest records of its qubit. The older of them is written in t + 2 at the
  // earliest and the newer one a cycle later, so the drop numbers below the newer one, and above
  // every record of the qubit that had left the queue. The gaps are handed out in rising order, each
  // to the fitting drop that must come first.
  function automatic int gap_report();
    longint low[$];
    longint high[$];
    bit taken[$];
    bit present[longint];
    outcome_t all[NumQubits][$];
    longint last = -1;
    int errors = 0;

    // Records that never came are drops as well
    for (int qubit = 0; qubit < NumQubits; qubit++) begin
      all[qubit] = outcomes[qubit];
      for (int n = 0; n < expected[qubit].size(); n++)
        if (expected[qubit][n].droppable == 1 || expected[qubit][n].droppable == 3)
          all[qubit].push_back('{descriptor: expected[qubit][n].descriptor, number: -1});
      for (int n = 0; n < all[qubit].size(); n++) begin
        if (all[qubit][n].number >= 0) begin
          present[all[qubit][n].number] = 1;
          if (all[qubit][n].number > last) last = all[qubit][n].number;
        end
      end
    end

    for (int qubit = 0; qubit < NumQubits; qubit++) begin
      for (int n = 0; n < all[qubit].size(); n++) begin
        longint floor;
        longint ceiling;
        int delivered;
        if (all[qubit][n].number >= 0) continue;
        floor = -1;
        ceiling = last + 1;
        delivered = 0;
        for (int k = n - 1; k >= 0; k--) begin
          if (all[qubit][k].number < 0) continue;
          delivered++;
          if (delivered == 1) ceiling = all[qubit][k].number;
          if (delivered == 3) begin
            floor = all[qubit][k].number;
            break;
          end
        end
        if (delivered < 2) begin
          errors++;
          $display("ERROR: a record of qubit %0d dropped with fewer than two of its own ahead", qubit);
        end
        for (int other = 0; other < NumQubits; other++) begin
          for (int k = 0; k < all[other].size(); k++) begin
            if (all[other][k].number >= 0 && all[other][k].descriptor > all[qubit][n].descriptor &&
                all[other][k].number < ceiling)
              ceiling = all[other][k].number;
          end
        end
        low.push_back(floor);
        high.push_back(ceiling);
        taken.push_back(0);
      end
    end

    for (longint gap = 0; gap <= last; gap++) begin
      int pick;
      if (present.exists(gap)) continue;
      pick = -1;
      foreach (low[d]) if (!taken[d] && low[d] < gap && (pick < 0 || high[d] < high[pick])) pick = d;
      if (pick < 0 || high[pick] <= gap) begin
        errors++;
        $display("ERROR: sequence number %0d was skipped where no dropped record can take it", gap);
        if (pick >= 0) taken[pick] = 1;
        continue;
      end
      taken[pick] = 1;
    end
    foreach (taken[d]) begin
      if (!taken[d] && high[d] <= last) begin
        errors++;
        $display("ERROR: a record dropped between numbers %0d and %0d left no gap there", low[d], high[d]);
      end
    end
    $display("consumer: %0d drops against %0d skipped sequence numbers up to %0d, %0d errors", low.size(),
             last + 1 - present.size(), last, errors);
    return errors;
  endfunction

  function automatic int consumer_report();
    int missing = 0;
    int trailing = 0;
    for (int qubit = 0; qubit < NumQubits; qubit++) begin
      for (int n = 0; n < expected[qubit].size(); n++) begin
        if (expected[qubit][n].droppable == 1 || expected[qubit][n].droppable == 3) begin
          trailing++;
        end else if (expected[qubit][n].droppable == 0) begin
          missing++;
          if (missing <= 20)
            $display("ERROR: record of qubit %0d (type %0d, shot %0d, timestamp %0d) never arrived", qubit,
                     expected[qubit][n].kind, expected[qubit][n].shot, expected[qubit][n].timestamp);
        end
      end
    end
    if (skipped + trailing != sequence_gaps) begin
      missing++;
      $display("ERROR: %0d records dropped by sequence number, %0d expected records missing",
               sequence_gaps, skipped + trailing);
    end
    if (sequence_gaps != 0) $display("consumer: %0d records dropped, seen as sequence gaps", sequence_gaps);
    if (gap_check) missing += gap_report();
    return missing;
  endfunction
