// Unit testbench of the reset engine, the group controller and the drive channels

module engine_tb;
  import aq_pkg::*;

  localparam int unsigned NumEngines = 2;
  localparam int unsigned NumMembers = 4;

  // Timing of the specification, in cycles
  localparam longint FirstWord = 5;  // acceptance to the window's first word
  localparam longint WindowEnd = 4;  // acceptance + length + WindowEnd is the last word E
  localparam longint ResultDelay = 19;  // E to the result at the engine
  localparam longint Feedback = 23;  // E to the trigger at the drive port
  localparam longint ArriveDelay = 21;  // E of the last window to the member's arrival
  localparam longint ResetRecordDelay = 25;  // E of the last window to the reset record
  localparam longint MeasureRecordDelay = 20;  // E to a plain record without the LRU flag
  localparam longint LruRecordDelay = 25;  // E to a plain record with the LRU flag
  localparam longint Issue = longint'(LANE_ISSUE_DEPTH);
  localparam longint PlayLatency = longint'(PLAY_LATENCY);  // lane act to its trigger at the port
  localparam longint PlayLead = PlayLatency - Issue;  // play request to its trigger at the port
  localparam longint LookupLead = longint'(DRIVE_DEPTH);  // feedforward trigger to the port
  localparam longint ReleaseDelay = 2;  // last arrival to the release
  localparam longint HeraldRequest = 3;  // E(k) - W - 3 is the herald window's request
  localparam longint GroupMargin = 32;
  localparam longint TimeLimit = 1000000;

  typedef enum int {
    EV_WINDOW,
    EV_TRIGGER,
    EV_ARRIVE,
    EV_RELEASE,
    EV_HALT,
    EV_RESTART,
    EV_BUSY_FALL,
    EV_PLAYED
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    int unit;
    longint cycle;
    longint data;
  } event_t;

  // A measure or reset record takes its causes when the whole plan is known, since a later window's
  // result can come before it
  typedef struct {
    int unit;
    longint cycle;
    record_desc_t record;
    bit settled;
    bit gave_up;
    longint from;
  } record_entry_t;

  typedef struct {
    qstate_e state;
    bit adc;
    bit missing;
    int i;
    int q;
  } outcome_t;

  typedef struct {
    longint from;
    meas_req_t request;
  } meas_plan_t;

  // Clock, reset and the cycle count that drives now_i
  logic   clk;
  /* verilator lint_off SYNCASYNCNET */  // the design's assertions disable on this reset
  logic   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Engine ports
  qubit_cfg_t     [NumEngines-1:0]       cfg;
  logic           [NumEngines-1:0]       meas_valid;
  meas_req_t      [NumEngines-1:0]       meas;
  logic           [NumEngines-1:0]       meas_ready;
  logic           [NumEngines-1:0]       busy;
  logic           [NumEngines-1:0]       shot_start;
  shot_t          [NumEngines-1:0]       shot;
  logic           [NumEngines-1:0]       shot_end;
  cause_t         [NumEngines-1:0]       lane_cause;
  logic           [NumEngines-1:0]       win_req;
  window_req_t    [NumEngines-1:0]       win_req_data;
  logic           [NumEngines-1:0]       win_deplete;
  logic           [NumEngines-1:0]       own_valid;
  result_t        [NumEngines-1:0]       own_result;
  logic           [NumEngines-1:0]       trig_valid;
  drive_req_t     [NumEngines-1:0]       trig;
  logic           [NumEngines-1:0]       trig_cancel;
  logic           [NumEngines-1:0]       drive_fault;
  logic           [NumEngines-1:0]       drive_played;
  logic           [NumEngines-1:0]       readout_fault;
  logic           [NumEngines-1:0]       engine_arrive;
  logic           [NumEngines-1:0]       record_valid;
  record_desc_t   [NumEngines-1:0]       record;
  counter_event_t [NumEngines-1:0]       counter;
  cause_t         [NumEngines-1:0]       cause_event;
  cause_t         [NumEngines-1:0]       engine_causes;
  decoder_pending_t [NumEngines-1:0]     dec_lane;
  decoder_pending_t [NumEngines-1:0]     dec_herald;

  // Group controller ports
  group_id_t      [NumMembers-1:0]       group_map;
  logic           [NumMembers-1:0]       run_cmd;
  logic           [NumMembers-1:0]       stop_cmd;
  logic           [NumMembers-1:0]       restart_cmd;
  logic           [NumMembers-1:0][23:0] watchdog;
  logic           [NumMembers-1:0]       lane_arrive;
  logic           [NumMembers-1:0]       lane_running;
  pc_t            [NumMembers-1:0]       lane_pc;
  logic           [NumMembers-1:0]       halt_req;
  halt_cause_e    [NumMembers-1:0]       halt_cause;
  pc_t            [NumMembers-1:0]       halt_pc;
  logic           [NumMembers-1:0]       strobe_held;
  logic           [NumMembers-1:0]       strobe_lose;
  logic           [NumMembers-1:0]       member_run;
  logic           [NumMembers-1:0]       member_stop;
  logic           [NumMembers-1:0]       member_restart;
  logic           [NumMembers-1:0]       member_release;
  logic           [NumMembers-1:0]       member_halt;
  logic           [NumMembers-1:0]       halted;
  halt_cause_e    [NumMembers-1:0]       status_cause;
  qubit_id_t      [NumMembers-1:0]       status_lane;
  pc_t            [NumMembers-1:0]       status_pc;

  // Drive channel ports
  logic           [NumEngines-1:0]       play_valid;
  drive_req_t     [NumEngines-1:0]       play;
  logic           [NumEngines-1:0]       ff_valid;
  drive_req_t     [NumEngines-1:0]       ff;
  logic           [NumEngines-1:0]       drive_valid;
  pulse_id_t      [NumEngines-1:0]       drive_pulse;
  logic           [NumEngines-1:0]       drive_phase_reset;
  logic           [NumEngines-1:0]       drive_ready;
  logic           [NumEngines-1:0]       drive_busy;

  for (genvar q = 0; q < NumEngines; q++) begin : g_engine
    aq_reset_engine #(
        .QUBIT(q)
    ) u_engine (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .now_i         (time_t'(cycle)),
        .cfg_i         (cfg[q]),
        .meas_valid_i  (meas_valid[q]),
        .meas_i        (meas[q]),
        .meas_ready_o  (meas_ready[q]),
        .busy_o        (busy[q]),
        .shot_start_i  (shot_start[q]),
        .shot_i        (shot[q]),
        .shot_end_i    (shot_end[q]),
        .lane_cause_i  (lane_cause[q]),
        .win_req_o     (win_req[q]),
        .win_req_data_o(win_req_data[q]),
        .win_deplete_o (win_deplete[q]),
        .window_busy_i (1'b0),
        .own_valid_i   (own_valid[q]),
        .own_result_i  (own_result[q]),
        .trig_valid_o  (trig_valid[q]),
        .trig_o        (trig[q]),
        .trig_cancel_o (trig_cancel[q]),
        .drive_fault_i (drive_fault[q]),
        .drive_played_i(drive_played[q]),
        .readout_fault_i(readout_fault[q]),
        .arrive_o      (engine_arrive[q]),
        .release_i     (member_release[q]),
        .halt_i        (member_halt[q]),
        .restart_i     (member_restart[q]),
        .record_valid_o(record_valid[q]),
        .record_o      (record[q]),
        .counter_o     (counter[q]),
        .cause_event_o (cause_event[q]),
        .causes_o      (engine_causes[q]),
        .dec_lane_o    (dec_lane[q]),
        .dec_herald_o  (dec_herald[q])
    );
  end

  aq_group_ctrl #(
      .NUM_QUBITS(NumMembers)
  ) u_group_ctrl (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .group_i        (group_map),
      .run_cmd_i      (run_cmd),
      .stop_cmd_i     (stop_cmd),
      .restart_cmd_i  (restart_cmd),
      .watchdog_i     (watchdog),
      .lane_arrive_i  (lane_arrive),
      .engine_arrive_i({{(NumMembers - NumEngines) {1'b0}}, engine_arrive}),
      .lane_running_i (lane_running),
      .lane_pc_i      (lane_pc),
      .halt_req_i     (halt_req),
      .halt_cause_i   (halt_cause),
      .halt_pc_i      (halt_pc),
      .strobe_held_i  (strobe_held),
      .strobe_lose_o  (strobe_lose),
      .run_o          (member_run),
      .stop_o         (member_stop),
      .restart_o      (member_restart),
      .release_o      (member_release),
      .halt_o         (member_halt),
      .halted_o       (halted),
      .halt_cause_o   (status_cause),
      .halt_lane_o    (status_lane),
      .halt_pc_o      (status_pc)
  );

  aq_drive_if #(
      .NUM_QUBITS(NumEngines)
  ) u_drive_if (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .play_valid_i       (play_valid),
      .play_i             (play),
      .ff_valid_i         (ff_valid),
      .ff_i               (ff),
      .trig_valid_i       (trig_valid),
      .trig_i             (trig),
      .trig_cancel_i      (trig_cancel),
      .flush_i            (member_halt[NumEngines-1:0]),
      .drive_valid_o      (drive_valid),
      .drive_pulse_o      (drive_pulse),
      .drive_phase_reset_o(drive_phase_reset),
      .drive_ready_i      (drive_ready),
      .fault_o            (drive_fault),
      .played_o           (drive_played),
      .busy_o             (drive_busy)
  );

  // Stimulus plans, keyed by cycle
  meas_plan_t     meas_plan        [NumEngines] [$];
  outcome_t       outcomes         [NumEngines] [$];
  result_t        pending          [NumEngines] [longint];
  bit             plan_not_ready   [NumEngines] [longint];
  bit             plan_readout_fault [NumEngines] [longint];
  drive_req_t     plan_play        [NumEngines] [longint];
  drive_req_t     plan_ff          [NumEngines] [longint];
  cause_t         plan_cause       [NumEngines] [longint];
  shot_t          plan_start       [NumEngines] [longint];
  shot_t          plan_shot        [NumEngines] [longint];
  bit             plan_end         [NumEngines] [longint];
  bit             plan_restart     [NumMembers] [longint];
  halt_cause_e    plan_halt_req    [NumMembers] [longint];
  bit             pc_follows_cycle;

  // Model state of the specification: causes found per qubit and cycle, the current shot's first
  // cycle and what its records have reported
  outcome_t       model_outcomes   [NumEngines] [$];
  cause_t         found            [NumEngines] [longint];
  longint         shot_begin       [NumEngines];
  cause_t         reported         [NumEngines];
  shot_t          shot_number      [NumEngines];

  // Cycles in which a drive channel must be busy, checked only where a test asks for it
  bit             check_busy;
  bit             busy_due         [NumEngines] [longint];

  // Outstanding windows and cause boundaries for the decoder port's view, checked in every cycle
  // where a test asks for it. A lane window is outstanding from the cycle its request is presented
  // and a herald window from the cycle after the result that schedules it, both up to the cycle of
  // their own result.
  typedef struct {
    longint from;
    longint to;
    decoder_pending_t view;
  } pending_span_t;

  // The accumulator starts over at a shot start (keeping the causes of that cycle), at the end of
  // a shot and at a flush or restart, and shows it from the next cycle
  typedef struct {
    longint shown;
    longint first;
  } cause_start_t;

  bit             check_exports;
  pending_span_t  lane_spans       [NumEngines] [$];
  pending_span_t  herald_spans     [NumEngines] [$];
  cause_start_t   cause_starts     [NumEngines] [$];
  bit             plan_ready_low   [NumEngines] [longint];

  // Engine trigger requests and cancels checked in single cycles: a request of the given pulse, or
  // none where the value is -1, and the cancel high or low
  longint         want_request     [NumEngines] [longint];
  bit             want_cancel      [NumEngines] [longint];

  // Expectations
  event_t         expected         [         $];
  record_entry_t  expected_records [         $];
  cause_t         expected_causes  [NumEngines] [longint];
  cause_t         seen_causes      [NumEngines] [longint];
  counter_event_t expected_counts  [NumEngines] [longint];
  counter_event_t seen_counts      [NumEngines] [longint];
  int             errors = 0;
  int             passed = 0;
  int             failed = 0;
  string          test_name;

  function automatic void fail(string message);
    errors++;
    $error("engine_tb: %s: cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic void expect_event(event_kind_e kind, int unit, longint at, longint data);
    expected.push_back('{kind: kind, unit: unit, cycle: at, data: data});
  endfunction

  function automatic void observe(event_kind_e kind, int unit, longint data);
    foreach (expected[i]) begin
      if (expected[i].kind == kind && expected[i].unit == unit && expected[i].cycle == cycle
          && expected[i].data == data) begin
        expected.delete(i);
        return;
      end
    end
    fail($sformatf("unexpected %s of unit %0d, data 0x%0h", kind.name(), unit, data));
  endfunction

  function automatic void expect_record(int unit, longint at, record_desc_t value);
    expected_records.push_back('{unit: unit, cycle: at, record: value, settled: 1'b1,
                               gave_up: 1'b0, from : 0});
  endfunction

  // Measure or reset record whose causes and discard are settled later
  function automatic void expect_window_record(int unit, longint at, record_desc_t value,
                                               bit gave_up);
    expected_records.push_back('{unit: unit, cycle: at, record: value, settled: 1'b0,
                               gave_up: gave_up, from : shot_begin[unit]});
  endfunction

  // Settles the records of a qubit up to cycle last in their order: each carries the causes found
  // before its cycle and marks them as reported
  function automatic void settle(int unit, longint last);
    forever begin
      int pick;
      pick = -1;
      foreach (expected_records[i]) begin
        if (expected_records[i].unit == unit && !expected_records[i].settled
            && expected_records[i].cycle <= last
            && (pick < 0 || expected_records[i].cycle < expected_records[pick].cycle)) begin
          pick = i;
        end
      end
      if (pick < 0) break;
      begin
        record_entry_t entry;
        entry = expected_records[pick];
        entry.record.causes = causes_in(unit, entry.from, entry.cycle - 1);
        entry.record.discard = entry.gave_up || entry.record.causes != '0;
        entry.settled = 1'b1;
        reported[unit] |= entry.record.causes;
        if (entry.record.discard) expect_count(unit, entry.cycle, '{discard: 1'b1, default: 1'b0});
        expected_records[pick] = entry;
      end
    end
  endfunction

  function automatic void observe_record(int unit, record_desc_t value);
    settle(unit, cycle);
    foreach (expected_records[i]) begin
      if (expected_records[i].unit == unit && expected_records[i].cycle == cycle) begin
        if (expected_records[i].record != value) begin
          fail($sformatf(
               "record of qubit %0d is %h, expected %h", unit, value, expected_records[i].record));
        end
        expected_records.delete(i);
        return;
      end
    end
    fail($sformatf(
         "unexpected record of qubit %0d, kind %s, causes %b", unit, value.kind.name(), value.causes
         ));
  endfunction

  function automatic void expect_count(int unit, longint at, counter_event_t bits);
    counter_event_t value;
    value = expected_counts[unit].exists(at) ? expected_counts[unit][at] : '0;
    expected_counts[unit][at] = value | bits;
  endfunction

  // Model of the causes: a cause found in cycle t pulses cause_event in t + 1
  function automatic void add_found(int unit, longint at, cause_t bits);
    cause_t value;
    value = found[unit].exists(at) ? found[unit][at] : '0;
    found[unit][at] = value | bits;
    value = expected_causes[unit].exists(at + 1) ? expected_causes[unit][at+1] : '0;
    expected_causes[unit][at+1] = value | bits;
  endfunction

  function automatic cause_t cause_bit(string name);
    cause_t bits;
    bits = '0;
    case (name)
      "adc": bits.adc = 1'b1;
      "timeout": bits.timeout = 1'b1;
      "state": bits.state = 1'b1;
      "channel": bits.channel = 1'b1;
      "late": bits.late = 1'b1;
      "halt": bits.halt = 1'b1;
      "exhausted": bits.exhausted = 1'b1;
      default: bits = '0;
    endcase
    return bits;
  endfunction

  // Causes of the current shot found before cycle at
  function automatic cause_t causes_in(int unit, longint first, longint last);
    cause_t entries[longint];
    cause_t value;
    entries = found[unit];
    value   = '0;
    foreach (entries[c]) begin
      if (c >= first && c <= last) begin
        value |= entries[c];
      end
    end
    return value;
  endfunction

  function automatic cause_t accumulated(int unit, longint at);
    return causes_in(unit, shot_begin[unit], at - 1);
  endfunction

  // A shot error (adc, timeout, channel or late) found from cycle first to cycle last ends the
  // retries of a reset
  function automatic bit error_between(int unit, longint first, longint last);
    cause_t errors_found;
    errors_found = causes_in(unit, first, last);
    errors_found.exhausted = 1'b0;
    errors_found.halt = 1'b0;
    errors_found.state = 1'b0;
    return errors_found != '0;
  endfunction

  function automatic bit bad_state(qstate_e state);
    return state == STATE_LEAKAGE || state == STATE_AMBIGUOUS;
  endfunction

  function automatic longint round_length(int unit);
    longint gap;
    gap = longint'(cfg[unit].pulse_slot) + longint'(cfg[unit].settle);
    return Feedback + (gap == 0 ? 1 : gap) + longint'(cfg[unit].herald_length);
  endfunction

  // Stimulus and model helpers
  function automatic void give(int unit, qstate_e state, bit adc = 1'b0, bit missing = 1'b0);
    outcome_t value;
    value = '{
        state: state,
        adc: adc,
        missing: missing,
        i: 1000 * unit + 17 * outcomes[unit].size() + 3,
        q: -(5 + outcomes[unit].size())
    };
    outcomes[unit].push_back(value);
    model_outcomes[unit].push_back(value);
  endfunction

  function automatic void lane_cause_at(int unit, longint at, string name);
    cause_t value;
    value = plan_cause[unit].exists(at) ? plan_cause[unit][at] : '0;
    plan_cause[unit][at] = value | cause_bit(name);
    add_found(unit, at, cause_bit(name));
  endfunction

  function automatic void start_shot(int unit, longint at, shot_t number);
    settle(unit, at);
    plan_start[unit][at] = number;
    shot_begin[unit] = at;
    cause_starts[unit].push_back('{shown: at + 1, first: at});
    reported[unit] = '0;
    shot_number[unit] = number;
  endfunction

  // End of a shot, with its shot error record if causes are left unreported
  function automatic void end_shot(int unit, longint at);
    cause_t left;
    record_desc_t value;
    settle(unit, at);
    plan_end[unit][at] = 1'b1;
    left = accumulated(unit, at + 1) & ~reported[unit];
    if (left != '0) begin
      value = '0;
      value.kind = REC_SHOT_ERROR;
      value.qubit = qubit_id_t'(unit);
      value.shot = shot_number[unit];
      value.timestamp = time_t'(at);
      value.causes = left;
      value.discard = 1'b1;
      expect_record(unit, at + 1, value);
      expect_count(unit, at + 1, '{discard: 1'b1, default: 1'b0});
    end
    shot_begin[unit] = at + 1;
    reported[unit]   = '0;
    cause_starts[unit].push_back('{shown: at + 1, first: at + 1});
  endfunction

  // A run segment: the lane shows shot 0 without a start
  function automatic void run_segment(int unit, longint at);
    plan_shot[unit][at] = '0;
    shot_number[unit]   = '0;
  endfunction

  // A window request carries the DEPLETE flag of its measure, with the shelved and herald bits of
  // its tag and its length
  function automatic longint window_data(bit deplete, bit herald, window_len_t length,
                                         bit shelved = 1'b0);
    return longint'({shelved, deplete, herald, length});
  endfunction

  // Lead of a shelved window, 0 without the flag
  function automatic longint lead_of(int unit, bit shelve);
    return shelve ? longint'(cfg[unit].shelve_lead) : 0;
  endfunction

  function automatic void present(int unit, longint at, int length, meas_mode_e mode, int index,
                                  bit lru = 1'b0, bit deplete = 1'b0, bit shelve = 1'b0);
    meas_req_t request;
    decoder_pending_t view;
    longint lead;
    lead = lead_of(unit, shelve);
    request         = '0;
    request.length  = window_len_t'(length);
    request.mode    = mode;
    request.lru     = lru;
    request.shelve  = shelve;
    request.deplete = deplete;
    request.index   = index[MEAS_INDEX_WIDTH-1:0];
    meas_plan[unit].push_back('{from : at, request: request});
    expect_event(EV_WINDOW, unit, at + 1 + lead, window_data(deplete, 1'b0, request.length, shelve));
    view = '{valid: 1'b1, herald: 1'b0, shelved: shelve, index: request.index};
    lane_spans[unit].push_back('{from : at,
                                 to: at + longint'(length) + WindowEnd + lead + ResultDelay,
                                 view: view});
  endfunction

  // Trigger of an engine at the drive port: the channel reports a fault or, when it takes the
  // trigger, played one cycle later, and an lru pulse taken counts one cycle after that. Returns
  // whether the pulse was taken.
  function automatic bit expect_trigger(int unit, longint port, pulse_id_t pulse, bit lru);
    expect_event(EV_TRIGGER, unit, port, longint'(pulse));
    if (plan_play[unit].exists(port - PlayLead) || plan_ff[unit].exists(port - LookupLead)) begin
      add_found(unit, port + 1, cause_bit("channel"));
    end
    if (plan_not_ready[unit].exists(port)) begin
      add_found(unit, port + 1, cause_bit("channel"));
      return 1'b0;
    end
    expect_event(EV_PLAYED, unit, port + 1, 0);
    if (lru) expect_count(unit, port + 2, '{lru: 1'b1, default: 1'b0});
    return 1'b1;
  endfunction

  // Plain measure presented in an idle cycle, so it is accepted in that cycle. With the LRU flag it
  // triggers and its record waits for the drive report. A record_at above 0 gives a record that
  // waits behind an earlier LRU record. Returns the record's cycle.
  function automatic longint expect_measure(int unit, longint at, int length, int index,
                                            bit lru = 1'b0, longint record_at = 0,
                                            bit deplete = 1'b0, bit shelve = 1'b0);
    longint last;
    longint arrival;
    longint done;
    outcome_t result;
    record_desc_t value;
    bit leaked;
    present(unit, at, length, MEAS_PLAIN, index, lru, deplete, shelve);
    last = at + longint'(length) + WindowEnd + lead_of(unit, shelve);
    arrival = last + ResultDelay;
    result = model_outcomes[unit].pop_front();
    leaked = !result.missing && result.state == STATE_LEAKAGE;
    if (result.missing) begin
      add_found(unit, arrival, cause_bit("timeout"));
    end else begin
      if (result.adc) add_found(unit, arrival, cause_bit("adc"));
      if (bad_state(result.state)) begin
        add_found(unit, arrival, cause_bit("state"));
        expect_count(unit, arrival + 1, '{leakage: 1'b1, default: 1'b0});
      end
    end
    value = '0;
    value.kind = REC_MEASURE;
    value.qubit = qubit_id_t'(unit);
    value.shot = shot_number[unit];
    value.timestamp = time_t'(at + FirstWord + lead_of(unit, shelve));
    value.shelved = shelve;
    value.state = result.missing ? STATE_GROUND : result.state;
    value.herald_state = STATE_GROUND;
    value.i = result.missing ? '0 : iq_t'(result.i);
    value.q = result.missing ? '0 : iq_t'(result.q);
    if (lru) begin
      bit taken;
      taken = expect_trigger(unit, last + Feedback,
                             leaked ? cfg[unit].lru_pulse : cfg[unit].identity_pulse, leaked);
      value.lru_count = LRU_COUNT_WIDTH'(taken && leaked);
      done = last + LruRecordDelay;
    end else begin
      done = record_at > 0 ? record_at : last + MeasureRecordDelay;
    end
    expect_window_record(unit, done, value, 1'b0);
    expect_event(EV_BUSY_FALL, unit, done, 0);
    return done;
  endfunction

  // Conditional reset presented in an idle cycle. Returns E of its last window. The member is
  // alone in its group unless released is 0, in which case the caller expects the release.
  // With the LRU flag a leakage result asks for the lru pulse while rounds are left.
  function automatic longint expect_reset(int unit, longint at, int length, int index,
                                          bit released = 1'b1, bit lru = 1'b0,
                                          bit deplete = 1'b0, bit shelve = 1'b0);
    longint last;
    longint arrival;
    longint port;
    longint round;
    outcome_t first;
    outcome_t result;
    bit is_first;
    bit gave_up;
    bit heralded;
    bit leakage_seen;
    bit leaked;
    int attempts;
    int lru_count;
    qstate_e herald_state;
    pulse_id_t pulse;
    record_desc_t value;
    longint shelve_port;
    decoder_pending_t view;
    present(unit, at, length, MEAS_RESET, index, lru, deplete, shelve);
    round = round_length(unit) + lead_of(unit, shelve);
    last = at + longint'(length) + WindowEnd + lead_of(unit, shelve);
    view = '{valid: 1'b1, herald: 1'b1, shelved: shelve, index: index[MEAS_INDEX_WIDTH-1:0]};
    first = model_outcomes[unit].pop_front();
    result = first;
    is_first = 1'b1;
    gave_up = 1'b0;
    heralded = 1'b0;
    leakage_seen = 1'b0;
    attempts = 0;
    lru_count = 0;
    herald_state = STATE_GROUND;
    forever begin
      arrival = last + ResultDelay;
      if (result.missing) begin
        add_found(unit, arrival, cause_bit("timeout"));
        if (!is_first) expect_count(unit, arrival + 1, '{herald_fail: 1'b1, default: 1'b0});
        gave_up = 1'b1;
        break;
      end
      if (!is_first) herald_state = result.state;
      if (result.adc) add_found(unit, arrival, cause_bit("adc"));
      if (bad_state(result.state)) begin
        add_found(unit, arrival, cause_bit("state"));
        expect_count(unit, arrival + 1, '{leakage: 1'b1, default: 1'b0});
        leakage_seen = 1'b1;
      end
      if (!is_first && (result.adc || result.state != STATE_GROUND)) begin
        expect_count(unit, arrival + 1, '{herald_fail: 1'b1, default: 1'b0});
      end
      leaked = lru && result.state == STATE_LEAKAGE;
      if (result.adc || (bad_state(
              result.state
          ) && !leaked) || error_between(
              unit, at, arrival
          )) begin
        gave_up = 1'b1;
        break;
      end
      if (!is_first && result.state == STATE_GROUND) break;
      if (!is_first && attempts > int'(cfg[unit].retry_limit)) begin
        add_found(unit, arrival, cause_bit("exhausted"));
        gave_up = 1'b1;
        break;
      end
      attempts++;
      port = last + Feedback;
      if (leaked) begin
        pulse = cfg[unit].lru_pulse;
      end else if (result.state == STATE_EXCITED) begin
        pulse = shelve ? cfg[unit].shelved_pi_pulse : cfg[unit].pi_pulse;
      end else begin
        pulse = cfg[unit].identity_pulse;
      end
      expect_count(unit, port - 2, '{attempt: 1'b1, default: 1'b0});
      if (expect_trigger(unit, port, pulse, leaked) && leaked) lru_count++;
      if (!cfg[unit].herald_enable) break;
      heralded = 1'b1;
      // The herald's shelve is on the port where the window would have opened, unless a shot
      // error was found in an earlier cycle since the reset's acceptance
      shelve_port = last + round - lead_of(unit, shelve) - longint'(cfg[unit].herald_length) + 1;
      if (shelve && !error_between(unit, at, shelve_port - 1)) begin
        void'(expect_trigger(unit, shelve_port, cfg[unit].shelve_pulse, 1'b0));
      end
      herald_spans[unit].push_back('{from : last + ResultDelay + 1, to: last + round + ResultDelay,
                                     view: view});
      last = last + round;
      expect_event(EV_WINDOW, unit, last - longint'(cfg[unit].herald_length) - HeraldRequest,
                   window_data(deplete, 1'b1, cfg[unit].herald_length, shelve));
      result   = model_outcomes[unit].pop_front();
      is_first = 1'b0;
    end
    expect_event(EV_ARRIVE, unit, last + ArriveDelay, 0);
    if (released) expect_event(EV_RELEASE, unit, last + ArriveDelay + ReleaseDelay, 0);
    value = '0;
    value.kind = REC_RESET;
    value.qubit = qubit_id_t'(unit);
    value.shot = shot_number[unit];
    value.timestamp = time_t'(at + FirstWord + lead_of(unit, shelve));
    value.shelved = shelve;
    value.state = first.missing ? STATE_GROUND : first.state;
    value.i = first.missing ? '0 : iq_t'(first.i);
    value.q = first.missing ? '0 : iq_t'(first.q);
    value.herald_state = herald_state;
    value.attempts = ATTEMPT_WIDTH'(attempts);
    value.leakage_seen = leakage_seen;
    value.heralded = heralded;
    value.lru_count = LRU_COUNT_WIDTH'(lru_count);
    expect_window_record(unit, last + ResetRecordDelay, value, gave_up);
    expect_event(EV_BUSY_FALL, unit, last + ResetRecordDelay, 0);
    return last;
  endfunction

  // Halt record of a flush in cycle at
  function automatic void expect_halt_record(int unit, longint at);
    record_desc_t value;
    settle(unit, at);
    value = '0;
    value.kind = REC_HALT;
    value.qubit = qubit_id_t'(unit);
    value.shot = shot_number[unit];
    value.timestamp = time_t'(at);
    value.causes = accumulated(unit, at + 1) & ~reported[unit];
    value.causes.halt = 1'b1;
    value.discard = 1'b1;
    expect_record(unit, at + 1, value);
    expect_count(unit, at + 1, '{discard: 1'b1, default: 1'b0});
    expect_causes_merge(unit, at + 1, cause_bit("halt"));
  endfunction

  function automatic void expect_causes_merge(int unit, longint at, cause_t bits);
    cause_t value;
    value = expected_causes[unit].exists(at) ? expected_causes[unit][at] : '0;
    expected_causes[unit][at] = value | bits;
  endfunction

  // Drivers, changed between clock edges
  always @(negedge clk) begin
    for (int q = 0; q < NumEngines; q++) begin
      meas_valid[q] <= meas_plan[q].size() != 0 && meas_plan[q][0].from <= cycle;
      meas[q] <= meas_plan[q].size() != 0 ? meas_plan[q][0].request : '0;
      own_valid[q] <= pending[q].exists(cycle) && !member_halt[q];
      own_result[q] <= pending[q].exists(cycle) ? pending[q][cycle] : '0;
      drive_ready[q] <= !plan_not_ready[q].exists(cycle);
      readout_fault[q] <= plan_readout_fault[q].exists(cycle);
      play_valid[q] <= plan_play[q].exists(cycle);
      play[q] <= plan_play[q].exists(cycle) ? plan_play[q][cycle] : '0;
      ff_valid[q] <= plan_ff[q].exists(cycle);
      ff[q] <= plan_ff[q].exists(cycle) ? plan_ff[q][cycle] : '0;
      lane_cause[q] <= plan_cause[q].exists(cycle) ? plan_cause[q][cycle] : '0;
      shot_start[q] <= plan_start[q].exists(cycle);
      if (!rst_n) begin
        shot[q] <= '0;
      end else if (plan_start[q].exists(cycle)) begin
        shot[q] <= plan_start[q][cycle];
      end else if (plan_shot[q].exists(cycle)) begin
        shot[q] <= plan_shot[q][cycle];
      end
      shot_end[q] <= plan_end[q].exists(cycle);
    end
    for (int m = 0; m < NumMembers; m++) begin
      restart_cmd[m] <= plan_restart[m].exists(cycle);
      halt_req[m] <= plan_halt_req[m].exists(cycle);
      halt_cause[m] <= plan_halt_req[m].exists(cycle) ? plan_halt_req[m][cycle] : HALT_NONE;
      lane_pc[m] <= pc_follows_cycle ? pc_t'(cycle + 3 * m) : '0;
    end
  end

  // Monitor and the signal path stand-in: a window requested in cycle c with length L ends in
  // c + L + 3 and its result arrives 19 cycles later with the window's tag
  logic [NumEngines-1:0] busy_q;
  logic [NumEngines-1:0] arrive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= '0;
      arrive_q <= '0;
    end else begin
      for (int q = 0; q < NumEngines; q++) begin
        if (meas_valid[q] && meas_ready[q]) begin
          if (meas_plan[q][0].from != cycle) begin
            fail($sformatf(
                 "measure of qubit %0d presented in %0d accepted late", q, meas_plan[q][0].from));
          end
          void'(meas_plan[q].pop_front());
        end
        if (win_req[q]) begin
          observe(EV_WINDOW, q, window_data(win_deplete[q], win_req_data[q].tag.herald,
                                            win_req_data[q].length, win_req_data[q].tag.shelved));
          if (outcomes[q].size() == 0) begin
            fail($sformatf("window of qubit %0d without an outcome", q));
          end else begin
            outcome_t result;
            result_t  answer;
            result = outcomes[q].pop_front();
            answer = '0;
            answer.state = result.state;
            answer.i = iq_t'(result.i);
            answer.q = iq_t'(result.q);
            answer.adc_fault = result.adc;
            answer.tag = win_req_data[q].tag;
            if (!result.missing) begin
              pending[q][cycle+longint'(win_req_data[q].length)+3+ResultDelay] = answer;
            end
          end
        end
        if (member_halt[q]) begin
          result_t entries[longint];
          entries = pending[q];
          foreach (entries[c]) begin
            if (c >= cycle) pending[q].delete(c);
          end
        end
        if (drive_valid[q]) begin
          observe(EV_TRIGGER, q, longint'({drive_phase_reset[q], drive_pulse[q]}));
        end
        if (meas_ready[q] && plan_ready_low[q].exists(cycle)) begin
          fail($sformatf("qubit %0d ready for a measure", q));
        end
        if (want_request[q].exists(cycle)) begin
          if (want_request[q][cycle] < 0 ? trig_valid[q]
              : !trig_valid[q] || longint'(trig[q].pulse) != want_request[q][cycle]) begin
            fail($sformatf("trigger request of qubit %0d is %0b with pulse 0x%0h", q, trig_valid[q],
                           trig[q].pulse));
          end
        end
        if (want_cancel[q].exists(cycle) && trig_cancel[q] != want_cancel[q][cycle]) begin
          fail($sformatf("cancel of qubit %0d is %0b", q, trig_cancel[q]));
        end
        if (check_exports) check_exports_of(q);
        if (member_halt[q] || member_restart[q]) flush_exports(q);
        if (check_busy && drive_busy[q] != busy_due[q].exists(cycle)) begin
          fail($sformatf("drive channel %0d busy %0b", q, drive_busy[q]));
        end
        if (engine_arrive[q] && !arrive_q[q]) observe(EV_ARRIVE, q, 0);
        if (busy_q[q] && !busy[q]) observe(EV_BUSY_FALL, q, 0);
        if (drive_played[q]) observe(EV_PLAYED, q, 0);
        if (record_valid[q]) observe_record(q, record[q]);
        if (cause_event[q] != '0) seen_causes[q][cycle] = cause_event[q];
        if (counter[q] != '0) seen_counts[q][cycle] = counter[q];
      end
      busy_q   <= busy;
      arrive_q <= engine_arrive;
      for (int m = 0; m < NumMembers; m++) begin
        if (member_release[m]) observe(EV_RELEASE, m, 0);
        if (member_halt[m]) observe(EV_HALT, m, 0);
        if (member_restart[m]) observe(EV_RESTART, m, 0);
        if (member_run[m] || member_stop[m]) fail("run or stop without a command");
      end
    end
  end

  // A record that appears while the next window is already in flight leaves busy high
  function automatic void busy_stays(int unit, longint at);
    foreach (expected[i]) begin
      if (expected[i].kind == EV_BUSY_FALL && expected[i].unit == unit && expected[i].cycle == at)
      begin
        expected.delete(i);
        return;
      end
    end
    fail($sformatf("no busy fall of qubit %0d expected in %0d", unit, at));
  endfunction

  // The decoder port's view of an engine in this cycle
  function automatic decoder_pending_t oldest_span(pending_span_t spans[$]);
    decoder_pending_t view;
    longint from;
    view = '0;
    from = -1;
    foreach (spans[i]) begin
      if (spans[i].from <= cycle && cycle <= spans[i].to && (from < 0 || spans[i].from < from)) begin
        view = spans[i].view;
        from = spans[i].from;
      end
    end
    return view;
  endfunction

  function automatic void check_exports_of(int unit);
    decoder_pending_t want;
    longint start;
    longint shown;
    cause_t causes;
    want = oldest_span(lane_spans[unit]);
    if (want.valid ? dec_lane[unit] != want : dec_lane[unit].valid) begin
      fail($sformatf("lane view of qubit %0d is %p, expected %p", unit, dec_lane[unit], want));
    end
    want = oldest_span(herald_spans[unit]);
    if (want.valid ? dec_herald[unit] != want : dec_herald[unit].valid) begin
      fail($sformatf("herald view of qubit %0d is %p, expected %p", unit, dec_herald[unit], want));
    end
    start = 0;
    shown = -1;
    foreach (cause_starts[unit][i]) begin
      if (cause_starts[unit][i].shown <= cycle && cause_starts[unit][i].shown > shown) begin
        start = cause_starts[unit][i].first;
        shown = cause_starts[unit][i].shown;
      end
    end
    causes = causes_in(unit, start, cycle - 1);
    if (engine_causes[unit] != causes) begin
      fail($sformatf("causes of qubit %0d are %b, expected %b", unit, engine_causes[unit], causes));
    end
  endfunction

  // A flush or restart abandons the outstanding windows after this cycle and clears the causes
  function automatic void flush_exports(int unit);
    foreach (lane_spans[unit][i]) begin
      if (lane_spans[unit][i].from <= cycle && lane_spans[unit][i].to > cycle) begin
        lane_spans[unit][i].to = cycle;
      end
    end
    foreach (herald_spans[unit][i]) begin
      if (herald_spans[unit][i].from <= cycle && herald_spans[unit][i].to > cycle) begin
        herald_spans[unit][i].to = cycle;
      end
    end
    cause_starts[unit].push_back('{shown: cycle + 1, first: cycle + 1});
  endfunction

  // Test bookkeeping
  int errors_before;

  task automatic wait_cycle(longint at);
    while (cycle < at) @(negedge clk);
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors_before = errors;
    rst_n = 1'b0;
    for (int q = 0; q < NumEngines; q++) begin
      cfg[q] = '0;
      cfg[q].pi_pulse = pulse_id_t'(8'h40 + q);
      cfg[q].identity_pulse = pulse_id_t'(8'h20 + q);
      cfg[q].lru_pulse = pulse_id_t'(8'h60 + q);
      cfg[q].herald_length = window_len_t'(4);
      cfg[q].shelve_pulse = pulse_id_t'(8'h80 + q);
      cfg[q].shelved_pi_pulse = pulse_id_t'(8'ha0 + q);
      cfg[q].shelve_lead = SHELVE_LEAD_WIDTH'(SHELVE_LEAD_MIN);
      cfg[q].group = group_id_t'(q);
      meas_plan[q].delete();
      outcomes[q].delete();
      model_outcomes[q].delete();
      pending[q].delete();
      plan_not_ready[q].delete();
      plan_readout_fault[q].delete();
      plan_play[q].delete();
      plan_ff[q].delete();
      busy_due[q].delete();
      lane_spans[q].delete();
      herald_spans[q].delete();
      cause_starts[q].delete();
      plan_ready_low[q].delete();
      want_request[q].delete();
      want_cancel[q].delete();
      plan_cause[q].delete();
      plan_start[q].delete();
      plan_shot[q].delete();
      plan_end[q].delete();
      found[q].delete();
      expected_causes[q].delete();
      seen_causes[q].delete();
      expected_counts[q].delete();
      seen_counts[q].delete();
      shot_begin[q] = 0;
      reported[q] = '0;
      shot_number[q] = '0;
    end
    for (int m = 0; m < NumMembers; m++) begin
      plan_restart[m].delete();
      plan_halt_req[m].delete();
      group_map[m] = group_id_t'(m);
      watchdog[m] = '0;
      lane_arrive[m] = 1'b0;
      lane_running[m] = m < NumEngines;
      halt_pc[m] = '0;
      strobe_held[m] = 1'b0;
    end
    run_cmd = '0;
    stop_cmd = '0;
    pc_follows_cycle = 1'b0;
    check_busy = 1'b0;
    check_exports = 1'b1;
    expected.delete();
    expected_records.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic void compare_causes(int unit, cause_t want[longint], cause_t seen[longint]);
    foreach (want[c]) begin
      if (!seen.exists(c) || seen[c] != want[c]) begin
        fail($sformatf(
             "cause event of qubit %0d at %0d is %b, expected %b",
             unit,
             c,
             seen.exists(
                 c
             ) ? seen[c] : cause_t'('0),
             want[c]
             ));
      end
    end
    foreach (seen[c]) begin
      if (!want.exists(c)) begin
        fail($sformatf("unexpected cause event of qubit %0d at %0d: %b", unit, c, seen[c]));
      end
    end
  endfunction

  function automatic void compare_counts(int unit, counter_event_t want[longint],
                                         counter_event_t seen[longint]);
    foreach (want[c]) begin
      if (!seen.exists(c) || seen[c] != want[c]) begin
        fail($sformatf(
             "counter event of qubit %0d at %0d is %b, expected %b",
             unit,
             c,
             seen.exists(
                 c
             ) ? seen[c] : counter_event_t'('0),
             want[c]
             ));
      end
    end
    foreach (seen[c]) begin
      if (!want.exists(c)) begin
        fail($sformatf("unexpected counter event of qubit %0d at %0d: %b", unit, c, seen[c]));
      end
    end
  endfunction

  task automatic end_test(longint stop_at);
    wait_cycle(stop_at);
    for (int q = 0; q < NumEngines; q++) settle(q, stop_at);
    foreach (expected[i]) begin
      fail($sformatf(
           "missing %s of unit %0d at %0d, data 0x%0h",
           expected[i].kind.name(),
           expected[i].unit,
           expected[i].cycle,
           expected[i].data
           ));
    end
    foreach (expected_records[i]) begin
      fail($sformatf(
           "missing %s record of qubit %0d at %0d",
           expected_records[i].record.kind.name(),
           expected_records[i].unit,
           expected_records[i].cycle
           ));
    end
    for (int q = 0; q < NumEngines; q++) begin
      compare_causes(q, expected_causes[q], seen_causes[q]);
      compare_counts(q, expected_counts[q], seen_counts[q]);
      if (outcomes[q].size() != 0) fail($sformatf("qubit %0d left outcomes unused", q));
      if (meas_plan[q].size() != 0) fail($sformatf("qubit %0d left measures unaccepted", q));
    end
    if (errors == errors_before) begin
      passed++;
      $display("engine_tb: %s passed", test_name);
    end else begin
      failed++;
      $display("engine_tb: %s FAILED", test_name);
    end
  endtask

  // Tests
  function automatic void check_value(string what, longint got, longint want);
    if (got != want) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, got, want));
  endfunction

  function automatic void set_herald(int unit, int limit, int pulse_slot, int settle, int length);
    cfg[unit].herald_enable = 1'b1;
    cfg[unit].retry_limit = RETRY_WIDTH'(limit);
    cfg[unit].pulse_slot = SLOT_WIDTH'(pulse_slot);
    cfg[unit].settle = SLOT_WIDTH'(settle);
    cfg[unit].herald_length = window_len_t'(length);
  endfunction

  // Plain measures, lane causes, the shot error record and a run segment
  task automatic test_plain_causes();
    longint done;
    begin_test("plain_causes");
    start_shot(0, 20, shot_t'(32'h0001_0105));
    give(0, STATE_GROUND);
    done = expect_measure(0, 30, 8, 0);
    lane_cause_at(0, done + 8, "adc");
    give(0, STATE_EXCITED);
    done = expect_measure(0, done + 18, 4, 1);
    lane_cause_at(0, done + 12, "state");
    end_shot(0, done + 22);
    run_segment(0, done + 30);
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, done + 40, 6, 0);
    end_shot(0, done + 3);
    start_shot(0, done + 20, shot_t'(7));
    give(0, STATE_GROUND, 1'b1);
    lane_cause_at(0, done + 31, "late");
    done = expect_measure(0, done + 30, 5, 0);
    end_shot(0, done + 5);
    end_test(done + 40);
  endtask

  // One round per reset: both pulses, and a drive fault on the only trigger
  task automatic test_single_round();
    longint last;
    longint at;
    begin_test("single_round");
    start_shot(0, 10, shot_t'(1));
    give(0, STATE_EXCITED);
    last = expect_reset(0, 20, 16, 0);
    give(0, STATE_GROUND);
    last = expect_reset(0, last + ResetRecordDelay + 5, 8, 1);
    at = last + ResetRecordDelay + 5;
    plan_not_ready[0][at+12+WindowEnd+Feedback] = 1'b1;
    give(0, STATE_EXCITED);
    last = expect_reset(0, at, 12, 2);
    end_shot(0, last + ResetRecordDelay + 3);
    end_test(last + 80);
  endtask

  // The example of the specification: P = 10, S = 5, W = 6 and E(0) = 1000
  task automatic test_herald_example();
    longint last;
    begin_test("herald_example");
    set_herald(0, 3, 10, 5, 6);
    check_value("round length", round_length(0), 44);
    start_shot(0, 900, shot_t'(3));
    give(0, STATE_EXCITED);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, 1000 - 16 - WindowEnd, 16, 0);
    check_value("last window end", last, 1088);
    end_shot(0, last + ResetRecordDelay + 2);
    end_test(last + 80);
  endtask

  // Every retry limit with heralds that stay excited: limit + 1 rounds, exhausted and discard,
  // and the cause stays with the later records of the shot
  task automatic test_exhausted();
    longint at;
    longint last;
    longint first_end;
    longint done;
    begin_test("exhausted");
    at = 20;
    for (int limit = 0; limit <= 7; limit++) begin
      wait_cycle(at - 5);
      set_herald(0, limit, 2, 1, 4 + limit);
      start_shot(0, at, shot_t'(100 + limit));
      for (int k = 0; k <= limit + 1; k++) give(0, STATE_EXCITED);
      first_end = at + 10 + 8 + WindowEnd;
      last = expect_reset(0, at + 10, 8, 0);
      if (last != first_end + longint'(limit + 1) * round_length(0)) begin
        fail($sformatf("limit %0d: last window end %0d", limit, last));
      end
      give(0, STATE_GROUND);
      done = expect_measure(0, last + ResetRecordDelay + 1, 4, 1);
      end_shot(0, done + 2);
      at = done + 20;
    end
    end_test(at + 20);
  endtask

  // Herald errors: missing, ADC fault, ambiguous; first result leakage, ambiguous and missing
  task automatic test_herald_errors();
    longint last;
    longint done;
    begin_test("herald_errors");
    set_herald(0, 2, 4, 4, 5);
    start_shot(0, 10, shot_t'(11));
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND, 1'b0, 1'b1);
    last = expect_reset(0, 20, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(12));
    give(0, STATE_GROUND);
    give(0, STATE_GROUND, 1'b1);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(13));
    give(0, STATE_EXCITED);
    give(0, STATE_AMBIGUOUS);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(14));
    give(0, STATE_LEAKAGE);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0);
    give(0, STATE_GROUND);
    done = expect_measure(0, last + ResetRecordDelay + 1, 4, 1);
    end_shot(0, done + 1);
    start_shot(0, done + 3, shot_t'(15));
    give(0, STATE_AMBIGUOUS, 1'b1);
    last = expect_reset(0, done + 4, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(16));
    give(0, STATE_EXCITED, 1'b0, 1'b1);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);
  endtask

  // A drive channel not ready on a retry's trigger gives up at the next herald result
  task automatic test_drive_retry();
    longint first_end;
    longint last;
    begin_test("drive_retry");
    set_herald(0, 3, 6, 0, 8);
    start_shot(0, 10, shot_t'(21));
    first_end = 20 + 8 + WindowEnd;
    plan_not_ready[0][first_end+round_length(0)+Feedback] = 1'b1;
    give(0, STATE_EXCITED);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, 20, 8, 0);
    check_value("last window end", last, first_end + 2 * round_length(0));
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);
  endtask

  // Lane shot errors end the retries from the acceptance cycle on, and a lane state strobe only
  // marks the record
  task automatic test_lane_errors();
    longint first_end;
    longint last;
    begin_test("lane_errors");
    set_herald(0, 5, 3, 3, 4);
    start_shot(0, 10, shot_t'(31));
    first_end = 20 + 8 + WindowEnd;
    lane_cause_at(0, first_end + round_length(0) + 5, "late");
    give(0, STATE_EXCITED);
    give(0, STATE_EXCITED);
    last = expect_reset(0, 20, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(32));
    lane_cause_at(0, last + ResetRecordDelay + 4, "adc");
    give(0, STATE_EXCITED);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(33));
    lane_cause_at(0, last + ResetRecordDelay + 10, "state");
    give(0, STATE_GROUND);
    give(0, STATE_GROUND);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);
  endtask

  // Two members with different rounds, the example of the specification: released together after
  // the later arrival in 1151, within the completion bound of 1219
  task automatic test_group_bound();
    longint last[2];
    longint first_end[2];
    longint release_at;
    longint round_max;
    begin_test("group_bound");
    group_map[1] = group_id_t'(0);
    set_herald(0, 2, 3, 2, 8);
    set_herald(1, 1, 20, 0, 16);
    check_value("round of member 0", round_length(0), 36);
    check_value("round of member 1", round_length(1), 59);
    start_shot(0, 900, shot_t'(41));
    start_shot(1, 900, shot_t'(41));
    give(0, STATE_EXCITED);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    give(1, STATE_EXCITED);
    give(1, STATE_EXCITED);
    give(1, STATE_EXCITED);
    first_end[0] = 1000;
    first_end[1] = 1010;
    last[0] = expect_reset(0, first_end[0] - 8 - WindowEnd, 8, 0, 1'b0);
    last[1] = expect_reset(1, first_end[1] - 4 - WindowEnd, 4, 0, 1'b0);
    check_value("last window end of member 0", last[0], 1072);
    check_value("last window end of member 1", last[1], 1128);
    release_at = (last[0] > last[1] ? last[0] : last[1]) + ArriveDelay + ReleaseDelay;
    check_value("release", release_at, 1151);
    expect_event(EV_RELEASE, 0, release_at, 0);
    expect_event(EV_RELEASE, 1, release_at, 0);
    round_max = round_length(0) > round_length(1) ? round_length(0) : round_length(1);
    if (release_at > first_end[1] + 3 * round_max + GroupMargin) begin
      fail($sformatf("release in %0d is past the completion bound", release_at));
    end
    end_shot(0, last[0] + ResetRecordDelay + 1);
    end_shot(1, last[1] + ResetRecordDelay + 1);
    end_test(release_at + 80);

    begin_test("group_early_give_up");
    group_map[1] = group_id_t'(0);
    set_herald(1, 7, 2, 2, 4);
    start_shot(0, 10, shot_t'(42));
    start_shot(1, 10, shot_t'(42));
    give(0, STATE_LEAKAGE);
    for (int k = 0; k < 9; k++) give(1, STATE_EXCITED);
    last[0] = expect_reset(0, 20, 8, 0, 1'b0);
    last[1] = expect_reset(1, 20, 8, 0, 1'b0);
    release_at = last[1] + ArriveDelay + ReleaseDelay;
    if (release_at - (20 + 8 + WindowEnd) > 8 * round_length(1) + GroupMargin) begin
      fail($sformatf("release in %0d is past the completion bound", release_at));
    end
    expect_event(EV_RELEASE, 0, release_at, 0);
    expect_event(EV_RELEASE, 1, release_at, 0);
    end_shot(0, last[0] + ResetRecordDelay + 1);
    end_shot(1, last[1] + ResetRecordDelay + 1);
    end_test(release_at + 80);
  endtask

  // Restart of a running group: a flush like a halt with halt records, then the restart. The flush
  // comes in the first stage of the reset's trigger, or in its port cycle. The reset's first result
  // reads excited and causes nothing.
  task automatic restart_running(string name, longint command_offset);
    longint first_end;
    longint command_at;
    longint flush_at;
    longint done;
    begin_test(name);
    group_map[1] = group_id_t'(0);
    set_herald(0, 3, 4, 4, 6);
    start_shot(0, 10, shot_t'(51));
    start_shot(1, 10, shot_t'(52));
    lane_cause_at(1, 30, "late");
    present(0, 40, 8, MEAS_RESET, 0);
    give(0, STATE_EXCITED);
    void'(model_outcomes[0].pop_front());
    first_end = 40 + 8 + WindowEnd;
    command_at = first_end + command_offset;
    flush_at = command_at + 1;
    plan_restart[0][command_at] = 1'b1;
    plan_not_ready[0][first_end+Feedback] = 1'b1;
    expect_count(0, first_end + Feedback - 2, '{attempt: 1'b1, default: 1'b0});
    herald_spans[0].push_back('{from : first_end + ResultDelay + 1,
                               to: first_end + round_length(0) + ResultDelay,
                               view: '{valid: 1'b1, herald: 1'b1, shelved: 1'b0, index: '0}});
    if (flush_at == first_end + Feedback) begin
      expect_event(EV_TRIGGER, 0, first_end + Feedback, longint'(cfg[0].pi_pulse));
    end
    expect_event(EV_HALT, 0, flush_at, 0);
    expect_event(EV_HALT, 1, flush_at, 0);
    expect_halt_record(0, flush_at);
    expect_halt_record(1, flush_at);
    expect_event(EV_RESTART, 0, flush_at + 1, 0);
    expect_event(EV_RESTART, 1, flush_at + 1, 0);
    expect_event(EV_BUSY_FALL, 0, flush_at + 1, 0);
    for (int q = 0; q < NumEngines; q++) begin
      shot_begin[q] = flush_at + 1;
      reported[q]   = '0;
      run_segment(q, flush_at + 2);
    end
    give(0, STATE_GROUND);
    done = expect_measure(0, flush_at + 2, 4, 0);
    while (cycle < done + 30) begin
      wait_cycle(cycle + 1);
      if (halted[0] || status_cause[0] != HALT_NONE) fail("restart set the halted status");
      if (cycle == flush_at + 2) lane_running[1:0] = 2'b00;
    end
    end_test(done + 40);
  endtask

  task automatic test_restart_running();
    restart_running("restart_running", Feedback - 2);
    restart_running("restart_port_cycle", Feedback - 1);
  endtask

  // A restart drops a release under way and ignores a halt request in its flush cycle, and a halt
  // request in the command's cycle wins over the restart
  task automatic test_restart_barrier();
    begin_test("restart_barrier");
    group_map[1] = group_id_t'(0);
    start_shot(0, 10, shot_t'(71));
    start_shot(1, 10, shot_t'(72));
    plan_restart[0][41]  = 1'b1;
    plan_halt_req[1][42] = HALT_RUNOFF;
    expect_event(EV_HALT, 0, 42, 0);
    expect_event(EV_HALT, 1, 42, 0);
    expect_halt_record(0, 42);
    expect_halt_record(1, 42);
    expect_event(EV_RESTART, 0, 43, 0);
    expect_event(EV_RESTART, 1, 43, 0);
    wait_cycle(20);
    lane_arrive[0] = 1'b1;
    wait_cycle(40);
    lane_arrive[1] = 1'b1;
    wait_cycle(43);
    lane_arrive[1:0]  = 2'b00;
    lane_running[1:0] = 2'b00;
    for (int q = 0; q < NumEngines; q++) begin
      shot_begin[q] = 43;
      reported[q]   = '0;
    end
    while (cycle < 60) begin
      wait_cycle(cycle + 1);
      if (halted[0]) fail("restart set the halted status");
    end
    lane_running[1:0] = 2'b11;
    plan_restart[0][70] = 1'b1;
    plan_halt_req[0][70] = HALT_TARGET;
    expect_event(EV_HALT, 0, 71, 0);
    expect_event(EV_HALT, 1, 71, 0);
    expect_halt_record(0, 71);
    expect_halt_record(1, 71);
    wait_cycle(72);
    lane_running[1:0] = 2'b00;
    check_value("halted", longint'(halted[0]), 1);
    check_value("halt cause", longint'(status_cause[0]), longint'(HALT_TARGET));
    check_value("halt lane", longint'(status_lane[0]), 0);
    end_test(100);
  endtask

  // A halt keeps the record that appears in its own cycle and abandons the window after it, so busy
  // stays up until the flush
  task automatic test_halt_record_cycle();
    longint done;
    begin_test("halt_record_cycle");
    start_shot(0, 10, shot_t'(81));
    give(0, STATE_EXCITED, 1'b1);
    done = expect_measure(0, 20, 4, 0);
    present(0, 24, 4, MEAS_PLAIN, 1);
    give(0, STATE_GROUND);
    void'(model_outcomes[0].pop_front());
    for (int i = expected.size() - 1; i >= 0; i--) begin
      if (expected[i].kind == EV_BUSY_FALL && expected[i].cycle == done) expected.delete(i);
    end
    plan_halt_req[0][done-1] = HALT_WINDOW;
    expect_event(EV_HALT, 0, done, 0);
    expect_halt_record(0, done);
    expect_event(EV_BUSY_FALL, 0, done + 1, 0);
    wait_cycle(done + 1);
    lane_running[0] = 1'b0;
    end_test(done + 60);
  endtask

  // Restart of a stopped group, and of a halted one
  task automatic test_restart_stopped_halted();
    begin_test("restart_stopped");
    lane_running[1:0]   = 2'b00;
    plan_restart[0][20] = 1'b1;
    plan_restart[1][30] = 1'b1;
    expect_event(EV_RESTART, 0, 21, 0);
    expect_event(EV_RESTART, 1, 31, 0);
    end_test(60);

    begin_test("restart_halted");
    group_map[1] = group_id_t'(0);
    start_shot(0, 10, shot_t'(61));
    start_shot(1, 10, shot_t'(62));
    lane_cause_at(0, 20, "timeout");
    halt_pc[1] = pc_t'(9'h55);
    plan_halt_req[1][30] = HALT_OPCODE;
    expect_event(EV_HALT, 0, 31, 0);
    expect_event(EV_HALT, 1, 31, 0);
    expect_halt_record(0, 31);
    expect_halt_record(1, 31);
    plan_restart[0][50] = 1'b1;
    expect_event(EV_RESTART, 0, 51, 0);
    expect_event(EV_RESTART, 1, 51, 0);
    wait_cycle(30);
    check_value("halted before the halt", longint'(halted[0]), 0);
    wait_cycle(31);
    check_value("halted", longint'(halted[0]), 1);
    wait_cycle(32);
    lane_running[1:0] = 2'b00;
    check_value("halt cause", longint'(status_cause[0]), longint'(HALT_OPCODE));
    check_value("halt lane", longint'(status_lane[0]), 1);
    check_value("halt PC", longint'(status_pc[0]), 'h55);
    wait_cycle(50);
    check_value("halted at the restart", longint'(halted[0]), 1);
    wait_cycle(51);
    check_value("halted after the restart", longint'(halted[0]), 0);
    check_value("halt cause after the restart", longint'(status_cause[0]), longint'(HALT_NONE));
    end_test(80);
  endtask

  // Barrier watchdog: member 3 never arrives while member 2 waits from cycle a
  task automatic watchdog_trip(longint wait_from, int limit);
    longint halt_at;
    halt_at = wait_from + longint'(limit) + 1;
    expect_event(EV_HALT, 2, halt_at, 0);
    expect_event(EV_HALT, 3, halt_at, 0);
    wait_cycle(wait_from);
    lane_arrive[2] = 1'b1;
    wait_cycle(halt_at - 1);
    check_value("halted before the trip", longint'(halted[2]), 0);
    wait_cycle(halt_at);
    check_value("halted", longint'(halted[2]), 1);
    lane_running[3:2] = 2'b00;
    wait_cycle(halt_at + 1);
    check_value("halt cause", longint'(status_cause[2]), longint'(HALT_WATCHDOG));
    check_value("halt lane", longint'(status_lane[2]), 3);
    check_value("halt PC", longint'(status_pc[2]),
                longint'(pc_t'(wait_from + longint'(limit) - 1 + 9)));
  endtask

  task automatic test_watchdog();
    begin_test("watchdog");
    group_map[3] = group_id_t'(2);
    watchdog[2] = 24'd20;
    lane_running[3:2] = 2'b11;
    pc_follows_cycle = 1'b1;
    watchdog_trip(40, 20);
    plan_restart[2][80] = 1'b1;
    expect_event(EV_RESTART, 2, 81, 0);
    expect_event(EV_RESTART, 3, 81, 0);
    wait_cycle(81);
    lane_arrive[2] = 1'b0;
    lane_running[3:2] = 2'b11;
    watchdog[2] = 24'd1;
    watchdog_trip(100, 1);
    end_test(140);

    begin_test("watchdog_off");
    group_map[3] = group_id_t'(2);
    lane_running[3:2] = 2'b11;
    wait_cycle(20);
    lane_arrive[2] = 1'b1;
    wait_cycle(300);
    check_value("halted without a watchdog", longint'(halted[2]), 0);
    lane_arrive[3] = 1'b1;
    expect_event(EV_RELEASE, 2, 302, 0);
    expect_event(EV_RELEASE, 3, 302, 0);
    wait_cycle(303);
    lane_arrive[3:2] = 2'b00;
    end_test(320);
  endtask

  // Strobes are lost per group, and a lane that is not running never holds them for the others
  task automatic test_strobe_lose();
    begin_test("strobe_lose");
    group_map[3] = group_id_t'(2);
    wait_cycle(20);
    lane_running[3:2] = 2'b01;
    strobe_held[3] = 1'b1;
    #1;
    check_value("lose with a stopped holder", longint'(strobe_lose), 0);
    wait_cycle(21);
    lane_running[3:2] = 2'b01;
    strobe_held[3:2]  = 2'b01;
    #1;
    check_value("lose with a running holder", longint'(strobe_lose), 'b1100);
    wait_cycle(22);
    lane_running[3:2] = 2'b11;
    strobe_held[3:2]  = 2'b10;
    #1;
    check_value("lose with a running holder", longint'(strobe_lose), 'b1100);
    wait_cycle(23);
    strobe_held[3:2] = 2'b00;
    strobe_held[0]   = 1'b1;
    #1;
    check_value("lose of a group of one", longint'(strobe_lose), 'b0001);
    strobe_held[0] = 1'b0;
    end_test(40);
  endtask

  // LRU pulses

  function automatic void drop_busy_fall(int unit, longint at);
    for (int i = expected.size() - 1; i >= 0; i--) begin
      if (expected[i].kind == EV_BUSY_FALL && expected[i].unit == unit
          && expected[i].cycle == at) begin
        expected.delete(i);
      end
    end
  endfunction

  // What a flush in cycle h leaves undone: every expectation of the qubit after h
  function automatic void abandon_after(int unit, longint h);
    cause_t causes[longint];
    counter_event_t counts[longint];
    for (int i = expected.size() - 1; i >= 0; i--) begin
      if (expected[i].unit == unit && expected[i].cycle > h) expected.delete(i);
    end
    for (int i = expected_records.size() - 1; i >= 0; i--) begin
      if (expected_records[i].unit == unit && expected_records[i].cycle > h) begin
        expected_records.delete(i);
      end
    end
    counts = expected_counts[unit];
    foreach (counts[c]) if (c > h) expected_counts[unit].delete(c);
    causes = found[unit];
    foreach (causes[c]) if (c > h) found[unit].delete(c);
    causes = expected_causes[unit];
    foreach (causes[c]) if (c > h + 1) expected_causes[unit].delete(c);
  endfunction

  // Plain measures with the LRU flag, one at a time: the lru pulse only on a leakage result on
  // time, whatever its ADC flag, and the record five cycles after the usual one
  task automatic test_lru_plain();
    longint done;
    longint last;
    begin_test("lru_plain_states");
    start_shot(0, 10, shot_t'(201));
    give(0, STATE_GROUND);
    done = expect_measure(0, 20, 8, 0, 1'b1);
    check_value("record of an 8-sample LRU measure", done, 20 + 8 + WindowEnd + 25);
    give(0, STATE_EXCITED);
    done = expect_measure(0, done + 2, 4, 1, 1'b1);
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, done + 2, 6, 2, 1'b1);
    give(0, STATE_AMBIGUOUS);
    done = expect_measure(0, done + 2, 4, 3, 1'b1);
    give(0, STATE_LEAKAGE, 1'b1);
    done = expect_measure(0, done + 2, 5, 4, 1'b1);
    give(0, STATE_LEAKAGE, 1'b0, 1'b1);
    done = expect_measure(0, done + 2, 4, 5, 1'b1);
    give(0, STATE_GROUND);
    done = expect_measure(0, done + 2, 4, 6);
    end_shot(0, done + 2);
    start_shot(0, done + 4, shot_t'(202));
    give(0, STATE_EXCITED, 1'b1);
    done = expect_measure(0, done + 6, 4, 0, 1'b1);
    end_shot(0, done + 2);
    end_test(done + 40);

    begin_test("lru_plain_not_ready");
    start_shot(0, 10, shot_t'(203));
    last = 20 + 4 + WindowEnd;
    plan_not_ready[0][last+Feedback] = 1'b1;
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, 20, 4, 0, 1'b1);
    last = done + 2 + 4 + WindowEnd;
    plan_not_ready[0][last+Feedback] = 1'b1;
    give(0, STATE_GROUND);
    done = expect_measure(0, done + 2, 4, 1, 1'b1);
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, done + 2, 4, 2, 1'b1);
    end_shot(0, done + 1);
    end_test(done + 40);
  endtask

  // Six back-to-back 4-sample LRU measures leave six slots pending, and a conditional reset is
  // still taken in the cycle after them. Busy stays up until the reset's record.
  task automatic test_lru_back_to_back();
    longint at;
    longint done;
    longint last;
    qstate_e states[6] = '{
        STATE_LEAKAGE,
        STATE_GROUND,
        STATE_EXCITED,
        STATE_LEAKAGE,
        STATE_AMBIGUOUS,
        STATE_LEAKAGE
    };
    begin_test("lru_back_to_back");
    start_shot(0, 10, shot_t'(211));
    at = 20;
    for (int k = 0; k < 6; k++) begin
      give(0, states[k], 1'b0, k == 5);
      done = expect_measure(0, at + 4 * k, 4, k, 1'b1);
      check_value("record of a back-to-back LRU measure", done, at + 4 * k + 4 + WindowEnd + 25);
      drop_busy_fall(0, done);
    end
    give(0, STATE_EXCITED);
    last = expect_reset(0, at + 24, 4, 6);
    end_shot(0, last + ResetRecordDelay + 1);

    // the same with a heralded LRU reset behind the slots
    wait_cycle(last + ResetRecordDelay + 2);
    set_herald(0, 2, 4, 0, 4);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(212));
    at = last + ResetRecordDelay + 10;
    for (int k = 0; k < 6; k++) begin
      give(0, STATE_GROUND);
      done = expect_measure(0, at + 4 * k, 4, k, 1'b1);
      drop_busy_fall(0, done);
    end
    give(0, STATE_LEAKAGE);
    give(0, STATE_GROUND);
    last = expect_reset(0, at + 24, 4, 6, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);
  endtask

  // Records keep window order: a plain record due while an earlier LRU record waits follows it
  task automatic test_lru_deferral();
    longint done;
    longint lru_done;
    begin_test("lru_deferral_example");
    start_shot(0, 10, shot_t'(221));
    give(0, STATE_LEAKAGE);
    give(0, STATE_AMBIGUOUS);
    lru_done = expect_measure(0, 100 - 4 - WindowEnd, 4, 0, 1'b1);
    check_value("LRU record", lru_done, 125);
    drop_busy_fall(0, lru_done);
    done = expect_measure(0, 104 - 4 - WindowEnd, 4, 1, 1'b0, lru_done + 1);
    check_value("deferred record", done, 126);
    end_shot(0, done + 1);
    end_test(done + 40);

    begin_test("lru_deferral_gaps");
    start_shot(0, 10, shot_t'(222));
    // windows 5 cycles apart: due in the cycle of the LRU record
    give(0, STATE_GROUND);
    give(0, STATE_EXCITED, 1'b1);
    lru_done = expect_measure(0, 20, 4, 0, 1'b1);
    done = expect_measure(0, 24, 5, 1, 1'b0, lru_done + 1);
    drop_busy_fall(0, lru_done);
    // windows 6 cycles apart: no deferral
    give(0, STATE_LEAKAGE);
    give(0, STATE_GROUND);
    lru_done = expect_measure(0, done + 2, 4, 2, 1'b1);
    done = expect_measure(0, done + 6, 6, 3);
    check_value("record 6 cycles after an LRU window", done, lru_done + 1);
    drop_busy_fall(0, lru_done);
    // two LRU measures, then a plain one behind the second
    give(0, STATE_LEAKAGE);
    give(0, STATE_LEAKAGE);
    give(0, STATE_GROUND);
    lru_done = expect_measure(0, done + 2, 4, 4, 1'b1);
    drop_busy_fall(0, lru_done);
    lru_done = expect_measure(0, done + 6, 4, 5, 1'b1);
    drop_busy_fall(0, lru_done);
    done = expect_measure(0, done + 10, 4, 6, 1'b0, lru_done + 1);
    // a plain measure ahead of an LRU one keeps its own cycle
    give(0, STATE_EXCITED);
    give(0, STATE_LEAKAGE);
    lru_done = expect_measure(0, done + 2, 4, 7);
    drop_busy_fall(0, lru_done);
    done = expect_measure(0, done + 6, 4, 8, 1'b1);
    check_value("LRU record behind a plain one", done, lru_done + 9);
    end_shot(0, done + 1);
    end_test(done + 40);
  endtask

  // A lane PLAY that meets an LRU trigger at the port is dropped with cause channel, and the
  // engine's trigger goes out, taken or not by the channel's ready
  task automatic test_lru_collision();
    longint done;
    longint last;
    begin_test("lru_collision");
    start_shot(0, 10, shot_t'(231));
    last = 20 + 4 + WindowEnd;
    plan_play[0][last+Feedback-PlayLead] = '{pulse: 8'h77, phase_reset: 1'b1};
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, 20, 4, 0, 1'b1);
    last = done + 2 + 4 + WindowEnd;
    plan_play[0][last+Feedback-PlayLead] = '{pulse: 8'h78, phase_reset: 1'b1};
    give(0, STATE_GROUND);
    done = expect_measure(0, done + 2, 4, 1, 1'b1);
    last = done + 2 + 4 + WindowEnd;
    plan_play[0][last+Feedback-PlayLead] = '{pulse: 8'h79, phase_reset: 1'b1};
    plan_not_ready[0][last+Feedback] = 1'b1;
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, done + 2, 4, 2, 1'b1);
    end_shot(0, done + 1);
    start_shot(0, done + 3, shot_t'(232));
    // a play on its own is taken and reports nothing
    plan_play[0][done+10] = '{pulse: 8'h7a, phase_reset: 1'b0};
    expect_event(EV_TRIGGER, 0, done + 10 + PlayLead, 'h7a);
    end_shot(0, done + 20);
    end_test(done + 60);
  endtask

  // Lane trigger of an act in cycle a, at the drive port in a + PLAY_LATENCY: a play request in
  // a + 1, or a feedforward trigger in a + 1 + FEEDFORWARD_DEPTH. The channel is busy from the
  // request through the fault report. A flush in cycle h cancels the trigger if its port cycle
  // comes after h, and a trigger on the port in h itself goes out without a report.
  function automatic void lane_trigger(int unit, longint act, pulse_id_t pulse, bit lookup,
                                       bit phase_reset = 1'b0, longint flush_at = -1);
    drive_req_t request;
    longint port;
    longint arrival;
    longint last;
    request = '{pulse: pulse, phase_reset: phase_reset};
    port = act + PlayLatency;
    arrival = lookup ? port - LookupLead : port - PlayLead;
    if (lookup) begin
      plan_ff[unit][arrival] = request;
    end else begin
      plan_play[unit][arrival] = request;
    end
    if (flush_at >= 0 && port > flush_at) begin
      last = flush_at;
    end else begin
      expect_event(EV_TRIGGER, unit, port, longint'({phase_reset, pulse}));
      last = port == flush_at ? port : port + 1;
      if (plan_not_ready[unit].exists(port) && port != flush_at) begin
        add_found(unit, port + 1, cause_bit("channel"));
      end
    end
    for (longint c = arrival; c <= last; c++) busy_due[unit][c] = 1'b1;
  endfunction

  // Lane triggers alone on both channels: delayed plays, feedforward triggers, a phase reset, and
  // a play and a feedforward trigger that meet a low ready, each with one drive fault
  task automatic test_lane_triggers();
    begin_test("lane_triggers");
    check_busy = 1'b1;
    start_shot(0, 10, shot_t'(301));
    start_shot(1, 10, shot_t'(302));
    lane_trigger(0, 30, 8'h11, 1'b0);
    lane_trigger(1, 30, 8'h91, 1'b1);
    lane_trigger(0, 50, 8'h12, 1'b1);
    lane_trigger(1, 50, 8'h92, 1'b0, 1'b1);
    lane_trigger(0, 70, 8'h13, 1'b0, 1'b1);
    plan_not_ready[0][90+PlayLatency] = 1'b1;
    lane_trigger(0, 90, 8'h14, 1'b1);
    plan_not_ready[0][110+PlayLatency] = 1'b1;
    lane_trigger(0, 110, 8'h15, 1'b0);
    end_shot(0, 140);
    end_shot(1, 140);
    end_test(180);
  endtask

  // Plays and feedforward triggers of acts in consecutive cycles leave in act order, one per port
  // cycle: alternating, and a feedforward trigger followed by a play in each of the next eight
  // cycles
  task automatic test_lane_sequence();
    begin_test("lane_trigger_sequence");
    check_busy = 1'b1;
    start_shot(0, 10, shot_t'(311));
    start_shot(1, 10, shot_t'(312));
    for (int k = 0; k < 9; k++) begin
      lane_trigger(0, 40 + k, pulse_id_t'(8'h20 + k), k % 2 == 1);
      lane_trigger(1, 40 + k, pulse_id_t'(8'ha0 + k), k % 2 == 0);
      lane_trigger(0, 80 + k, pulse_id_t'(8'h30 + k), k == 0);
      lane_trigger(1, 80 + k, pulse_id_t'(8'hb0 + k), k == 8);
    end
    end_shot(0, 120);
    end_shot(1, 120);
    end_test(160);
  endtask

  // A lane trigger that meets an engine trigger at the port is dropped with cause channel, and the
  // engine's trigger goes out, taken or not by the channel's ready
  task automatic test_lookup_collision();
    longint done;
    longint last;
    begin_test("lookup_collision");
    start_shot(0, 10, shot_t'(321));
    last = 20 + 4 + WindowEnd;
    plan_ff[0][last+Feedback-LookupLead] = '{pulse: 8'h7b, phase_reset: 1'b0};
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, 20, 4, 0, 1'b1);
    last = done + 2 + 4 + WindowEnd;
    plan_ff[0][last+Feedback-LookupLead] = '{pulse: 8'h7c, phase_reset: 1'b0};
    plan_not_ready[0][last+Feedback] = 1'b1;
    give(0, STATE_GROUND);
    done = expect_measure(0, done + 2, 4, 1, 1'b1);
    last = done + 2 + 4 + WindowEnd;
    plan_play[0][last+Feedback-PlayLead] = '{pulse: 8'h7d, phase_reset: 1'b0};
    give(0, STATE_EXCITED);
    done = expect_measure(0, done + 2, 4, 2, 1'b1);
    end_shot(0, done + 1);
    end_test(done + 60);
  endtask

  // A halt of the lane's group in h cancels the lane triggers due after h, in the play delay, at
  // the channel's input and in its stages, and the channel is idle from h + 1
  task automatic test_lane_flush();
    longint h;
    begin_test("lane_flush");
    check_busy = 1'b1;
    start_shot(0, 10, shot_t'(331));
    h = 60;
    for (longint k = 7; k >= 1; k--) begin
      lane_trigger(0, h - k, pulse_id_t'(8'h40 + k), k inside {4, 5}, 1'b0, h);
    end
    plan_halt_req[0][h-1] = HALT_WINDOW;
    expect_event(EV_HALT, 0, h, 0);
    expect_halt_record(0, h);
    wait_cycle(h + 1);
    lane_running[0] = 1'b0;
    end_test(h + 40);
  endtask

  // Conditional resets with the LRU flag
  task automatic test_lru_reset();
    longint last;
    longint done;
    begin_test("lru_reset_single_round");
    start_shot(0, 10, shot_t'(241));
    give(0, STATE_LEAKAGE);
    last = expect_reset(0, 20, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(242));
    give(0, STATE_AMBIGUOUS);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(243));
    give(0, STATE_LEAKAGE, 1'b1);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(244));
    give(0, STATE_GROUND);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);

    // The example of the specification: P = 10, S = 5, W = 6, a limit of 1 and E(0) = 1000
    begin_test("lru_reset_example");
    set_herald(0, 1, 10, 5, 6);
    start_shot(0, 900, shot_t'(245));
    give(0, STATE_LEAKAGE);
    give(0, STATE_LEAKAGE);
    give(0, STATE_GROUND);
    last = expect_reset(0, 1000 - 16 - WindowEnd, 16, 0, 1'b1, 1'b1);
    check_value("last window end", last, 1088);
    foreach (expected_records[i]) begin
      if (expected_records[i].record.kind == REC_RESET) begin
        check_value("reset record", expected_records[i].cycle, 1113);
        check_value("attempts", longint'(expected_records[i].record.attempts), 2);
        check_value("LRU count", longint'(expected_records[i].record.lru_count), 2);
      end
    end
    end_shot(0, last + ResetRecordDelay + 2);
    end_test(last + 80);

    begin_test("lru_reset_exhausted");
    set_herald(0, 1, 10, 5, 6);
    start_shot(0, 900, shot_t'(246));
    give(0, STATE_LEAKAGE);
    give(0, STATE_LEAKAGE);
    give(0, STATE_LEAKAGE);
    last = expect_reset(0, 1000 - 16 - WindowEnd, 16, 0, 1'b1, 1'b1);
    check_value("exhausted at", last + ResultDelay, 1107);
    give(0, STATE_GROUND);
    done = expect_measure(0, last + ResetRecordDelay + 1, 4, 1, 1'b1);
    end_shot(0, done + 1);
    end_test(done + 40);

    begin_test("lru_reset_exhausted_limit0");
    set_herald(0, 0, 3, 0, 4);
    start_shot(0, 10, shot_t'(247));
    give(0, STATE_LEAKAGE);
    give(0, STATE_LEAKAGE);
    last = expect_reset(0, 20, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);

    begin_test("lru_reset_herald_endings");
    set_herald(0, 4, 6, 2, 5);
    start_shot(0, 10, shot_t'(248));
    give(0, STATE_EXCITED);
    give(0, STATE_LEAKAGE);
    give(0, STATE_AMBIGUOUS);
    last = expect_reset(0, 20, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(249));
    give(0, STATE_EXCITED);
    give(0, STATE_LEAKAGE);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(250));
    give(0, STATE_LEAKAGE);
    give(0, STATE_LEAKAGE, 1'b1);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(251));
    give(0, STATE_LEAKAGE);
    give(0, STATE_LEAKAGE, 1'b0, 1'b1);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    // without the flag a leakage herald gives up
    start_shot(0, last + ResetRecordDelay + 3, shot_t'(252));
    give(0, STATE_EXCITED);
    give(0, STATE_LEAKAGE);
    last = expect_reset(0, last + ResetRecordDelay + 4, 8, 0);
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);

    // A drive fault on an lru trigger ends the retries at the next herald, even a ground one
    begin_test("lru_reset_not_ready");
    set_herald(0, 3, 6, 0, 8);
    start_shot(0, 10, shot_t'(253));
    plan_not_ready[0][20+8+WindowEnd+Feedback] = 1'b1;
    give(0, STATE_LEAKAGE);
    give(0, STATE_GROUND);
    last = expect_reset(0, 20, 8, 0, 1'b1, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);
  endtask

  // A halt abandons pending slots and records, and keeps a record that appears in its own cycle
  task automatic lru_halt(string name, longint flush_offset);
    longint last;
    longint done;
    longint h;
    begin_test(name);
    start_shot(0, 10, shot_t'(261));
    last = 20 + 4 + WindowEnd;
    h = last + flush_offset;
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, 20, 4, 0, 1'b1);
    drop_busy_fall(0, done);
    give(0, STATE_GROUND);
    void'(expect_measure(0, 24, 4, 1, 1'b0, done + 1));
    abandon_after(0, h);
    plan_halt_req[0][h-1] = HALT_WINDOW;
    expect_event(EV_HALT, 0, h, 0);
    expect_halt_record(0, h);
    expect_event(EV_BUSY_FALL, 0, h + 1, 0);
    wait_cycle(h + 1);
    lane_running[0] = 1'b0;
    end_test(h + 60);
  endtask

  task automatic test_lru_halt();
    lru_halt("lru_halt_slot_first_stage", Feedback - 1);
    lru_halt("lru_halt_slot_port_cycle", Feedback);
    lru_halt("lru_halt_slot_report", Feedback + 1);
    lru_halt("lru_halt_deferred", LruRecordDelay);
  endtask

  // Depletion triggers

  // Fault report of a depletion trigger from the readout channel in cycle at, marked as cause
  // channel like a drive fault of that cycle
  function automatic void readout_fault_at(int unit, longint at);
    plan_readout_fault[unit][at] = 1'b1;
    add_found(unit, at, cause_bit("channel"));
  endfunction

  // Every window request carries the DEPLETE flag of its measure: plain measures with and without
  // it, and the first window and every herald of a reset with it. A reset without the flag after
  // one with it requests its heralds without it.
  task automatic test_deplete_windows();
    longint done;
    longint last;
    longint stop_at;
    begin_test("deplete_windows");
    set_herald(0, 3, 4, 2, 5);
    start_shot(0, 10, shot_t'(401));
    start_shot(1, 10, shot_t'(402));
    give(0, STATE_GROUND);
    done = expect_measure(0, 20, 8, 0, 1'b0, 0, 1'b1);
    give(0, STATE_EXCITED);
    done = expect_measure(0, done + 2, 4, 1);
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, done + 2, 6, 2, 1'b1, 0, 1'b1);
    give(0, STATE_EXCITED);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, done + 2, 8, 3, 1'b1, 1'b0, 1'b1);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, last + ResetRecordDelay + 1, 8, 4);
    give(0, STATE_LEAKAGE);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, last + ResetRecordDelay + 1, 4, 5, 1'b1, 1'b1, 1'b1);
    give(0, STATE_GROUND);
    done = expect_measure(0, last + ResetRecordDelay + 1, 4, 6, 1'b0, 0, 1'b1);
    end_shot(0, done + 2);
    stop_at = done + 40;
    // Qubit 1 has no herald, so its reset with the flag has the first window only
    give(1, STATE_EXCITED);
    last = expect_reset(1, 24, 12, 0, 1'b1, 1'b0, 1'b1);
    give(1, STATE_GROUND);
    done = expect_measure(1, last + ResetRecordDelay + 1, 4, 1, 1'b1, 0, 1'b1);
    give(1, STATE_GROUND);
    last = expect_reset(1, done + 2, 4, 2);
    end_shot(1, last + ResetRecordDelay + 1);
    end_test(stop_at);
  endtask

  // A readout fault is cause channel in its own cycle. With a delay of 0 it comes before the
  // window's record, which carries it, and with a long delay the shot error record carries it.
  // A readout and a drive fault in one cycle are one cause.
  task automatic test_readout_fault_plain();
    longint done;
    longint last;
    begin_test("readout_fault_plain");
    start_shot(0, 10, shot_t'(411));
    last = 20 + 8 + WindowEnd;
    readout_fault_at(0, last + 1);
    give(0, STATE_GROUND);
    done = expect_measure(0, 20, 8, 0, 1'b0, 0, 1'b1);
    check_value("record after the fault", done, last + MeasureRecordDelay);
    give(0, STATE_EXCITED);
    done = expect_measure(0, done + 2, 4, 1);
    end_shot(0, done + 2);

    start_shot(0, done + 4, shot_t'(412));
    last = done + 10 + 4 + WindowEnd;
    give(0, STATE_EXCITED);
    done = expect_measure(0, done + 10, 4, 0, 1'b0, 0, 1'b1);
    readout_fault_at(0, last + 255 + 1);
    end_shot(0, last + 255 + 3);

    start_shot(0, last + 255 + 5, shot_t'(413));
    last = last + 255 + 10 + 4 + WindowEnd;
    plan_not_ready[0][last+Feedback] = 1'b1;
    readout_fault_at(0, last + Feedback + 1);
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, last - 4 - WindowEnd, 4, 0, 1'b1, 0, 1'b1);
    end_shot(0, done + 2);
    end_test(done + 40);
  endtask

  // A readout fault ends the retries of a reset in progress like a drive fault: the reset gives up
  // at its next decision. A fault in the cycle before the acceptance is only a cause of the shot.
  task automatic test_readout_fault_reset();
    longint first_end;
    longint last;
    longint at;
    begin_test("readout_fault_reset");
    set_herald(0, 3, 6, 0, 8);
    start_shot(0, 10, shot_t'(421));
    first_end = 20 + 8 + WindowEnd;
    readout_fault_at(0, first_end + ResultDelay + 5);
    give(0, STATE_EXCITED);
    give(0, STATE_EXCITED);
    last = expect_reset(0, 20, 8, 0, 1'b1, 1'b0, 1'b1);
    check_value("last window end", last, first_end + round_length(0));
    end_shot(0, last + ResetRecordDelay + 1);

    // before the first decision: no trigger at all
    at = last + ResetRecordDelay + 4;
    start_shot(0, at - 1, shot_t'(422));
    readout_fault_at(0, at + 8 + WindowEnd + 1);
    give(0, STATE_EXCITED);
    last = expect_reset(0, at, 8, 0, 1'b1, 1'b0, 1'b1);
    check_value("last window end", last, at + 8 + WindowEnd);
    end_shot(0, last + ResetRecordDelay + 1);

    // in the acceptance cycle, and in the cycle before it
    at = last + ResetRecordDelay + 4;
    start_shot(0, at - 2, shot_t'(423));
    readout_fault_at(0, at);
    give(0, STATE_EXCITED);
    last = expect_reset(0, at, 8, 0);
    check_value("last window end", last, at + 8 + WindowEnd);
    end_shot(0, last + ResetRecordDelay + 1);
    at = last + ResetRecordDelay + 4;
    start_shot(0, at - 2, shot_t'(424));
    readout_fault_at(0, at - 1);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, at, 8, 0);
    check_value("last window end", last, at + 8 + WindowEnd + round_length(0));
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);
  endtask

  // Shelved plain measures. The window request waits for the lead, the next measure waits for the
  // shelved window's last word, and the record is stamped with the first word.
  task automatic test_shelve_plain();
    longint done;
    longint at;
    begin_test("shelve_plain");
    cfg[0].shelve_lead = 8'd30;
    start_shot(0, 10, shot_t'(501));
    give(0, STATE_EXCITED);
    done = expect_measure(0, 20, 8, 0, 1'b0, 0, 1'b0, 1'b1);
    check_value("record of the first measure", done, 20 + 8 + WindowEnd + 30 + MeasureRecordDelay);
    busy_stays(0, done);
    plan_ready_low[0][57] = 1'b1;
    give(0, STATE_GROUND);
    busy_stays(0, expect_measure(0, 58, 4, 1));
    plan_ready_low[0][61] = 1'b1;
    give(0, STATE_LEAKAGE);
    busy_stays(0, expect_measure(0, 62, 4, 2, 1'b0, 0, 1'b1, 1'b1));
    plan_ready_low[0][95] = 1'b1;
    give(0, STATE_LEAKAGE);
    done = expect_measure(0, 96, 4, 3, 1'b1, 0, 1'b0, 1'b1);
    end_shot(0, done + 2);

    // the smallest lead, back to back
    at = done + 10;
    wait_cycle(at - 3);
    cfg[0].shelve_lead = SHELVE_LEAD_WIDTH'(SHELVE_LEAD_MIN);
    start_shot(0, at, shot_t'(502));
    give(0, STATE_GROUND);
    busy_stays(0, expect_measure(0, at + 2, 4, 0, 1'b0, 0, 1'b0, 1'b1));
    plan_ready_low[0][at+2+4] = 1'b1;
    give(0, STATE_EXCITED);
    done = expect_measure(0, at + 2 + 4 + longint'(SHELVE_LEAD_MIN), 6, 1, 1'b0, 0, 1'b0, 1'b1);
    end_shot(0, done + 1);

    // the largest lead and window, whose hold is the longest the engine counts
    at = done + 10;
    wait_cycle(at - 3);
    cfg[0].shelve_lead = 8'd255;
    start_shot(0, at, shot_t'(503));
    give(0, STATE_GROUND);
    busy_stays(0, expect_measure(0, at + 2, MAX_WINDOW, 0, 1'b0, 0, 1'b0, 1'b1));
    plan_ready_low[0][at+2+MAX_WINDOW+255-1] = 1'b1;
    give(0, STATE_EXCITED);
    done = expect_measure(0, at + 2 + MAX_WINDOW + 255, 4, 1);
    end_shot(0, done + 1);
    end_test(done + 40);
  endtask

  // The example of the specification: E(0) = 1000, P = 10, S = 5, W = 6 and D = 20, two heralds.
  // Excited decisions play the shelved pi pulse, and every herald is preceded by the shelve.
  task automatic test_shelve_reset_example();
    longint last;
    begin_test("shelve_reset_example");
    set_herald(0, 3, 10, 5, 6);
    cfg[0].shelve_lead = 8'd20;
    check_value("shelved round", round_length(0) + lead_of(0, 1'b1), 64);
    start_shot(0, 900, shot_t'(511));
    give(0, STATE_EXCITED);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, 1000 - 16 - WindowEnd - 20, 16, 3, 1'b1, 1'b0, 1'b0, 1'b1);
    check_value("last window end", last, 1128);
    want_request[0][1021] = longint'(cfg[0].shelved_pi_pulse);
    want_request[0][1037] = longint'(cfg[0].shelve_pulse);
    want_request[0][1085] = longint'(cfg[0].shelved_pi_pulse);
    want_request[0][1101] = longint'(cfg[0].shelve_pulse);
    end_shot(0, last + ResetRecordDelay + 2);
    end_test(last + 80);
  endtask

  // Shelved resets without heralds, and with LRU: ground and excited on their own, leakage asks
  // for the lru pulse and a shelved herald still follows
  task automatic test_shelve_reset_kinds();
    longint last;
    longint at;
    begin_test("shelve_reset_kinds");
    cfg[0].shelve_lead = 8'd9;
    start_shot(0, 10, shot_t'(521));
    give(0, STATE_EXCITED);
    last = expect_reset(0, 20, 8, 0, 1'b1, 1'b0, 1'b0, 1'b1);
    give(0, STATE_GROUND);
    last = expect_reset(0, last + ResetRecordDelay + 1, 4, 1, 1'b1, 1'b0, 1'b0, 1'b1);
    end_shot(0, last + ResetRecordDelay + 1);

    at = last + ResetRecordDelay + 10;
    wait_cycle(at - 3);
    set_herald(0, 2, 0, 0, 5);
    start_shot(0, at, shot_t'(522));
    give(0, STATE_LEAKAGE);
    give(0, STATE_EXCITED);
    give(0, STATE_GROUND);
    last = expect_reset(0, at + 2, 6, 2, 1'b1, 1'b1, 1'b0, 1'b1);
    check_value("last window end", last,
                at + 2 + 6 + WindowEnd + 9 + 2 * (round_length(0) + 9));
    end_shot(0, last + ResetRecordDelay + 1);
    end_test(last + 80);
  endtask

  // A herald's shelve goes out only if no shot error was found from the reset's acceptance up to the
  // cycle before its port cycle H. Errors up to H - 3 withhold the request, errors in H - 2 and
  // H - 1 cancel it in the channel, and an error in H comes too late. Every reset still measures its
  // herald and gives up at its result. An error from before the acceptance ends nothing.
  task automatic test_shelve_withhold();
    longint at;
    longint first_end;
    longint shelve_port;
    longint last;
    begin_test("shelve_withhold");
    set_herald(0, 3, 10, 5, 6);
    cfg[0].shelve_lead = 8'd20;
    at = 20;
    for (int k = 0; k < 8; k++) begin
      start_shot(0, at - 10, shot_t'(531 + k));
      first_end = at + 8 + WindowEnd + 20;
      shelve_port = first_end + Feedback + 1 + 15;
      case (k)
        0: plan_not_ready[0][first_end+Feedback] = 1'b1;
        1: lane_cause_at(0, shelve_port - 3, "late");
        2: lane_cause_at(0, shelve_port - 2, "late");
        3: begin
          plan_not_ready[0][shelve_port-2] = 1'b1;
          lane_trigger(0, shelve_port - 2 - PlayLatency, 8'h55, 1'b0);
        end
        4: lane_cause_at(0, shelve_port, "late");
        5: begin
          lane_cause_at(0, shelve_port - 1, "timeout");
          plan_play[0][shelve_port-PlayLead] = '{pulse: 8'h56, phase_reset: 1'b0};
          add_found(0, shelve_port + 1, cause_bit("channel"));
        end
        6: lane_cause_at(0, at - 3, "late");
        default: readout_fault_at(0, shelve_port - 1);
      endcase
      give(0, STATE_EXCITED);
      give(0, STATE_GROUND);
      last = expect_reset(0, at, 8, k, 1'b1, 1'b0, 1'b0, 1'b1);
      check_value("last window end", last, first_end + 64);
      want_request[0][shelve_port-2] = k >= 2 ? longint'(cfg[0].shelve_pulse) : -1;
      want_cancel[0][shelve_port-1] = k == 2 || k == 3 || k == 5 || k == 7;
      end_shot(0, last + ResetRecordDelay + 1);
      at = last + ResetRecordDelay + 12;
    end
    end_test(at + 40);
  endtask

  // A herald's shelve shares the drive channel like any engine trigger: it wins over a lane trigger
  // in its port cycle, a low ready drops it, and a lane trigger one cycle earlier is not touched
  task automatic test_shelve_sharing();
    longint at;
    longint first_end;
    longint shelve_port;
    longint last;
    begin_test("shelve_sharing");
    set_herald(0, 3, 2, 2, 4);
    cfg[0].shelve_lead = 8'd3;
    at = 20;
    for (int k = 0; k < 3; k++) begin
      start_shot(0, at - 10, shot_t'(541 + k));
      first_end = at + 4 + WindowEnd + 3;
      shelve_port = first_end + Feedback + 1 + 4;
      case (k)
        0: plan_play[0][shelve_port-PlayLead] = '{pulse: 8'h61, phase_reset: 1'b1};
        1: plan_not_ready[0][shelve_port] = 1'b1;
        default: lane_trigger(0, shelve_port - 1 - PlayLatency, 8'h62, 1'b0);
      endcase
      give(0, STATE_EXCITED);
      give(0, STATE_EXCITED);
      if (k == 2) give(0, STATE_GROUND);
      last = expect_reset(0, at, 4, k, 1'b1, 1'b0, 1'b0, 1'b1);
      end_shot(0, last + ResetRecordDelay + 1);
      at = last + ResetRecordDelay + 12;
    end
    end_test(at + 40);
  endtask

  // A halt while a shelved window waits for its lead drops the request. The lane view holds the
  // window up to the halt cycle.
  task automatic test_shelve_halt_deferred();
    meas_req_t request;
    longint h;
    begin_test("shelve_halt_deferred");
    cfg[0].shelve_lead = 8'd25;
    start_shot(0, 10, shot_t'(551));
    request = '0;
    request.length = window_len_t'(8);
    request.mode = MEAS_PLAIN;
    request.shelve = 1'b1;
    request.index = 8'd4;
    meas_plan[0].push_back('{from : 30, request: request});
    lane_spans[0].push_back('{from : 30, to: 1000,
                              view: '{valid: 1'b1, herald: 1'b0, shelved: 1'b1, index: 8'd4}});
    h = 45;
    plan_halt_req[0][h-1] = HALT_WINDOW;
    expect_event(EV_HALT, 0, h, 0);
    expect_halt_record(0, h);
    expect_event(EV_BUSY_FALL, 0, h + 1, 0);
    wait_cycle(h + 1);
    lane_running[0] = 1'b0;
    end_test(h + 60);
  endtask

  // A halt while a shelved reset waits for its first herald and the lane's next request waits for
  // the engine. Both windows are outstanding in the halt cycle, the shelve in the channel's first
  // stage is flushed, and the herald window is never requested.
  task automatic test_shelve_halt_herald();
    meas_req_t request;
    longint first_end;
    longint h;
    begin_test("shelve_halt_herald");
    set_herald(0, 3, 10, 5, 6);
    cfg[0].shelve_lead = 8'd20;
    start_shot(0, 10, shot_t'(561));
    present(0, 20, 8, MEAS_RESET, 0, 1'b0, 1'b0, 1'b1);
    give(0, STATE_EXCITED);
    void'(model_outcomes[0].pop_front());
    first_end = 20 + 8 + WindowEnd + 20;
    expect_count(0, first_end + Feedback - 2, '{attempt: 1'b1, default: 1'b0});
    void'(expect_trigger(0, first_end + Feedback, cfg[0].shelved_pi_pulse, 1'b0));
    herald_spans[0].push_back('{from : first_end + ResultDelay + 1, to: 1000,
                                view: '{valid: 1'b1, herald: 1'b1, shelved: 1'b1, index: '0}});
    request = '0;
    request.length = window_len_t'(4);
    request.mode = MEAS_PLAIN;
    request.index = 8'd9;
    meas_plan[0].push_back('{from : 80, request: request});
    lane_spans[0].push_back('{from : 80, to: 1000,
                              view: '{valid: 1'b1, herald: 1'b0, shelved: 1'b0, index: 8'd9}});
    h = first_end + Feedback + 15;
    want_request[0][h-1] = longint'(cfg[0].shelve_pulse);
    plan_halt_req[0][h-1] = HALT_WINDOW;
    expect_event(EV_HALT, 0, h, 0);
    expect_halt_record(0, h);
    expect_event(EV_BUSY_FALL, 0, h + 1, 0);
    wait_cycle(h + 1);
    meas_plan[0].delete();
    lane_running[0] = 1'b0;
    end_test(h + 60);
  endtask

  task automatic run_tests();
    test_plain_causes();
    test_single_round();
    test_herald_example();
    test_exhausted();
    test_herald_errors();
    test_drive_retry();
    test_lane_errors();
    test_group_bound();
    test_restart_running();
    test_restart_barrier();
    test_halt_record_cycle();
    test_restart_stopped_halted();
    test_watchdog();
    test_strobe_lose();
    test_lru_plain();
    test_lru_back_to_back();
    test_lru_deferral();
    test_lru_collision();
    test_lane_triggers();
    test_lane_sequence();
    test_lookup_collision();
    test_lane_flush();
    test_lru_reset();
    test_lru_halt();
    test_deplete_windows();
    test_readout_fault_plain();
    test_readout_fault_reset();
    test_shelve_plain();
    test_shelve_reset_example();
    test_shelve_reset_kinds();
    test_shelve_withhold();
    test_shelve_sharing();
    test_shelve_halt_deferred();
    test_shelve_halt_herald();
  endtask

  initial begin
    test_name = "start";
    rst_n = 1'b0;
    run_tests();
    $display("engine_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) begin
      $fatal(1, "engine_tb: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(TimeLimit * 10);
    $fatal(1, "engine_tb: time limit reached");
  end

endmodule
