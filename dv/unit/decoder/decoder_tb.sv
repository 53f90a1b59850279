// Unit testbench of aq_decoder_port: latency, fields, arbitration, drops, sequence loads and halts

module decoder_tb;
  import aq_pkg::*;

  localparam int NumQubits = 16;
  localparam int WatchdogCycles = 200000;
  localparam int RandomCycles = 20000;
  localparam int Latency = DECODER_LATENCY;
  localparam int DropWidth = $clog2(NumQubits + 1);

  typedef logic [DECODER_SEQ_WIDTH-1:0] seq_t;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
    end
  end

  time_t now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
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
  decoder_cfg_t                         cfg = '0;
  logic             [    NumQubits-1:0] result_valid = '0;
  result_t          [    NumQubits-1:0] result = '0;
  shot_t            [    NumQubits-1:0] shot = '0;
  cause_t           [    NumQubits-1:0] causes = '0;
  logic             [    NumQubits-1:0] halt = '0;
  decoder_pending_t [    NumQubits-1:0] lane_window = '0;
  decoder_pending_t [    NumQubits-1:0] herald_window = '0;
  logic                                 seq_load = 1'b0;
  seq_t                                 seq_value = '0;
  seq_t                                 seq;
  logic             [    DropWidth-1:0] drop_count;
  logic             [              1:0] status;
  logic                                 tvalid;
  logic                                 tready = 1'b1;
  decoder_beat_t                        tdata;

  aq_decoder_port #(
      .NUM_QUBITS(NumQubits)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .now_i          (now),
      .result_valid_i (result_valid),
      .result_i       (result),
      .shot_i         (shot),
      .causes_i       (causes),
      .halt_i         (halt),
      .lane_window_i  (lane_window),
      .herald_window_i(herald_window),
      .seq_load_i     (seq_load),
      .seq_value_i    (seq_value),
      .seq_o          (seq),
      .drop_count_o   (drop_count),
      .status_o       (status),
      .dec_tvalid_o   (tvalid),
      .dec_tready_i   (tready),
      .dec_tdata_o    (tdata)
  );

  // Port monitor: every beat taken, with its cycle, and the stream rules seen from outside
  typedef struct {
    int            cycle;
    decoder_beat_t beat;
  } taken_t;

  taken_t        taken          [$];
  int            drops_counted = 0;
  bit            stalled_q = 1'b0;
  decoder_beat_t stalled_beat_q;
  int            cycles_out = 0;

  always @(posedge clk) begin
    if (cycles_out < 2 && cycle > 0) begin
      check(!tvalid, "valid in reset or in the first cycle out of it");
    end
    if (stalled_q && rst_n) begin
      check(tvalid, "valid beat withdrawn before it was taken");
      check(tdata == stalled_beat_q, "beat changed while it waited");
    end
    if (rst_n && tvalid && tready) begin
      taken.push_back('{cycle: cycle, beat: tdata});
    end
    if (rst_n) begin
      drops_counted += int'(drop_count);
    end
    stalled_q <= rst_n && tvalid && !tready;
    stalled_beat_q <= tdata;
    cycles_out <= rst_n ? cycles_out + 1 : 0;
  end

  // Driving: inputs change at the falling edge, and one-cycle inputs clear at the next one
  task automatic step();
    @(negedge clk);
    result_valid = '0;
    halt = '0;
    seq_load = 1'b0;
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  task automatic send(input int q, input int index, input qstate_e state = STATE_GROUND,
                      input int length = 8, input bit herald = 1'b0, input bit shelved = 1'b0,
                      input bit adc_fault = 1'b0);
    result_valid[q] = 1'b1;
    result[q] = '0;
    result[q].state = state;
    result[q].adc_fault = adc_fault;
    result[q].length = window_len_t'(length);
    result[q].tag.index = 8'(index);
    result[q].tag.herald = herald;
    result[q].tag.shelved = shelved;
    result[q].tag.shot = shot[q][SHOT_TAG_WIDTH-1:0];
  endtask

  // Expected beat of a result sent in the current cycle
  function automatic decoder_beat_t result_beat(input int q, input seq_t number);
    decoder_beat_t beat;
    beat = '0;
    beat.seq = number;
    beat.causes = causes[q];
    beat.shelved = result[q].tag.shelved;
    beat.herald = result[q].tag.herald;
    beat.adc_fault = result[q].adc_fault;
    beat.state = result[q].state;
    beat.index = result[q].tag.index;
    beat.qubit = qubit_id_t'(q);
    beat.shot = shot[q];
    beat.timestamp = now - time_t'(RESULT_LATENCY) - time_t'(result[q].length) + 1'b1;
    return beat;
  endfunction

  task automatic expect_beat(input int position, input int at_cycle, input decoder_beat_t beat,
                             input string what);
    if (position >= taken.size()) begin
      check(1'b0, $sformatf("%s: beat %0d missing", what, position));
      return;
    end
    check(taken[position].cycle == at_cycle, $sformatf(
          "%s: beat %0d taken in cycle %0d, expected %0d", what, position, taken[position].cycle,
          at_cycle));
    check(taken[position].beat == beat, $sformatf(
          "%s: beat %0d is %h, expected %h", what, position, taken[position].beat, beat));
  endtask

  task automatic expect_count(input int count, input string what);
    check(taken.size() == count, $sformatf("%s: %0d beats, expected %0d", what, taken.size(),
                                           count));
  endtask

  task automatic drain();
    tready = 1'b1;
    steps(80);
  endtask

  task automatic clear_taken();
    taken.delete();
    drops_counted = 0;
  endtask

  task automatic start();
    rst_n = 1'b0;
    cfg = '0;
    tready = 1'b1;
    steps(3);
    rst_n = 1'b1;
    steps(2);
  endtask

  // Directed cases, each from the state the last one left
  seq_t next_seq;
  int t;

  task automatic case_latency_and_fields();
    decoder_beat_t beat;

    cfg.enable = 1'b1;
    cfg.mask = '1;
    shot[5] = 32'h1234_5678;
    causes[5] = '0;
    causes[5].channel = 1'b1;
    t = cycle;
    send(5, 3, STATE_EXCITED, 8, 1'b0, 1'b1);
    beat = result_beat(5, next_seq);
    check(status == 2'b00, "status before the beat reached the queue");
    step();
    check(status == 2'b10, "status shows the queued beat");
    steps(2);
    check(status == 2'b01, "status shows the beat on the port");
    steps(8);
    expect_count(1, "latency");
    expect_beat(0, t + Latency, beat, "latency");
    check(status == 2'b00, "status after the beat has left");
    next_seq++;

    // ADC fault, ambiguous state and a short window
    clear_taken();
    t = cycle;
    causes[9] = '0;
    causes[9].late = 1'b1;
    send(9, 254, STATE_AMBIGUOUS, 4, 1'b0, 1'b0, 1'b1);
    beat = result_beat(9, next_seq);
    steps(10);
    expect_beat(0, t + Latency, beat, "fault field");
    next_seq++;

    // A herald window needs its qubit's herald bit, and a masked qubit or a disabled port sends
    // nothing
    clear_taken();
    cfg.herald = 16'h0000;
    send(7, 11, STATE_GROUND, 6, 1'b1);
    step();
    cfg.mask[8] = 1'b0;
    send(8, 12);
    step();
    cfg.enable = 1'b0;
    send(10, 13);
    step();
    steps(10);
    expect_count(0, "herald bit off, masked qubit, disabled port");
    cfg.enable = 1'b1;
    cfg.mask = '1;
    cfg.herald[7] = 1'b1;
    t = cycle;
    send(7, 11, STATE_EXCITED, 6, 1'b1, 1'b1);
    beat = result_beat(7, next_seq);
    steps(10);
    expect_count(1, "herald bit on");
    expect_beat(0, t + Latency, beat, "herald bit on");
    next_seq++;

    // The settings of the arrival cycle decide, so a change in the next cycle leaves the beat
    clear_taken();
    t = cycle;
    send(11, 20);
    beat = result_beat(11, next_seq);
    step();
    cfg.enable = 1'b0;
    steps(10);
    cfg.enable = 1'b1;
    expect_count(1, "settings change after the arrival");
    expect_beat(0, t + Latency, beat, "settings change after the arrival");
    next_seq++;
  endtask

  // All sixteen qubits in one cycle leave in turn from the one after the last qubit moved
  task automatic case_round_robin(input int last);
    decoder_beat_t beats[NumQubits];

    clear_taken();
    t = cycle;
    for (int q = 0; q < NumQubits; q++) begin
      shot[q] = 32'h100 + q;
      causes[q] = '0;
      send(q, q + 40, qstate_e'(q % 4), 4 + q);
    end
    for (int n = 0; n < NumQubits; n++) begin
      int q = (last + 1 + n) % NumQubits;
      beats[q] = result_beat(q, next_seq + seq_t'(n));
    end
    steps(30);
    expect_count(NumQubits, "round robin");
    for (int n = 0; n < NumQubits; n++) begin
      int q = (last + 1 + n) % NumQubits;
      expect_beat(n, t + Latency + n, beats[q], "round robin");
    end
    next_seq += NumQubits;
  endtask

  // A third result of a qubit whose queue holds two is dropped, and the drop takes the number
  // after the beat written two cycles later. A load of the counter in that cycle gives the beat the
  // loaded number and the drop the next one.
  task automatic case_queue_drop(input int last, input bit load);
    localparam seq_t Loaded = 16'hFFFE;
    decoder_beat_t beats  [NumQubits];
    decoder_beat_t extra;
    int            q_full;

    clear_taken();
    q_full = last;
    t = cycle;
    for (int q = 0; q < NumQubits; q++) begin
      send(q, q);
    end
    for (int q = 0; q < NumQubits; q++) begin
      beats[q] = result_beat(q, '0);
    end
    step();
    send(q_full, 100);
    extra = result_beat(q_full, '0);
    step();
    send(q_full, 101);
    steps(2);
    if (load) begin
      seq_value = Loaded;
      seq_load = 1'b1;
    end
    steps(40);

    // The qubits after q_full move first, and q_full last with its second beat. The beat of
    // position n is written in t + 1 + n, and the drop is counted with the beat of position 3.
    expect_count(NumQubits + 1, "queue drop");
    check(drops_counted == 1, $sformatf("queue drop: %0d drops counted", drops_counted));
    for (int n = 0; n <= NumQubits; n++) begin
      int            q = (q_full + 1 + n) % NumQubits;
      decoder_beat_t beat = (n == NumQubits) ? extra : beats[q];
      seq_t          after_drop = (n > 3) ? 16'd1 : 16'd0;

      if (load && n >= 3) begin
        beat.seq = Loaded + seq_t'(n - 3) + after_drop;
      end else begin
        beat.seq = next_seq + seq_t'(n) + after_drop;
      end
      expect_beat(n, t + Latency + n, beat, load ? "queue drop with load" : "queue drop");
    end
    next_seq = load ? Loaded + seq_t'(NumQubits - 2) + 16'd1 : next_seq + seq_t'(NumQubits) + 16'd2;
  endtask

  // With TREADY low the slice takes two beats and the FIFO 32, then the arbiter waits and the
  // queue fills. A single qubit sends one result a cycle, so its 37th result is the first drop.
  task automatic case_fifo_full(input int q);
    decoder_beat_t beats[$];
    int            release_cycle;

    clear_taken();
    tready = 1'b0;
    t = cycle;
    for (int n = 0; n < 37; n++) begin
      send(q, n, STATE_EXCITED, 4);
      beats.push_back(result_beat(q, '0));
      step();
    end
    steps(5);
    check(drops_counted == 1, $sformatf("fifo full: %0d drops counted", drops_counted));
    check(status == 2'b11, "fifo full: status");
    check(tvalid && tdata.index == 8'd0, "fifo full: first beat waits on the port");

    // A low stretch with random short bursts of ready
    release_cycle = cycle;
    for (int n = 0; n < 200; n++) begin
      tready = ($urandom_range(0, 3) == 0);
      step();
    end
    drain();
    expect_count(36, "fifo full");
    for (int n = 0; n < 36; n++) begin
      beats[n].seq = next_seq + seq_t'(n) + ((n >= 34) ? 16'd1 : 16'd0);
      if (n < taken.size()) begin
        check(taken[n].cycle >= release_cycle, "fifo full: beat taken while ready was low");
        check(taken[n].beat == beats[n], $sformatf("fifo full: beat %0d is %h, expected %h", n,
                                                   taken[n].beat, beats[n]));
      end
    end
    next_seq += 37;
  endtask

  // A DEC_SEQ load in the write cycle of a beat, and one in a cycle without a write
  task automatic case_seq_load();
    decoder_beat_t beat;

    clear_taken();
    t = cycle;
    send(4, 1);
    beat = result_beat(4, 16'h1234);
    step();
    seq_value = 16'h1234;
    seq_load = 1'b1;
    steps(10);
    expect_beat(0, t + Latency, beat, "load meets a write");
    check(seq == 16'h1235, "load meets a write: counter after it");
    seq_value = 16'h0777;
    seq_load = 1'b1;
    step();
    check(seq == 16'h0777, "load without a write");
    t = cycle;
    send(4, 2);
    beat = result_beat(4, 16'h0777);
    steps(10);
    expect_beat(1, t + Latency, beat, "beat after a load");
    next_seq = 16'h0778;
  endtask

  // Halt beats in h + 1 for the members with a window outstanding, by the settings of h + 1
  function automatic decoder_beat_t halt_beat(input int q, input decoder_pending_t window,
                                              input cause_t found, input shot_t number,
                                              input time_t at);
    decoder_beat_t beat;
    beat = '0;
    beat.halt = 1'b1;
    beat.causes = found;
    beat.causes.halt = 1'b1;
    beat.herald = window.herald;
    beat.shelved = window.shelved;
    beat.index = window.index;
    beat.qubit = qubit_id_t'(q);
    beat.shot = number;
    beat.timestamp = at;
    return beat;
  endfunction

  task automatic case_halt(input int last);
    decoder_beat_t expected[NumQubits];
    bit            sends   [NumQubits];
    time_t         halt_time;
    int            position;

    clear_taken();
    cfg.herald = '0;
    cfg.herald[4] = 1'b1;
    cfg.herald[7] = 1'b1;
    for (int q = 0; q < NumQubits; q++) begin
      causes[q] = '0;
      lane_window[q] = '0;
      herald_window[q] = '0;
      sends[q] = 1'b0;
    end

    // Qubit 2 has a lane window, 3 a herald window without its herald bit, 4 one with it, 5 none,
    // 6 a lane window but leaves the mask in h + 1. Qubits 7 and 8 have an open herald and a
    // request that waits beside it, 7 with its herald bit, so the herald is the oldest window, and
    // 8 without, so the request is.
    lane_window[2] = '{valid: 1'b1, herald: 1'b0, shelved: 1'b1, index: 8'd17};
    herald_window[3] = '{valid: 1'b1, herald: 1'b1, shelved: 1'b0, index: 8'd5};
    herald_window[4] = '{valid: 1'b1, herald: 1'b1, shelved: 1'b1, index: 8'd9};
    lane_window[6] = '{valid: 1'b1, herald: 1'b0, shelved: 1'b0, index: 8'd1};
    herald_window[7] = '{valid: 1'b1, herald: 1'b1, shelved: 1'b0, index: 8'd30};
    lane_window[7] = '{valid: 1'b1, herald: 1'b0, shelved: 1'b1, index: 8'd31};
    herald_window[8] = '{valid: 1'b1, herald: 1'b1, shelved: 1'b1, index: 8'd40};
    lane_window[8] = '{valid: 1'b1, herald: 1'b0, shelved: 1'b0, index: 8'd41};
    causes[2].late = 1'b1;
    causes[4].timeout = 1'b1;
    causes[7].channel = 1'b1;
    causes[8].adc = 1'b1;
    for (int q = 2; q <= 8; q++) begin
      shot[q] = 32'hABCD_0000 + q;
    end
    t = cycle;
    halt_time = now;
    expected[2] = halt_beat(2, lane_window[2], causes[2], shot[2], halt_time);
    expected[4] = halt_beat(4, herald_window[4], causes[4], shot[4], halt_time);
    expected[7] = halt_beat(7, herald_window[7], causes[7], shot[7], halt_time);
    expected[8] = halt_beat(8, lane_window[8], causes[8], shot[8], halt_time);
    sends[2] = 1'b1;
    sends[4] = 1'b1;
    sends[7] = 1'b1;
    sends[8] = 1'b1;
    halt[8:2] = '1;
    step();

    // The engines' view after the halt must not matter
    lane_window = '0;
    herald_window = '0;
    causes = '0;
    shot[2] = '0;
    cfg.mask[6] = 1'b0;
    steps(14);
    cfg.mask = '1;

    // The beats leave in turn from the qubit after the last one moved, one a cycle from h + 4
    expect_count(4, "halt beats");
    position = 0;
    for (int n = 0; n < NumQubits; n++) begin
      int q = (last + 1 + n) % NumQubits;
      if (sends[q]) begin
        expected[q].seq = next_seq + seq_t'(position);
        expect_beat(position, t + 1 + Latency + position, expected[q], $sformatf(
                    "halt beat of qubit %0d", q));
        position++;
      end
    end
    next_seq += 4;
  endtask

  // Reset with beats in every stage: the port falls at once and comes back empty
  task automatic case_reset_mid_traffic();
    clear_taken();
    tready = 1'b0;
    for (int n = 0; n < 4; n++) begin
      for (int q = 0; q < NumQubits; q++) begin
        send(q, n);
      end
      step();
    end
    steps(3);
    check(tvalid, "beats waiting before the reset");
    rst_n = 1'b0;
    #0.1;
    check(!tvalid, "valid falls with the reset");
    steps(2);
    rst_n = 1'b1;
    tready = 1'b1;
    steps(20);
    expect_count(0, "nothing left after the reset");
    check(seq == '0 && status == 2'b00, "counter and status cleared by the reset");
    next_seq = '0;
  endtask

  // Random traffic: every beat that passes the settings leaves the port exactly once, in its
  // qubit's order, unless it is dropped, and the numbers count beats and drops alike
  decoder_beat_t pushed[NumQubits][$];
  int pushed_total;

  task automatic case_random();
    bit            halt_seen        [NumQubits];
    decoder_pending_t lane_seen     [NumQubits];
    decoder_pending_t herald_seen   [NumQubits];
    cause_t        causes_seen      [NumQubits];
    shot_t         shot_seen        [NumQubits];
    time_t         halt_time        [NumQubits];
    int            position         [NumQubits];
    int            matched;
    int            tready_percent;
    int            result_percent;

    clear_taken();
    pushed_total = 0;
    for (int q = 0; q < NumQubits; q++) begin
      pushed[q].delete();
      halt_seen[q] = 1'b0;
    end
    for (int n = 0; n < RandomCycles; n++) begin
      if (n % 2000 == 0) begin
        tready_percent = $urandom_range(0, 4) * 25;
        result_percent = (tready_percent == 0) ? 1 : $urandom_range(1, 8);
      end
      tready = $urandom_range(1, 100) <= tready_percent;
      if ($urandom_range(0, 99) == 0) begin
        cfg.enable = $urandom_range(0, 7) != 0;
        cfg.mask = 16'($urandom());
        cfg.herald = 16'($urandom());
      end
      for (int q = 0; q < NumQubits; q++) begin
        decoder_pending_t window;

        // Halt beat of the last cycle, judged now
        if (halt_seen[q]) begin
          window = (herald_seen[q].valid && cfg.herald[q]) ? herald_seen[q] : lane_seen[q];
          if (window.valid && cfg.enable && cfg.mask[q]) begin
            decoder_beat_t beat;
            beat = '0;
            beat.halt = 1'b1;
            beat.causes = causes_seen[q];
            beat.causes.halt = 1'b1;
            beat.herald = window.herald;
            beat.shelved = window.shelved;
            beat.index = window.index;
            beat.qubit = qubit_id_t'(q);
            beat.shot = shot_seen[q];
            beat.timestamp = halt_time[q];
            pushed[q].push_back(beat);
            pushed_total++;
          end
          halt_seen[q] = 1'b0;
        end else if ($urandom_range(0, 99) < result_percent) begin
          shot[q] = $urandom();
          causes[q] = cause_t'(CAUSE_WIDTH'($urandom()));
          send(q, $urandom_range(0, 255), qstate_e'($urandom_range(0, 3)), $urandom_range(4, 1024),
               $urandom_range(0, 3) == 0, $urandom_range(0, 1), $urandom_range(0, 7) == 0);
          if (cfg.enable && cfg.mask[q] && (!result[q].tag.herald || cfg.herald[q])) begin
            pushed[q].push_back(result_beat(q, '0));
            pushed_total++;
          end
        end else if ($urandom_range(0, 999) < 5) begin
          lane_window[q] = decoder_pending_t'(11'($urandom()));
          herald_window[q] = decoder_pending_t'(11'($urandom()));
          herald_window[q].herald = 1'b1;
          lane_window[q].herald = 1'b0;
          causes[q] = cause_t'(CAUSE_WIDTH'($urandom()));
          shot[q] = $urandom();
          halt[q] = 1'b1;
          halt_seen[q] = 1'b1;
          lane_seen[q] = lane_window[q];
          herald_seen[q] = herald_window[q];
          causes_seen[q] = causes[q];
          shot_seen[q] = shot[q];
          halt_time[q] = now;
        end
        if ($urandom_range(0, 499) == 0) begin
          seq_value = seq_t'($urandom());
          seq_load = 1'b1;
        end
      end
      step();
    end
    seq_load = 1'b0;
    drain();

    // Each qubit's beats are an ordered subset of what it pushed, and the rest were dropped
    for (int q = 0; q < NumQubits; q++) begin
      position[q] = 0;
    end
    matched = 0;
    foreach (taken[n]) begin
      int q = int'(taken[n].beat.qubit);
      decoder_beat_t beat = taken[n].beat;
      beat.seq = '0;
      while (position[q] < pushed[q].size() && pushed[q][position[q]] != beat) begin
        position[q]++;
      end
      if (position[q] < pushed[q].size()) begin
        matched++;
        position[q]++;
      end else begin
        check(1'b0, $sformatf("random: beat %0d of qubit %0d not among its results in order", n,
                              q));
      end
    end
    check(matched + drops_counted == pushed_total, $sformatf(
          "random: %0d beats and %0d drops for %0d results", matched, drops_counted, pushed_total
          ));
    $display("decoder_tb: random traffic gave %0d beats and %0d drops of %0d results", matched,
             drops_counted, pushed_total);
  endtask

  // Without loads the numbers of the first and the last beat span every beat and drop between
  task automatic case_random_numbers();
    seq_t first_seq;
    int   total;

    clear_taken();
    t = cycle;
    cfg.enable = 1'b1;
    cfg.mask = '1;
    cfg.herald = '1;
    for (int n = 0; n < 3000; n++) begin
      tready = $urandom_range(0, 99) < 50;
      for (int q = 0; q < NumQubits; q++) begin
        if ($urandom_range(0, 99) < 10) begin
          send(q, n % 256);
        end
      end
      step();
    end
    drain();
    total = taken.size();
    if (total > 1) begin
      first_seq = taken[0].beat.seq;
      check(int'(seq_t'(taken[total-1].beat.seq - first_seq)) + 1 == total + drops_counted,
            $sformatf("numbers: %0d beats, %0d drops, first %0d, last %0d", total, drops_counted,
                      first_seq, taken[total-1].beat.seq));
      for (int n = 1; n < total; n++) begin
        check(taken[n].beat.seq != taken[n-1].beat.seq, "numbers: a number given twice");
      end
    end
    check(drops_counted > 0, "numbers: the load of this case drops beats");
  endtask

  initial begin
    start();
    next_seq = '0;
    case_latency_and_fields();
    case_round_robin(11);
    case_queue_drop(11, 1'b0);
    case_queue_drop(11, 1'b1);
    case_fifo_full(10);
    case_seq_load();
    case_halt(4);
    case_reset_mid_traffic();
    case_round_robin(15);
    case_random();
    case_random_numbers();

    $display("decoder_tb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "decoder_tb FAILED");
    end
    $display("decoder_tb PASSED");
    $finish;
  end

endmodule
