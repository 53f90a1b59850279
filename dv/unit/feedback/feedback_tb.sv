// Unit testbench of aq_feedback: arrival, capture deadline, whole-shot match, flush and clear

module feedback_tb;
  import aq_pkg::*;

  localparam int NumQubits = 16;
  localparam int Arrival = FEEDBACK_DEPTH;
  localparam int MaxCycles = 20000;
  localparam int RandomCycles = 6000;
  localparam int IndexNone = int'(MEAS_INDEX_NONE);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic            [NumQubits-1:0] result_valid;
  result_t         [NumQubits-1:0] result;
  logic            [NumQubits-1:0] flush;
  logic            [NumQubits-1:0] clear;
  shot_t           [NumQubits-1:0] shot_of;
  logic            [NumQubits-1:0] own_valid;
  result_t         [NumQubits-1:0] own_result;
  logic            [NumQubits-1:0] capture_valid;
  capture_req_t    [NumQubits-1:0] capture;
  logic            [NumQubits-1:0] capture_rsp_valid;
  capture_rsp_t    [NumQubits-1:0] capture_rsp;
  logic            [NumQubits-1:0] entry_valid;
  feedback_entry_t [NumQubits-1:0] entry;

  aq_feedback #(
      .NUM_QUBITS(NumQubits)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .flush_i            (flush),
      .clear_i            (clear),
      .shot_i             (shot_of),
      .own_valid_o        (own_valid),
      .own_result_o       (own_result),
      .capture_valid_i    (capture_valid),
      .capture_i          (capture),
      .capture_rsp_valid_o(capture_rsp_valid),
      .capture_rsp_o      (capture_rsp),
      .entry_valid_o      (entry_valid),
      .entry_o            (entry)
  );

  // Cycle count and watchdog
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
    end
  end

  // Reference model of the rules: a result driven in cycle t arrives in t + Arrival unless its source
  // is flushed in any cycle from t to the arrival, and a non-herald arrival replaces the source's
  // entry from the next cycle, with the source lane's whole shot number of the arrival cycle. A
  // flush or a clear in cycle f empties the entry from f + 1. A request hits when the entry is
  // valid, shot and index are equal, and the index is not 255. The table outputs show the entries
  // as they are.
  typedef struct {
    bit      valid;
    longint  shot;
    int      index;
    qstate_e state;
    bit      adc_fault;
  } model_entry_t;

  typedef struct {
    int      due;
    bit      herald;
    int      shot_tag;
    int      index;
    qstate_e state;
    bit      adc_fault;
  } model_flight_t;

  model_entry_t  model_table     [NumQubits];
  model_flight_t model_flight    [NumQubits] [$];

  bit            expect_rsp_valid[NumQubits];
  bit            expect_hit      [NumQubits];
  qstate_e       expect_state    [NumQubits];
  bit            expect_fault    [NumQubits];

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Inputs of the current cycle are set first, then this runs before the clock edge
  task automatic model_step();
    bit      arrive     [NumQubits];
    result_t arrive_data[NumQubits];

    // Table as it is
    for (int q = 0; q < NumQubits; q++) begin
      check(entry_valid[q] == model_table[q].valid, $sformatf(
            "source %0d entry valid %0b, expected %0b", q, entry_valid[q], model_table[q].valid));
      if (model_table[q].valid && entry_valid[q]) begin
        check(
            longint'(entry[q].shot) == model_table[q].shot
            && int'(entry[q].index) == model_table[q].index
            && entry[q].state == model_table[q].state
            && entry[q].adc_fault == model_table[q].adc_fault,
            $sformatf("source %0d entry fields", q));
      end
    end

    // Answers to last cycle's captures
    for (int l = 0; l < NumQubits; l++) begin
      check(capture_rsp_valid[l] == expect_rsp_valid[l], $sformatf("lane %0d answer valid", l));
      if (expect_rsp_valid[l] && capture_rsp_valid[l]) begin
        check(capture_rsp[l].hit == expect_hit[l], $sformatf(
              "lane %0d hit %0b, expected %0b", l, capture_rsp[l].hit, expect_hit[l]));
        check(capture_rsp[l].state == (expect_hit[l] ? expect_state[l] : STATE_GROUND), $sformatf(
              "lane %0d state", l));
        check(capture_rsp[l].adc_fault == (expect_hit[l] && expect_fault[l]), $sformatf(
              "lane %0d adc_fault", l));
      end
    end

    // Captures of this cycle see the table as it is now
    for (int l = 0; l < NumQubits; l++) begin
      int src = int'(capture[l].source);
      expect_rsp_valid[l] = capture_valid[l] && !flush[l];
      expect_hit[l] = model_table[src].valid
          && model_table[src].shot == longint'(capture[l].shot)
          && model_table[src].index == int'(capture[l].index)
          && int'(capture[l].index) != IndexNone;
      expect_state[l] = model_table[src].state;
      expect_fault[l] = model_table[src].adc_fault;
    end

    // Results entering now
    for (int q = 0; q < NumQubits; q++) begin
      if (result_valid[q]) begin
        model_flight_t f;
        f.due = cycle + Arrival;
        f.herald = result[q].tag.herald;
        f.shot_tag = int'(result[q].tag.shot);
        f.index = int'(result[q].tag.index);
        f.state = result[q].state;
        f.adc_fault = result[q].adc_fault;
        model_flight[q].push_back(f);
      end
    end

    // Arrivals of this cycle
    for (int q = 0; q < NumQubits; q++) begin
      arrive[q] = 1'b0;
      arrive_data[q] = '0;
      if (model_flight[q].size() != 0 && model_flight[q][0].due == cycle) begin
        model_flight_t f = model_flight[q].pop_front();
        arrive[q] = !flush[q];
        arrive_data[q].tag.herald = f.herald;
        arrive_data[q].tag.shot = SHOT_TAG_WIDTH'(f.shot_tag);
        arrive_data[q].tag.index = MEAS_INDEX_WIDTH'(f.index);
        arrive_data[q].state = f.state;
        arrive_data[q].adc_fault = f.adc_fault;
      end
      check(own_valid[q] == arrive[q], $sformatf(
            "source %0d own_valid %0b, expected %0b", q, own_valid[q], arrive[q]));
      if (arrive[q] && own_valid[q]) begin
        check(
            own_result[q].tag == arrive_data[q].tag && own_result[q].state == arrive_data[q].state
            && own_result[q].adc_fault == arrive_data[q].adc_fault,
            $sformatf("source %0d own result", q));
      end
      if (arrive[q] && !arrive_data[q].tag.herald) begin
        model_table[q].valid = 1'b1;
        model_table[q].shot = longint'(shot_of[q]);
        model_table[q].index = int'(arrive_data[q].tag.index);
        model_table[q].state = arrive_data[q].state;
        model_table[q].adc_fault = arrive_data[q].adc_fault;
      end
    end

    // Flush and clear
    for (int q = 0; q < NumQubits; q++) begin
      if (flush[q]) begin
        model_table[q].valid = 1'b0;
        model_flight[q].delete();
      end
      if (clear[q]) begin
        model_table[q].valid = 1'b0;
      end
    end
  endtask

  // One cycle: inputs were set after the falling edge, the model runs, the rising edge comes
  task automatic step();
    #0.5;
    model_step();
    @(negedge clk);
    result_valid = '0;
    flush = '0;
    clear = '0;
    capture_valid = '0;
    #0.05;
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  // The testbench plays the source lane, whose shot may only change with none of its results in
  // flight
  task automatic send(input int src, input bit herald, input shot_t shot, input int index,
                      input qstate_e state, input bit adc_fault = 1'b0);
    if (shot != shot_of[src]) begin
      if (model_flight[src].size() != 0 || result_valid[src]) begin
        $fatal(1, "testbench changes the shot of source %0d with a result in flight", src);
      end
      shot_of[src] = shot;
    end
    result_valid[src] = 1'b1;
    result[src] = '0;
    result[src].tag.herald = herald;
    result[src].tag.shot = shot[SHOT_TAG_WIDTH-1:0];
    result[src].tag.index = MEAS_INDEX_WIDTH'(index);
    result[src].state = state;
    result[src].adc_fault = adc_fault;
    result[src].i = iq_t'(32'h1000 * src + index);
    result[src].q = iq_t'(-index);
  endtask

  task automatic ask(input int lane, input int src, input shot_t shot, input int index);
    capture_valid[lane]  = 1'b1;
    capture[lane].source = qubit_id_t'(src);
    capture[lane].shot   = shot;
    capture[lane].index  = MEAS_INDEX_WIDTH'(index);
  endtask

  // Directed checks give their expectations from the deadline rule, independent of the model
  int directed_errors = 0;

  task automatic expect_answer(input int lane, input bit hit, input qstate_e state,
                               input string what, input bit adc_fault = 1'b0);
    checks++;
    if (capture_rsp_valid[lane] !== 1'b1 || capture_rsp[lane].hit !== hit
        || (hit && capture_rsp[lane].state !== state)
        || capture_rsp[lane].adc_fault !== (hit && adc_fault)) begin
      errors++;
      directed_errors++;
      $error("cycle %0d: %s: got valid %0b hit %0b state %0d fault %0b, expected hit %0b state %0d",
             cycle, what, capture_rsp_valid[lane], capture_rsp[lane].hit, capture_rsp[lane].state,
             capture_rsp[lane].adc_fault, hit, state);
    end
  endtask

  task automatic expect_own(input int src, input bit valid, input string what);
    checks++;
    if (own_valid[src] !== valid) begin
      errors++;
      directed_errors++;
      $error("cycle %0d: %s: own_valid %0b, expected %0b", cycle, what, own_valid[src], valid);
    end
  endtask

  int deadline;

  // Random shots and indices, close enough to collide
  function automatic shot_t random_shot();
    int pick = $urandom_range(0, 5);
    case (pick)
      0: return 32'h0000_0000;
      1: return 32'h0000_0001;
      2: return 32'h0000_0100;
      3: return 32'h0000_0101;
      4: return 32'h0001_0001;
      default: return 32'h8000_0000;
    endcase
  endfunction

  function automatic int random_index();
    int pick = $urandom_range(0, 4);
    case (pick)
      0: return 0;
      1: return 1;
      2: return 2;
      3: return IndexNone - 1;
      default: return IndexNone;
    endcase
  endfunction

  initial begin
    result_valid = '0;
    result = '0;
    flush = '0;
    clear = '0;
    capture_valid = '0;
    capture = '0;
    shot_of = '0;
    for (int q = 0; q < NumQubits; q++) begin
      model_table[q].valid = 1'b0;
      expect_rsp_valid[q]  = 1'b0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Case 1: the result arrives in the deadline cycle A and the lane asks in A + 1, so it hits
    deadline = cycle + 10;
    steps(deadline - Arrival - cycle);
    send(3, 1'b0, 5, 2, STATE_EXCITED);
    steps(Arrival - 1);
    expect_own(3, 1'b0, "case 1 arrival not early");
    step();
    expect_own(3, 1'b1, "case 1 arrival in deadline cycle");
    step();
    ask(7, 3, 5, 2);
    step();
    expect_answer(7, 1'b1, STATE_EXCITED, "case 1 on deadline");
    expect_own(3, 1'b0, "case 1 arrival single");

    // Case 2: the result arrives in A + 1, one cycle late, so the same request misses
    deadline = cycle + 10;
    steps(deadline - Arrival + 1 - cycle);
    send(4, 1'b0, 5, 2, STATE_GROUND);
    steps(Arrival);
    expect_own(4, 1'b1, "case 2 arrival in deadline + 1");
    ask(7, 4, 5, 2);
    step();
    expect_answer(7, 1'b0, STATE_GROUND, "case 2 one cycle late");
    ask(7, 4, 5, 2);
    step();
    expect_answer(7, 1'b1, STATE_GROUND, "case 2 asked again after arrival");
    step();

    // Case 3: two measures of source 5, the branch uses the second one
    send(5, 1'b0, 6, 0, STATE_GROUND);
    steps(4);
    send(5, 1'b0, 6, 1, STATE_EXCITED);
    steps(Arrival);
    ask(2, 5, 6, 1);
    step();
    expect_answer(2, 1'b0, STATE_GROUND, "case 3 asked in the arrival cycle");
    ask(2, 5, 6, 1);
    step();
    expect_answer(2, 1'b1, STATE_EXCITED, "case 3 second measure");

    // Case 4: a result that arrived long before the branch asks
    send(6, 1'b0, 6, 3, STATE_LEAKAGE);
    steps(200);
    ask(9, 6, 6, 3);
    step();
    expect_answer(9, 1'b1, STATE_LEAKAGE, "case 4 old result");

    // Case 5: the first measure of source 5 has been overwritten by the second
    ask(9, 5, 6, 0);
    step();
    expect_answer(9, 1'b0, STATE_GROUND, "case 5 overwritten");

    // Case 6a: flush of a source with a table entry, a request in the flush cycle still sees it
    send(8, 1'b0, 7, 4, STATE_EXCITED);
    steps(Arrival + 2);
    flush[8] = 1'b1;
    ask(1, 8, 7, 4);
    step();
    expect_answer(1, 1'b1, STATE_EXCITED, "case 6 request in flush cycle");
    ask(1, 8, 7, 4);
    step();
    expect_answer(1, 1'b0, STATE_GROUND, "case 6 entry cleared");

    // Case 6b: a flush two cycles into the broadcast stops the result, its neighbour arrives
    send(9, 1'b0, 7, 5, STATE_EXCITED);
    send(10, 1'b0, 7, 5, STATE_EXCITED);
    steps(2);
    flush[9] = 1'b1;
    step();
    expect_own(9, 1'b0, "case 6 flushed result gone");
    expect_own(10, 1'b1, "case 6 neighbour arrives");
    steps(2);
    ask(0, 9, 7, 5);
    ask(15, 10, 7, 5);
    step();
    expect_answer(0, 1'b0, STATE_GROUND, "case 6 flushed result not in table");
    expect_answer(15, 1'b1, STATE_EXCITED, "case 6 neighbour in table");

    // Case 6c: a flush in the arrival cycle itself
    send(9, 1'b0, 7, 6, STATE_EXCITED);
    steps(Arrival);
    flush[9] = 1'b1;
    #0.05;
    expect_own(9, 1'b0, "case 6 flush in arrival cycle");
    step();
    ask(0, 9, 7, 6);
    step();
    expect_answer(0, 1'b0, STATE_GROUND, "case 6 flush in arrival cycle leaves no entry");

    // Case 7: a herald result reaches its engine only, the lane still sees the earlier entry
    send(11, 1'b0, 8, 3, STATE_EXCITED);
    steps(2);
    send(11, 1'b1, 8, 3, STATE_GROUND);
    steps(Arrival);
    expect_own(11, 1'b1, "case 7 herald arrival");
    step();
    ask(3, 11, 8, 3);
    ask(4, 11, 9, 3);
    step();
    expect_answer(3, 1'b1, STATE_EXCITED, "case 7 herald kept out of the table");
    expect_answer(4, 1'b0, STATE_GROUND, "case 7 other shot misses");

    // Case 8: all lanes read one source in the same cycle
    for (int l = 0; l < NumQubits; l++) begin
      ask(l, 11, 8, 3);
    end
    step();
    for (int l = 0; l < NumQubits; l++) begin
      expect_answer(l, 1'b1, STATE_EXCITED, $sformatf("case 8 lane %0d", l));
    end
    step();

    // Case 9: shot numbers that agree in their low 4 or 8 bits but differ above never match
    send(12, 1'b0, 32'h0000_0105, 0, STATE_EXCITED);
    steps(Arrival + 1);
    ask(0, 12, 32'h0000_0205, 0);
    ask(1, 12, 32'h0000_0105, 0);
    ask(2, 12, 32'h0000_0115, 0);
    ask(3, 12, 32'h8000_0105, 0);
    step();
    expect_answer(0, 1'b0, STATE_GROUND, "case 9 low 8 bits equal");
    expect_answer(1, 1'b1, STATE_EXCITED, "case 9 whole shot equal");
    expect_answer(2, 1'b0, STATE_GROUND, "case 9 low 4 bits equal");
    expect_answer(3, 1'b0, STATE_GROUND, "case 9 top bit differs");

    // Case 10: index 255 never matches, even against an entry of index 255
    send(13, 1'b0, 32'h0000_0033, IndexNone, STATE_EXCITED);
    steps(Arrival + 1);
    ask(0, 13, 32'h0000_0033, IndexNone);
    step();
    expect_answer(0, 1'b0, STATE_GROUND, "case 10 index 255");
    send(13, 1'b0, 32'h0000_0033, IndexNone - 1, STATE_EXCITED);
    steps(Arrival + 1);
    ask(0, 13, 32'h0000_0033, IndexNone - 1);
    ask(1, 13, 32'h0000_0033, IndexNone);
    ask(2, 13, 32'h0000_0033, (IndexNone - 1) % 128);
    step();
    expect_answer(0, 1'b1, STATE_EXCITED, "case 10 index 254");
    expect_answer(1, 1'b0, STATE_GROUND, "case 10 index 255 after 254");
    expect_answer(2, 1'b0, STATE_GROUND, "case 10 index 126 against 254");

    // Case 11: the answer carries the entry's ADC fault, and a miss carries none
    send(14, 1'b0, 32'h0000_0040, 7, STATE_GROUND, 1'b1);
    steps(Arrival + 1);
    ask(0, 14, 32'h0000_0040, 7);
    ask(1, 14, 32'h0000_0040, 6);
    step();
    expect_answer(0, 1'b1, STATE_GROUND, "case 11 fault with ground", 1'b1);
    expect_answer(1, 1'b0, STATE_GROUND, "case 11 miss without fault");
    send(14, 1'b0, 32'h0000_0040, 8, STATE_LEAKAGE, 1'b1);
    steps(Arrival + 1);
    ask(0, 14, 32'h0000_0040, 8);
    step();
    expect_answer(0, 1'b1, STATE_LEAKAGE, "case 11 fault with leakage", 1'b1);

    // Case 12: a loop that branches on its own measure in every pass. Pass 1's result is late,
    // so its branch on index 1 misses, though pass 0's result of index 0 is still in the table.
    send(15, 1'b0, 32'h0000_0077, 0, STATE_EXCITED);
    steps(Arrival + 1);
    ask(0, 15, 32'h0000_0077, 0);
    step();
    expect_answer(0, 1'b1, STATE_EXCITED, "case 12 pass 0");
    send(15, 1'b0, 32'h0000_0077, 1, STATE_GROUND);
    steps(Arrival);
    ask(0, 15, 32'h0000_0077, 1);
    ask(1, 15, 32'h0000_0077, 0);
    step();
    expect_answer(0, 1'b0, STATE_GROUND, "case 12 pass 1 result one cycle late");
    expect_answer(1, 1'b1, STATE_EXCITED, "case 12 pass 0 entry still there");
    ask(0, 15, 32'h0000_0077, 1);
    step();
    expect_answer(0, 1'b1, STATE_GROUND, "case 12 pass 1 result arrived");
    step();

    // Case 13: source 6 takes its next strobe. A request in that cycle still sees the entry, its
    // own lane gets an answer, and from the next cycle every request misses.
    send(6, 1'b0, 32'h0000_0090, 4, STATE_EXCITED);
    steps(Arrival + 3);
    clear[6] = 1'b1;
    ask(6, 6, 32'h0000_0090, 4);
    ask(11, 6, 32'h0000_0090, 4);
    step();
    expect_answer(6, 1'b1, STATE_EXCITED, "case 13 own lane asks in the clear cycle");
    expect_answer(11, 1'b1, STATE_EXCITED, "case 13 request in the clear cycle");
    ask(11, 6, 32'h0000_0090, 4);
    step();
    expect_answer(11, 1'b0, STATE_GROUND, "case 13 entry cleared");
    checks++;
    if (entry_valid[6] !== 1'b0) begin
      errors++;
      directed_errors++;
      $error("cycle %0d: case 13 entry output still valid", cycle);
    end

    // Case 14: the next shot's result fills the cleared entry again, and a clear of one source
    // leaves its neighbour alone
    send(6, 1'b0, 32'h0000_0091, 0, STATE_LEAKAGE);
    send(7, 1'b0, 32'h0000_0091, 0, STATE_GROUND);
    steps(Arrival + 1);
    clear[7] = 1'b1;
    step();
    ask(11, 6, 32'h0000_0091, 0);
    ask(12, 7, 32'h0000_0091, 0);
    step();
    expect_answer(11, 1'b1, STATE_LEAKAGE, "case 14 refilled after clear");
    expect_answer(12, 1'b0, STATE_GROUND, "case 14 neighbour cleared");
    step();

    // Random traffic against the model, with shots that share low bits
    for (int n = 0; n < RandomCycles; n++) begin
      for (int q = 0; q < NumQubits; q++) begin
        if (model_flight[q].size() == 0 && $urandom_range(0, 99) < 5) begin
          shot_of[q] = random_shot();
        end
        if ($urandom_range(0, 99) < 20) begin
          qstate_e state = qstate_e'($urandom_range(0, 3));
          send(q, $urandom_range(0, 3) == 0, shot_of[q], random_index(), state, $urandom_range(0, 3
               ) == 0);
        end
        if ($urandom_range(0, 999) < 8) begin
          flush[q] = 1'b1;
        end
        // A source lane takes a strobe or stops only with none of its results in flight
        if (model_flight[q].size() == 0 && !result_valid[q] && $urandom_range(0, 999) < 15) begin
          clear[q] = 1'b1;
        end
        if ($urandom_range(0, 99) < 40) begin
          ask(q, $urandom_range(0, NumQubits - 1), random_shot(), random_index());
        end
      end
      step();
    end
    steps(Arrival + 2);

    $display("feedback_tb: %0d checks, %0d errors (%0d in directed cases)", checks, errors,
             directed_errors);
    if (errors != 0) begin
      $fatal(1, "feedback_tb FAILED");
    end
    $display("feedback_tb PASSED");
    $finish;
  end

endmodule
