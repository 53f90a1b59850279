// Stimulus, reference model and checks of aq_feedforward at one build size

module feedforward_bench
  import aq_pkg::*;
#(
    parameter int NUM_QUBITS = 16,
    parameter int RANDOM_CYCLES = 20000
) (
    output bit done_o,
    output int errors_o
);

  localparam int Sources = MAX_QUBITS;
  localparam int TriggerDelay = FEEDFORWARD_DEPTH;  // lookup in A + 1 to its trigger in A + 4
  localparam int CauseDelay = PLAY_LATENCY;  // lookup to its causes in A + 7, after the port cycle
  localparam int Flight = PLAY_LATENCY;  // cycles A + 1 through A + 6 that a lookup keeps its table
  localparam int Depth = FF_TABLE_DEPTH;
  localparam int IndexNone = int'(MEAS_INDEX_NONE);
  localparam int MaxCycles = 200000;
  // The design needs a mask three cycles before the enable that uses it, and the register bus
  // writes at most every six cycles
  localparam int SettingLead = 3;

  localparam shot_t ShotNow = 32'h0000_0205;
  localparam shot_t ShotOld = 32'h0000_0105;
  localparam shot_t ShotHigh = 32'h8000_0205;
  localparam shot_t ShotNext = 32'h0000_0206;

  logic clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  always #1 clk = ~clk;

  ff_table_cfg_t   [ FF_TABLES-1:0]                cfg;
  logic            [NUM_QUBITS-1:0]                entry_valid;
  feedback_entry_t [NUM_QUBITS-1:0]                entry;
  logic            [NUM_QUBITS-1:0]                req_valid;
  ff_req_t         [NUM_QUBITS-1:0]                req;
  logic            [NUM_QUBITS-1:0]                flush;
  pulse_id_t       [NUM_QUBITS-1:0]                identity_pulse;
  pulse_id_t       [NUM_QUBITS-1:0][FF_PULSES-1:0] ff_pulse;
  logic            [NUM_QUBITS-1:0]                trig_valid;
  drive_req_t      [NUM_QUBITS-1:0]                trig;
  logic            [NUM_QUBITS-1:0]                timeout;
  logic            [NUM_QUBITS-1:0]                adc;
  logic            [NUM_QUBITS-1:0]                busy;
  logic            [ FF_TABLES-1:0]                open;
  logic            [ FF_TABLES-1:0]                host_req;
  logic                                            host_we;
  ff_syndrome_t                                    host_addr;
  ff_entry_t                                       host_wdata;
  ff_entry_t       [ FF_TABLES-1:0]                host_rdata;

  aq_feedforward #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .entry_valid_i   (entry_valid),
      .entry_i         (entry),
      .req_valid_i     (req_valid),
      .req_i           (req),
      .flush_i         (flush),
      .identity_pulse_i(identity_pulse),
      .ff_pulse_i      (ff_pulse),
      .trig_valid_o    (trig_valid),
      .trig_o          (trig),
      .timeout_o       (timeout),
      .adc_o           (adc),
      .busy_o          (busy),
      .open_o          (open),
      .host_req_i      (host_req),
      .host_we_i       (host_we),
      .host_addr_i     (host_addr),
      .host_wdata_i    (host_wdata),
      .host_rdata_o    (host_rdata)
  );

  // Cycle count and watchdog
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%0d qubits, cycle %0d: %s", NUM_QUBITS, cycle, what);
    end
  endtask

  // Reference model. A lookup presented in cycle c (A + 1) uses the settings, the entries and the
  // table RAM as they are in c. It hits when the table is enabled and every source of the mask has
  // a valid entry of the lane's shot and of the index that the lane names for it, never 255. The
  // syndrome takes bit j from the j-th source of the mask in ascending order, 1 when its state is
  // in the state set. A hit triggers in c + 3 with the pulse that the lane's code picks from the
  // pulse IDs of c + 2, unless a flush of the lane comes in c to c + 3. A miss times out and a hit
  // on a faulty entry marks adc in c + 6, the cycle after the port cycle, unless a flush comes in
  // c to c + 5. A table is open in cycle x when its enable is off in x and x - 1 and no lookup of
  // it was presented in x - 5 to x. A host request reaches the RAM two cycles after its check, and
  // a read returns the next cycle.
  typedef enum int {
    OUT_HIT,
    MISS_DISABLED,
    MISS_INVALID,
    MISS_ABSENT,
    MISS_SHOT,
    MISS_INDEX,
    MISS_NONE,
    OUT_KINDS
  } outcome_e;

  typedef struct {
    longint   cycle;
    outcome_e outcome;
    bit       adc;
    int       code;
    int       sources;
  } lookup_t;

  typedef struct {
    longint       cycle;
    int           table_id;
    bit           we;
    ff_syndrome_t addr;
    ff_entry_t    data;
  } host_op_t;

  typedef enum int {
    SET_ENABLE,
    SET_MASK,
    SET_STATES
  } setting_e;

  typedef struct {
    longint   cycle;
    int       table_id;
    setting_e what;
    int       value;
  } setting_op_t;

  ff_entry_t   model_mem       [         FF_TABLES] [    Depth];
  bit          model_written   [         FF_TABLES] [    Depth];
  bit          enable_last     [         FF_TABLES];
  longint      last_lookup     [         FF_TABLES];
  longint      last_setting    [         FF_TABLES];
  lookup_t     model_pending   [        NUM_QUBITS] [        $];
  longint      last_flush      [        NUM_QUBITS];
  pulse_id_t   identity_last   [        NUM_QUBITS];
  pulse_id_t   ff_last         [        NUM_QUBITS] [FF_PULSES];
  bit          read_due;
  int          read_table;
  ff_entry_t   read_expect;
  host_op_t    host_queue      [                 $];
  setting_op_t setting_queue   [                 $];

  // Counts of what the run has seen, so a run that covers nothing fails
  int          seen_outcome    [         OUT_KINDS];
  int          seen_code       [                 4];
  int          seen_sources_hit[FF_MAX_SOURCES + 1];
  int          seen_adc;
  int          seen_cancelled;
  int          seen_host_write;
  int          seen_host_read;
  int          seen_refused;
  int          seen_stalled;

  function automatic int mask_count(input logic [Sources-1:0] mask);
    int n = 0;
    for (int s = 0; s < Sources; s++) begin
      n += int'(mask[s]);
    end
    return n;
  endfunction

  function automatic int model_syndrome(input int t);
    int j = 0;
    int syndrome = 0;
    for (int s = 0; s < Sources; s++) begin
      if (cfg[t].mask[s]) begin
        if (s < NUM_QUBITS && cfg[t].states[int'(entry[s].state)]) begin
          syndrome |= 1 << j;
        end
        j++;
      end
    end
    return syndrome;
  endfunction

  function automatic lookup_t model_lookup(input int q);
    lookup_t l;
    int t = int'(req[q].table_id);
    l.cycle = cycle;
    l.adc = 1'b0;
    l.code = 0;
    l.sources = mask_count(cfg[t].mask);
    l.outcome = OUT_HIT;
    if (!cfg[t].enable) begin
      l.outcome = MISS_DISABLED;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        if (cfg[t].mask[s] && l.outcome == OUT_HIT) begin
          if (s >= NUM_QUBITS) begin
            l.outcome = MISS_ABSENT;
          end else if (!entry_valid[s]) begin
            l.outcome = MISS_INVALID;
          end else if (int'(req[q].index[s]) == IndexNone) begin
            l.outcome = MISS_NONE;
          end else if (entry[s].shot != req[q].shot) begin
            l.outcome = MISS_SHOT;
          end else if (entry[s].index != req[q].index[s]) begin
            l.outcome = MISS_INDEX;
          end
        end
      end
    end
    if (l.outcome == OUT_HIT) begin
      int syndrome = model_syndrome(t);
      if (!model_written[t][syndrome]) begin
        $fatal(1, "testbench looks up table %0d entry %0d that it never wrote", t, syndrome);
      end
      l.code = int'(model_mem[t][syndrome][2*q+:2]);
      for (int s = 0; s < Sources; s++) begin
        if (cfg[t].mask[s] && entry[s].adc_fault) begin
          l.adc = 1'b1;
        end
      end
    end
    return l;
  endfunction

  // The testbench plays the register block: one write and one RAM read may be checked per cycle
  typedef enum int {
    WRITE_NONE,
    WRITE_ENABLE,
    WRITE_MASK,
    WRITE_STATES,
    WRITE_RAM
  } write_kind_e;

  typedef enum int {
    RESULT_NONE,
    RESULT_ACCEPTED,
    RESULT_REFUSED,
    RESULT_STALLED
  } result_e;

  write_kind_e  write_kind;
  int           write_table;
  int           write_value;
  ff_syndrome_t write_addr;
  ff_entry_t    write_data;
  bit           read_valid;
  int           read_op_table;
  ff_syndrome_t read_addr;
  result_e      write_result;
  result_e      read_result;
  longint       read_accepted_cycle;

  // Checks and model update, run in every cycle after the inputs are set
  task automatic model_step();
    bit host_taken_by_write;

    // Read data of last cycle's host read
    if (read_due) begin
      check(host_rdata[read_table] === read_expect, $sformatf(
            "table %0d host read data %h, expected %h",
            read_table,
            host_rdata[read_table],
            read_expect
            ));
      read_due = 1'b0;
    end

    // Lane answers and busy
    for (int q = 0; q < NUM_QUBITS; q++) begin
      bit expect_busy = 1'b0;
      bit expect_trig = 1'b0;
      bit expect_timeout = 1'b0;
      bit expect_adc = 1'b0;
      pulse_id_t expect_pulse = '0;

      for (int k = 0; k < model_pending[q].size(); k++) begin
        if (model_pending[q][k].cycle >= cycle - CauseDelay
            && last_flush[q] < model_pending[q][k].cycle) begin
          expect_busy = 1'b1;
        end
      end
      if (req_valid[q]) begin
        expect_busy = 1'b1;
      end

      // Causes, which a flush of this cycle no longer cancels
      while (model_pending[q].size() != 0 && model_pending[q][0].cycle <= cycle - CauseDelay) begin
        lookup_t l = model_pending[q].pop_front();
        if (l.cycle != cycle - CauseDelay || l.outcome == OUT_HIT && !l.adc) begin
          continue;
        end
        if (last_flush[q] >= l.cycle) begin
          seen_cancelled++;
          continue;
        end
        expect_timeout = l.outcome != OUT_HIT;
        expect_adc = l.adc;
        if (l.outcome != OUT_HIT) begin
          seen_outcome[l.outcome]++;
        end
        if (l.adc) begin
          seen_adc++;
        end
      end

      if (flush[q]) begin
        last_flush[q] = cycle;
      end

      // Triggers
      for (int k = 0; k < model_pending[q].size(); k++) begin
        lookup_t l = model_pending[q][k];
        if (l.cycle == cycle - TriggerDelay && l.outcome == OUT_HIT) begin
          if (last_flush[q] >= l.cycle) begin
            seen_cancelled++;
          end else begin
            expect_trig  = 1'b1;
            expect_pulse = (l.code == 0) ? identity_last[q] : ff_last[q][l.code-1];
            seen_outcome[OUT_HIT]++;
            seen_code[l.code]++;
            seen_sources_hit[l.sources]++;
          end
        end
      end

      check(busy[q] === expect_busy, $sformatf(
            "lane %0d busy %b, expected %b", q, busy[q], expect_busy));
      check(trig_valid[q] === expect_trig && timeout[q] === expect_timeout && adc[q] === expect_adc,
            $sformatf(
            "lane %0d trigger %b timeout %b adc %b, expected %b %b %b",
            q,
            trig_valid[q],
            timeout[q],
            adc[q],
            expect_trig,
            expect_timeout,
            expect_adc
            ));
      if (expect_trig && trig_valid[q]) begin
        check(trig[q].pulse === expect_pulse && trig[q].phase_reset === 1'b0, $sformatf(
              "lane %0d pulse %h phase reset %b, expected %h",
              q,
              trig[q].pulse,
              trig[q].phase_reset,
              expect_pulse
              ));
      end
    end

    // Open tables
    for (int t = 0; t < FF_TABLES; t++) begin
      bit expect_open = !cfg[t].enable && !enable_last[t] && cycle - last_lookup[t] >= Flight;
      for (int q = 0; q < NUM_QUBITS; q++) begin
        if (req_valid[q] && int'(req[q].table_id) == t) begin
          expect_open = 1'b0;
        end
      end
      check(open[t] === expect_open, $sformatf(
            "table %0d open %b, expected %b", t, open[t], expect_open));
    end

    // Lookups of this cycle
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (req_valid[q]) begin
        model_pending[q].push_back(model_lookup(q));
        last_lookup[int'(req[q].table_id)] = cycle;
      end
    end

    // Register accesses checked in this cycle. The write executes first. A RAM read waits a cycle
    // when it meets a RAM write, which needs the same port registers, or a write of its table's
    // enable, which would turn the table on under the read.
    write_result = RESULT_NONE;
    read_result = RESULT_NONE;
    host_taken_by_write = 1'b0;
    if (write_kind != WRITE_NONE) begin
      bit accepted = (write_kind == WRITE_ENABLE) || open[write_table];
      write_result = accepted ? RESULT_ACCEPTED : RESULT_REFUSED;
      if (!accepted) begin
        seen_refused++;
      end else if (write_kind == WRITE_RAM) begin
        host_queue.push_back(host_op_t'{cycle + 2, write_table, 1'b1, write_addr, write_data});
        host_taken_by_write = 1'b1;
      end else begin
        setting_e what = (write_kind == WRITE_ENABLE) ? SET_ENABLE :
                         (write_kind == WRITE_MASK) ? SET_MASK : SET_STATES;
        if (what != SET_ENABLE) begin
          last_setting[write_table] = cycle;
        end else if (write_value != 0 && cycle - last_setting[write_table] < SettingLead) begin
          $fatal(1, "testbench enables table %0d too soon after a setting", write_table);
        end
        setting_queue.push_back(setting_op_t'{cycle + 1, write_table, what, write_value});
      end
    end
    if (read_valid) begin
      if (host_taken_by_write || (write_kind == WRITE_ENABLE && write_table == read_op_table)) begin
        read_result = RESULT_STALLED;
        seen_stalled++;
      end else if (open[read_op_table]) begin
        read_result = RESULT_ACCEPTED;
        read_accepted_cycle = cycle;
        host_queue.push_back(host_op_t'{cycle + 2, read_op_table, 1'b0, read_addr, '0});
      end else begin
        read_result = RESULT_REFUSED;
        seen_refused++;
      end
    end

    // Host request on the RAM port in this cycle
    for (int t = 0; t < FF_TABLES; t++) begin
      if (host_req[t]) begin
        if (host_we) begin
          model_mem[t][int'(host_addr)] = host_wdata;
          model_written[t][int'(host_addr)] = 1'b1;
          seen_host_write++;
        end else begin
          read_due = 1'b1;
          read_table = t;
          read_expect = model_mem[t][int'(host_addr)];
          seen_host_read++;
        end
      end
    end

    for (int t = 0; t < FF_TABLES; t++) begin
      enable_last[t] = cfg[t].enable;
    end
    for (int q = 0; q < NUM_QUBITS; q++) begin
      identity_last[q] = identity_pulse[q];
      for (int k = 0; k < FF_PULSES; k++) begin
        ff_last[q][k] = ff_pulse[q][k];
      end
    end
  endtask

  // One cycle: the model runs before the rising edge, then the next cycle's inputs are set after
  // the falling edge
  task automatic step();
    #0.5;
    model_step();
    @(negedge clk);
    req_valid = '0;
    flush = '0;
    host_req = '0;
    write_kind = WRITE_NONE;
    if (read_result != RESULT_STALLED) begin
      read_valid = 1'b0;
    end
    while (setting_queue.size() != 0 && setting_queue[0].cycle <= cycle) begin
      setting_op_t op = setting_queue.pop_front();
      case (op.what)
        SET_ENABLE: cfg[op.table_id].enable = op.value[0];
        SET_MASK: cfg[op.table_id].mask = op.value[Sources-1:0];
        default: cfg[op.table_id].states = op.value[3:0];
      endcase
    end
    while (host_queue.size() != 0 && host_queue[0].cycle <= cycle) begin
      host_op_t op = host_queue.pop_front();
      if (op.cycle != cycle || host_req != '0) begin
        $fatal(1, "testbench host request out of order");
      end
      host_req[op.table_id] = 1'b1;
      host_we = op.we;
      host_addr = op.addr;
      host_wdata = op.data;
    end
    #0.05;
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  // Stimulus helpers
  task automatic set_entry(input int s, input bit valid, input shot_t shot, input int index,
                           input qstate_e state, input bit fault = 1'b0);
    entry_valid[s] = valid;
    entry[s].shot = shot;
    entry[s].index = MEAS_INDEX_WIDTH'(index);
    entry[s].state = state;
    entry[s].adc_fault = fault;
  endtask

  task automatic ask(input int q, input int t, input shot_t shot, input int index);
    req_valid[q] = 1'b1;
    req[q].table_id = ff_table_t'(t);
    req[q].shot = shot;
    for (int s = 0; s < Sources; s++) begin
      req[q].index[s] = MEAS_INDEX_WIDTH'(index);
    end
  endtask

  task automatic try_write(input write_kind_e kind, input int t, input int value = 0,
                           input int addr = 0, input ff_entry_t data = '0);
    write_kind  = kind;
    write_table = t;
    write_value = value;
    write_addr  = ff_syndrome_t'(addr);
    write_data  = data;
  endtask

  task automatic try_read(input int t, input int addr);
    read_valid = 1'b1;
    read_op_table = t;
    read_addr = ff_syndrome_t'(addr);
  endtask

  // A write that must be taken
  task automatic write_setting(input write_kind_e kind, input int t, input int value = 0,
                               input int addr = 0, input ff_entry_t data = '0);
    try_write(kind, t, value, addr, data);
    step();
    if (write_result != RESULT_ACCEPTED) begin
      $fatal(1, "testbench write %0d of table %0d refused", kind, t);
    end
  endtask

  task automatic wait_open(input int t);
    int n = 0;
    while (!open[t]) begin
      step();
      n++;
      if (n > 100) begin
        $fatal(1, "table %0d never opens", t);
      end
    end
  endtask

  task automatic configure(input int t, input int mask, input int states);
    write_setting(WRITE_ENABLE, t, 0);
    step();
    wait_open(t);
    write_setting(WRITE_MASK, t, mask);
    write_setting(WRITE_STATES, t, states);
    steps(SettingLead - 1);
    write_setting(WRITE_ENABLE, t, 1);
    step();
  endtask

  task automatic fill_table(input int t);
    write_setting(WRITE_ENABLE, t, 0);
    step();
    wait_open(t);
    for (int a = 0; a < Depth; a++) begin
      write_setting(WRITE_RAM, t, 0, a, ff_entry_t'($urandom()));
    end
  endtask

  // Directed checks state their own expectation, apart from the model
  int directed_errors = 0;

  task automatic expect_out(input int q, input bit trig_expected, input bit timeout_expected,
                            input bit adc_expected, input pulse_id_t pulse, input string what);
    checks++;
    if (trig_valid[q] !== trig_expected || timeout[q] !== timeout_expected
        || adc[q] !== adc_expected || (trig_expected && trig[q].pulse !== pulse)) begin
      errors++;
      directed_errors++;
      $error("%0d qubits, cycle %0d: %s: trigger %b pulse %h timeout %b adc %b", NUM_QUBITS, cycle,
             what, trig_valid[q], trig[q].pulse, timeout[q], adc[q]);
    end
  endtask

  task automatic expect_quiet(input int q, input string what);
    expect_out(q, 1'b0, 1'b0, 1'b0, '0, what);
  endtask

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      directed_errors++;
      $error("%0d qubits, cycle %0d: %s", NUM_QUBITS, cycle, what);
    end
  endtask

  // Answer of a lookup by lane q asked now: the trigger in A + 4, a timeout or ADC mark in A + 7,
  // and nothing in the other cycles
  task automatic answer_of(input int q, input bit trig_expected, input bit adc_expected,
                           input pulse_id_t pulse, input string what);
    for (int k = 2; k <= CauseDelay + 2; k++) begin
      step();
      if (k == TriggerDelay + 1) begin
        expect_out(q, trig_expected, 1'b0, 1'b0, pulse, {what, ", trigger"});
      end else if (k == CauseDelay + 1) begin
        expect_out(q, 1'b0, !trig_expected, adc_expected, '0, {what, ", causes"});
      end else begin
        expect_quiet(q, $sformatf("%s, A + %0d", what, k));
      end
    end
  endtask

  function automatic pulse_id_t pulse_of(input int q, input int code);
    return (code == 0) ? identity_pulse[q] : ff_pulse[q][code-1];
  endfunction

  function automatic ff_entry_t word_with(input int q, input int code);
    ff_entry_t word = ff_entry_t'($urandom());
    word[2*q+:2] = 2'(code);
    return word;
  endfunction

  // Random pulse IDs, kept apart so that a wrong pick shows
  task automatic draw_pulses();
    for (int q = 0; q < NUM_QUBITS; q++) begin
      identity_pulse[q] = pulse_id_t'(8'h00 + $urandom_range(0, 63));
      ff_pulse[q][0] = pulse_id_t'(8'h40 + $urandom_range(0, 63));
      ff_pulse[q][1] = pulse_id_t'(8'h80 + $urandom_range(0, 63));
      ff_pulse[q][2] = pulse_id_t'(8'hC0 + $urandom_range(0, 63));
    end
  endtask

  function automatic int random_mask(input int sources, input int width);
    int mask = 0;
    int n = 0;
    while (n < sources) begin
      int s = $urandom_range(0, width - 1);
      if (!mask[s]) begin
        mask[s] = 1'b1;
        n++;
      end
    end
    return mask;
  endfunction

  // Directed cases of the full build
  task automatic directed();
    int code;
    int first_open;
    longint disable_cycle;

    // Case 1: mask 0x00A6 names qubits 1, 2, 5 and 7, and the state set 0010 takes excited as 1
    configure(0, 16'h00A6, 4'b0010);
    write_setting(WRITE_ENABLE, 0, 0);
    step();
    wait_open(0);
    for (int e = 0; e < 16; e++) begin
      write_setting(WRITE_RAM, 0, 0, e, word_with(3, e % 4));
    end
    write_setting(WRITE_RAM, 0, 0, 5, word_with(3, 2));
    write_setting(WRITE_ENABLE, 0, 1);
    for (int s = 0; s < NUM_QUBITS; s++) begin
      set_entry(s, 1'b1, ShotNow, 4, STATE_GROUND);
    end
    set_entry(1, 1'b1, ShotNow, 4, STATE_EXCITED);
    set_entry(5, 1'b1, ShotNow, 4, STATE_EXCITED);
    set_entry(7, 1'b1, ShotNow, 4, STATE_LEAKAGE);
    step();
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b1, 1'b0, ff_pulse[3][1], "case 1 syndrome 0101 picks code 2");

    // Case 2: every state pattern of the four sources gives its own syndrome
    for (int pattern = 0; pattern < 16; pattern++) begin
      set_entry(1, 1'b1, ShotNow, 4, pattern[0] ? STATE_EXCITED : STATE_GROUND);
      set_entry(2, 1'b1, ShotNow, 4, pattern[1] ? STATE_EXCITED : STATE_AMBIGUOUS);
      set_entry(5, 1'b1, ShotNow, 4, pattern[2] ? STATE_EXCITED : STATE_LEAKAGE);
      set_entry(7, 1'b1, ShotNow, 4, pattern[3] ? STATE_EXCITED : STATE_GROUND);
      set_entry(0, 1'b1, ShotNow, 4, pattern[0] ? STATE_GROUND : STATE_EXCITED);
      set_entry(6, 1'b1, ShotNow, 4, pattern[1] ? STATE_GROUND : STATE_EXCITED);
      ask(3, 0, ShotNow, 4);
      code = (pattern == 5) ? 2 : pattern % 4;
      answer_of(3, 1'b1, 1'b0, pulse_of(3, code), $sformatf("case 2 pattern %0d", pattern));
    end

    // Case 3: misses, one source at a time
    set_entry(1, 1'b1, ShotNow, 4, STATE_EXCITED);
    set_entry(2, 1'b1, ShotNow, 4, STATE_GROUND);
    set_entry(5, 1'b1, ShotNow, 4, STATE_EXCITED);
    set_entry(7, 1'b1, ShotNow, 4, STATE_LEAKAGE);
    set_entry(5, 1'b1, ShotOld, 4, STATE_EXCITED);
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b0, 1'b0, '0, "case 3 stale shot with equal low bits");
    set_entry(5, 1'b1, ShotHigh, 4, STATE_EXCITED);
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b0, 1'b0, '0, "case 3 shot differs in bit 31");
    set_entry(5, 1'b1, ShotNow, 4, STATE_EXCITED);
    set_entry(7, 1'b1, ShotNow, 3, STATE_LEAKAGE);
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b0, 1'b0, '0, "case 3 wrong index");
    set_entry(7, 1'b1, ShotNow, 4, STATE_LEAKAGE);
    entry_valid[2] = 1'b0;
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b0, 1'b0, '0, "case 3 invalid entry");
    entry_valid[2] = 1'b1;
    ask(3, 0, ShotNow, 4);
    req[3].index[7] = MEAS_INDEX_NONE;
    set_entry(7, 1'b1, ShotNow, IndexNone, STATE_LEAKAGE);
    answer_of(3, 1'b0, 1'b0, '0, "case 3 index 255 never matches");
    set_entry(7, 1'b1, ShotNow, 4, STATE_LEAKAGE);
    ask(3, 0, ShotNow, 4);
    entry_valid[9] = 1'b0;
    set_entry(12, 1'b1, ShotOld, 0, STATE_EXCITED);
    answer_of(3, 1'b1, 1'b0, ff_pulse[3][1], "case 3 sources outside the mask do not count");
    set_entry(12, 1'b1, ShotNow, 4, STATE_GROUND);
    entry_valid[9] = 1'b1;

    // Case 4: an ADC fault of a source marks the hit, and a miss never carries it
    set_entry(2, 1'b1, ShotNow, 4, STATE_GROUND, 1'b1);
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b1, 1'b1, ff_pulse[3][1], "case 4 fault on a source");
    set_entry(7, 1'b1, ShotNow, 5, STATE_LEAKAGE);
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b0, 1'b0, '0, "case 4 fault with a miss");
    set_entry(7, 1'b1, ShotNow, 4, STATE_LEAKAGE);
    set_entry(2, 1'b1, ShotNow, 4, STATE_GROUND);
    set_entry(11, 1'b1, ShotNow, 4, STATE_GROUND, 1'b1);
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b1, 1'b0, ff_pulse[3][1], "case 4 fault outside the mask");
    set_entry(11, 1'b1, ShotNow, 4, STATE_GROUND);

    // Case 5: a table with an empty mask hits with syndrome 0, and a disabled one misses
    configure(1, 0, 4'b1111);
    write_setting(WRITE_ENABLE, 1, 0);
    step();
    wait_open(1);
    write_setting(WRITE_RAM, 1, 0, 0, word_with(6, 3));
    write_setting(WRITE_ENABLE, 1, 1);
    step();
    ask(6, 1, ShotOld, IndexNone);
    answer_of(6, 1'b1, 1'b0, ff_pulse[6][2], "case 5 empty mask");
    write_setting(WRITE_ENABLE, 1, 0);
    ask(6, 1, ShotOld, 0);
    answer_of(6, 1'b0, 1'b0, '0, "case 5 disabled table");

    // Case 6: the enable of A + 1 counts. A lookup in the cycle the enable rises hits, one in the
    // cycle it falls misses.
    wait_open(1);
    try_write(WRITE_ENABLE, 1, 1);
    step();
    ask(6, 1, ShotOld, 0);
    answer_of(6, 1'b1, 1'b0, ff_pulse[6][2], "case 6 lookup as the enable rises");
    try_write(WRITE_ENABLE, 1, 0);
    ask(6, 1, ShotOld, 0);
    answer_of(6, 1'b1, 1'b0, ff_pulse[6][2], "case 6 lookup in the disable's execute cycle");
    write_setting(WRITE_ENABLE, 1, 1);
    try_write(WRITE_ENABLE, 1, 0);
    step();
    ask(6, 1, ShotOld, 0);
    answer_of(6, 1'b0, 1'b0, '0, "case 6 lookup as the enable falls");

    // Case 7: a flush from the lookup through its trigger cancels a hit, one through the port
    // cycle cancels a miss's timeout, and a flush of another lane cancels nothing
    for (int when = 0; when <= CauseDelay; when++) begin
      ask(3, 0, ShotNow, 4);
      ask(4, 0, ShotNow, 4);
      ask(5, 0, ShotNext, 4);
      for (int k = 0; k <= CauseDelay; k++) begin
        if (k == when) begin
          flush[3] = 1'b1;
          flush[5] = 1'b1;
        end
        if (k == TriggerDelay) begin
          #0.1;
          expect_out(3, when > TriggerDelay, 1'b0, 1'b0, ff_pulse[3][1], $sformatf(
                     "case 7 hit, flush in A + %0d", when + 1));
          expect_out(4, 1'b1, 1'b0, 1'b0, pulse_of(4, int'(model_mem[0][5][9:8])),
                     "case 7 other lane");
        end
        if (k == CauseDelay) begin
          #0.1;
          expect_out(5, 1'b0, when == CauseDelay, 1'b0, '0, $sformatf(
                     "case 7 miss, flush in A + %0d", when + 1));
        end
        step();
      end
    end
    ask(3, 0, ShotNow, 4);
    flush[3] = 1'b1;
    step();
    ask(3, 0, ShotNow, 4);
    answer_of(3, 1'b1, 1'b0, ff_pulse[3][1], "case 7 lookup after the flush");

    // Case 8: lookups in back-to-back cycles by all lanes, each answered in its own cycle
    for (int k = 0; k < 6; k++) begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        ask(q, 0, (k == 2 && q == 9) ? ShotNext : ShotNow, 4);
      end
      step();
    end
    steps(CauseDelay + 1);

    // Case 9: open after a disable with no lookup in flight: the execute cycle W sets the
    // register to 0 from W + 1 and the table opens in W + 2. Host accesses are tried in every
    // cycle around it, and the one RAM port never meets a lookup (the design asserts it).
    write_setting(WRITE_ENABLE, 0, 1);
    steps(4);
    first_open = -1;
    for (int k = -4; k <= 8; k++) begin
      if (k == 0) begin
        try_write(WRITE_ENABLE, 0, 0);
        disable_cycle = cycle;
      end else begin
        try_write(WRITE_RAM, 0, 0, 200 + k + 4, ff_entry_t'($urandom()));
      end
      try_read(0, 5);
      step();
      if (k != 0) begin
        expect_true((write_result == RESULT_ACCEPTED) == (k >= 2), $sformatf(
                    "case 9 write in W %0d %s", k, write_result.name()));
        if (write_result == RESULT_ACCEPTED && first_open < 0) begin
          first_open = k;
        end
      end
      expect_true(read_result == RESULT_STALLED || (read_result == RESULT_ACCEPTED) == (k >= 2),
                  $sformatf("case 9 read in W %0d %s", k, read_result.name()));
    end
    expect_true(first_open == 2, $sformatf("case 9 opens in W + %0d", first_open));
    steps(2);

    // Case 10: a disable while lookups are in flight. The last lookup in W + 1 misses, and the
    // table opens once it has passed its port cycle, in W + 1 + 6.
    write_setting(WRITE_ENABLE, 0, 1);
    steps(2);
    for (int k = -3; k <= 10; k++) begin
      if (k <= 1) begin
        ask(10, 0, ShotNow, 4);
      end
      if (k == 0) begin
        try_write(WRITE_ENABLE, 0, 0);
      end else begin
        try_write(WRITE_RAM, 0, 0, 5, model_mem[0][5]);
      end
      try_read(0, 5);
      step();
      if (k != 0) begin
        expect_true((write_result == RESULT_ACCEPTED) == (k >= 1 + Flight), $sformatf(
                    "case 10 write in W %0d %s", k, write_result.name()));
      end
      expect_true(
          read_result == RESULT_STALLED || (read_result == RESULT_ACCEPTED) == (k >= 1 + Flight),
          $sformatf("case 10 read in W %0d %s", k, read_result.name()));
      // The lookup of W + j triggers in W + j + 3 and times out in W + j + 6, which is the cycle
      // after this step for k = j + 2 and k = j + 5
      if (k == 1 + CauseDelay - 1) begin
        expect_out(10, 1'b0, 1'b1, 1'b0, '0, "case 10 lookup after the disable");
      end else if (k == TriggerDelay - 1) begin
        expect_out(10, 1'b1, 1'b0, 1'b0, pulse_of(10, int'(model_mem[0][5][21:20])),
                   "case 10 lookup in the disable's execute cycle");
      end
    end
    steps(2);

    // Case 11: the enable's execute cycle E. Accesses checked in E - 2 and E - 1 are taken, a read
    // checked in E waits a cycle and is refused, and the first lookup in E + 1 hits.
    try_write(WRITE_RAM, 0, 0, 6, word_with(3, 1));
    step();
    expect_true(write_result == RESULT_ACCEPTED, "case 11 write in E - 2");
    try_read(0, 7);
    step();
    expect_true(read_result == RESULT_ACCEPTED, "case 11 read in E - 1");
    try_read(0, 7);
    try_write(WRITE_ENABLE, 0, 1);
    step();
    expect_true(read_result == RESULT_STALLED, "case 11 read in E waits");
    ask(3, 0, ShotNow, 4);
    step();
    expect_true(read_result == RESULT_REFUSED, "case 11 read in E + 1 refused");
    steps(TriggerDelay - 1);
    expect_out(3, 1'b1, 1'b0, 1'b0, ff_pulse[3][1], "case 11 lookup in E + 1");
    steps(2);

    // Case 12: masks of 0 to 8 sources in every table, each looked up over many state patterns
    for (int sources = 0; sources <= FF_MAX_SOURCES; sources++) begin
      int t = sources % FF_TABLES;
      configure(t, random_mask(sources, Sources), $urandom_range(0, 15));
      for (int n = 0; n < 40; n++) begin
        for (int s = 0; s < NUM_QUBITS; s++) begin
          set_entry(s, 1'b1, ShotNow, 4, qstate_e'($urandom_range(0, 3)));
        end
        ask($urandom_range(0, NUM_QUBITS - 1), t, ShotNow, 4);
        step();
      end
      steps(CauseDelay + 1);
    end
  endtask

  // Random traffic against the model, with tables that the host disables, rewrites and enables
  typedef enum int {
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_SETUP
  } phase_e;

  phase_e phase    [FF_TABLES];
  int     countdown[FF_TABLES];

  task automatic random_entries();
    for (int s = 0; s < NUM_QUBITS; s++) begin
      if ($urandom_range(0, 99) < 4) begin
        int pick = $urandom_range(0, 99);
        shot_t shot = (pick < 90) ? ShotNow : (pick < 95) ? ShotOld : ShotHigh;
        int index = ($urandom_range(0, 9) < 8) ? 4 : ($urandom_range(0, 1) ? 5 : IndexNone);
        set_entry(s, $urandom_range(0, 99) < 92, shot, index, qstate_e'($urandom_range(0, 3)),
                  $urandom_range(0, 99) < 5);
      end
    end
  endtask

  task automatic random_lookups();
    for (int q = 0; q < NUM_QUBITS; q++) begin
      // Lookups go mostly to tables in use, so the others can open for the host
      int t = $urandom_range(0, FF_TABLES - 1);
      if ($urandom_range(0, 99) < 25 && (phase[t] == PHASE_RUN || $urandom_range(0, 99) < 3)) begin
        int pick = $urandom_range(0, 99);
        ask(q, t, (pick < 95) ? ShotNow : ShotNext, 4);
        for (int s = 0; s < Sources; s++) begin
          if ($urandom_range(0, 99) < 2) begin
            req[q].index[s] = ($urandom_range(0, 1) != 0) ? 8'd5 : MEAS_INDEX_NONE;
          end
        end
      end
      if ($urandom_range(0, 999) < 8) begin
        flush[q] = 1'b1;
      end
    end
  endtask

  task automatic random_host();
    int order = $urandom_range(0, FF_TABLES - 1);
    for (int k = 0; k < FF_TABLES; k++) begin
      int t = (order + k) % FF_TABLES;
      if (write_kind != WRITE_NONE) begin
        break;
      end
      case (phase[t])
        PHASE_RUN: begin
          if (countdown[t] > 0) begin
            countdown[t]--;
          end else begin
            try_write(WRITE_ENABLE, t, 0);
            phase[t] = PHASE_DRAIN;
          end
        end
        PHASE_DRAIN: begin
          if (open[t]) begin
            phase[t] = PHASE_SETUP;
            countdown[t] = $urandom_range(1, 30);
          end else if ($urandom_range(0, 3) == 0) begin
            try_write(WRITE_RAM, t, 0, $urandom_range(0, Depth - 1), ff_entry_t'($urandom()));
          end
        end
        default: begin
          int pick = $urandom_range(0, 9);
          if (countdown[t] == 0 && cycle - last_setting[t] < SettingLead) begin
            continue;
          end else if (countdown[t] == 0) begin
            try_write(WRITE_ENABLE, t, 1);
            phase[t] = PHASE_RUN;
            countdown[t] = $urandom_range(20, 400);
          end else if (pick == 0) begin
            int width = (NUM_QUBITS < Sources && $urandom_range(0, 9) < 7) ? NUM_QUBITS : Sources;
            int most = (width < FF_MAX_SOURCES) ? width : FF_MAX_SOURCES;
            try_write(WRITE_MASK, t, random_mask($urandom_range(0, most), width));
            countdown[t]--;
          end else if (pick == 1) begin
            try_write(WRITE_STATES, t, $urandom_range(0, 15));
            countdown[t]--;
          end else begin
            try_write(WRITE_RAM, t, 0, $urandom_range(0, Depth - 1), ff_entry_t'($urandom()));
            countdown[t]--;
          end
        end
      endcase
    end
    if (!read_valid && $urandom_range(0, 9) == 0) begin
      try_read($urandom_range(0, FF_TABLES - 1), $urandom_range(0, Depth - 1));
    end
    if ($urandom_range(0, 999) == 0) begin
      draw_pulses();
    end
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    cfg = '0;
    entry_valid = '0;
    entry = '0;
    req_valid = '0;
    req = '0;
    flush = '0;
    host_req = '0;
    host_we = 1'b0;
    host_addr = '0;
    host_wdata = '0;
    write_kind = WRITE_NONE;
    read_valid = 1'b0;
    read_result = RESULT_NONE;
    read_due = 1'b0;
    draw_pulses();
    for (int t = 0; t < FF_TABLES; t++) begin
      enable_last[t]  = 1'b0;
      last_lookup[t]  = -100;
      last_setting[t] = -100;
      for (int a = 0; a < Depth; a++) begin
        model_written[t][a] = 1'b0;
      end
    end
    for (int q = 0; q < NUM_QUBITS; q++) begin
      last_flush[q] = -100;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    #0.05;

    // Fill every table through the host port and read it back
    for (int t = 0; t < FF_TABLES; t++) begin
      fill_table(t);
    end
    for (int t = 0; t < FF_TABLES; t++) begin
      for (int a = 0; a < Depth; a++) begin
        try_read(t, a);
        step();
        if (read_result != RESULT_ACCEPTED) begin
          $fatal(1, "testbench read back of table %0d refused", t);
        end
      end
    end
    steps(2);

    if (NUM_QUBITS == Sources) begin
      directed();
    end

    for (int t = 0; t < FF_TABLES; t++) begin
      phase[t] = PHASE_SETUP;
      countdown[t] = 0;
    end
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      random_entries();
      random_lookups();
      random_host();
      step();
    end
    for (int t = 0; t < FF_TABLES; t++) begin
      try_write(WRITE_ENABLE, t, 0);
      step();
    end
    steps(Flight + 2);

    // Everything the run must have seen
    for (int k = 0; k < OUT_KINDS; k++) begin
      automatic outcome_e outcome = outcome_e'(k);
      automatic bit needed = (outcome != MISS_ABSENT) || (NUM_QUBITS < Sources);
      check(!needed || seen_outcome[k] > 0, $sformatf("no lookup with outcome %s", outcome.name()));
    end
    for (int k = 0; k < 4; k++) begin
      check(seen_code[k] > 0, $sformatf("no hit with code %0d", k));
    end
    for (int k = 0; k <= FF_MAX_SOURCES; k++) begin
      automatic bit needed = (k <= NUM_QUBITS);
      check(!needed || seen_sources_hit[k] > 0, $sformatf("no hit with %0d sources", k));
    end
    check(seen_adc > 0, "no ADC mark");
    check(seen_cancelled > 0, "no cancelled lookup");
    check(seen_host_write > 0 && seen_host_read > 0, "no host RAM access");
    check(seen_refused > 0, "no refused host access");
    check(seen_stalled > 0, "no read that waited");

    $display("feedforward_bench %0d qubits: %0d checks, %0d errors (%0d in directed cases)",
             NUM_QUBITS, checks, errors, directed_errors);
    $display("  hits %0d, misses: disabled %0d invalid %0d absent %0d shot %0d index %0d none %0d",
             seen_outcome[OUT_HIT], seen_outcome[MISS_DISABLED], seen_outcome[MISS_INVALID],
             seen_outcome[MISS_ABSENT], seen_outcome[MISS_SHOT], seen_outcome[MISS_INDEX],
             seen_outcome[MISS_NONE]);
    $display("  codes %0d %0d %0d %0d, adc %0d, cancelled %0d, host writes %0d reads %0d",
             seen_code[0], seen_code[1], seen_code[2], seen_code[3], seen_adc, seen_cancelled,
             seen_host_write, seen_host_read);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
