// Unit testbench of the sequencer lane, its group strobe rule, its branches, its feedforward
// requests and the timebase

module lane_tb;
  import aq_pkg::*;

  parameter int unsigned DEPTH = INSTR_DEPTH;

  // Lane timing rules, in cycles
  localparam longint Issue = longint'(LANE_ISSUE_DEPTH);
  localparam longint RunGap = 5;
  localparam longint FallGap = 3;
  localparam longint DrainGap = 2;
  localparam longint StrobeGap = longint'(STROBE_GAP);
  localparam longint ReleaseGap = longint'(RELEASE_GAP);
  localparam longint RefetchGap = longint'(REFETCH_GAP);
  localparam longint TriggerLatency = longint'(TRIG_CAPTURE_LATENCY);
  localparam longint HaltDelay = 1;
  localparam longint PlayLatency = longint'(PLAY_LATENCY);
  // A lane trigger keeps its channel busy through its fault report, one cycle after the port
  localparam longint ChannelBusy = PlayLatency + 1;
  localparam longint CycleLimit = 300000;

  // A measure accepted in cycle c enters the feedback network in c + ResultDelay
  localparam longint ResultDelay = 20;
  localparam longint NetworkDepth = longint'(FEEDBACK_DEPTH);
  localparam int IndexNone = int'(MEAS_INDEX_NONE);

  typedef enum int {
    EV_PLAY,
    EV_MEAS,
    EV_CAPTURE,
    EV_HALT,
    EV_LATE,
    EV_TIMEOUT,
    EV_ADC,
    EV_STATE,
    EV_START,
    EV_END,
    EV_TB_STROBE,
    EV_PEER_PLAY,
    EV_PEER_LATE,
    EV_PEER_START,
    EV_PEER_END,
    EV_DRIVE,
    EV_PEER_DRIVE
  } event_kind_e;

  typedef enum int {
    LV_RUNNING,
    LV_HALTED,
    LV_ARRIVE,
    LV_IDLE,
    LV_PC,
    LV_HOST_ERROR,
    LV_PEER_RUNNING,
    LV_TB_RUNNING,
    LV_TB_DONE,
    LV_ENTRY_CLEAR
  } level_kind_e;

  typedef struct {
    event_kind_e kind;
    longint cycle;
    longint data;
  } event_t;

  typedef struct {
    level_kind_e kind;
    longint cycle;
    longint value;
  } level_t;

  typedef struct {
    longint  cycle;
    ff_req_t request;
  } lookup_t;

  // Clock, reset and the cycle count that drives now_i. cycle_jump collects the cycles that
  // jump_time skipped, so the watchdog counts simulated cycles
  longint cycle_jump = 0;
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

  // Lane ports
  logic shot_strobe;
  shot_t shot_number;
  logic run;
  logic stop;
  logic halt;
  logic restart;
  logic release_cmd;
  logic capture_valid;
  capture_req_t capture;
  logic capture_rsp_valid;
  capture_rsp_t capture_rsp;
  logic meas_valid;
  meas_req_t meas;
  logic meas_ready;
  logic engine_busy;
  logic shot_start;
  shot_t shot;
  logic shot_end;
  cause_t cause;
  logic play_valid;
  drive_req_t play;
  logic drive_busy;
  logic lane_drive_busy;
  pulse_id_t shelve_pulse = 8'hA7;
  logic ff_valid;
  ff_req_t ff;
  logic [FF_TABLES-1:0][MAX_QUBITS-1:0] ff_mask = '0;
  logic entry_clear;
  logic arrive;
  logic halt_req;
  halt_cause_e halt_cause;
  pc_t halt_pc;
  logic running;
  logic halted;
  logic idle;
  pc_t pc;
  logic host_req = 1'b0;
  logic host_we = 1'b0;
  pc_t host_addr = '0;
  instr_t host_wdata = '0;
  logic [INSTR_WIDTH-1:0] host_rdata;
  logic host_error;
  logic strobe_held;

  // Capture answers come from the script or from the feedback network
  logic use_network = 1'b0;
  logic lane_rsp_valid;
  capture_rsp_t lane_rsp;
  logic [1:0] network_rsp_valid;
  capture_rsp_t [1:0] network_rsp;

  assign lane_rsp_valid = use_network ? network_rsp_valid[0] : capture_rsp_valid;
  assign lane_rsp = use_network ? network_rsp[0] : capture_rsp;

  // The peer lane shares the group, so a strobe held by either is lost to both
  logic peer_held;
  logic strobe_lose;

  assign strobe_lose = strobe_held || peer_held;

  aq_seq_lane #(
      .LANE (0),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .now_i              (time_t'(cycle)),
      .shot_strobe_i      (shot_strobe),
      .shot_number_i      (shot_number),
      .strobe_held_o      (strobe_held),
      .strobe_lose_i      (strobe_lose),
      .run_i              (run),
      .stop_i             (stop),
      .halt_i             (halt),
      .restart_i          (restart),
      .release_i          (release_cmd),
      .capture_valid_o    (capture_valid),
      .capture_o          (capture),
      .capture_rsp_valid_i(lane_rsp_valid),
      .capture_rsp_i      (lane_rsp),
      .meas_valid_o       (meas_valid),
      .meas_o             (meas),
      .meas_ready_i       (meas_ready),
      .engine_busy_i      (engine_busy),
      .shot_start_o       (shot_start),
      .shot_o             (shot),
      .shot_end_o         (shot_end),
      .cause_o            (cause),
      .play_valid_o       (play_valid),
      .play_o             (play),
      .drive_busy_i       (lane_drive_busy),
      .shelve_pulse_i     (shelve_pulse),
      .ff_valid_o         (ff_valid),
      .ff_o               (ff),
      .ff_mask_i          (ff_mask),
      .entry_clear_o      (entry_clear),
      .arrive_o           (arrive),
      .halt_req_o         (halt_req),
      .halt_cause_o       (halt_cause),
      .halt_pc_o          (halt_pc),
      .running_o          (running),
      .halted_o           (halted),
      .idle_o             (idle),
      .pc_o               (pc),
      .host_req_i         (host_req),
      .host_we_i          (host_we),
      .host_addr_i        (host_addr),
      .host_wdata_i       (host_wdata),
      .host_rdata_o       (host_rdata),
      .host_error_o       (host_error)
  );

  // Peer lane, with its own run and program, and no measures or branches
  logic peer_run;
  logic peer_restart;
  logic peer_capture_valid;
  capture_req_t peer_capture;
  logic peer_meas_valid;
  meas_req_t peer_meas;
  logic peer_shot_start;
  shot_t peer_shot;
  logic peer_shot_end;
  cause_t peer_cause;
  logic peer_play_valid;
  drive_req_t peer_play;
  logic peer_ff_valid;
  ff_req_t peer_ff;
  logic peer_entry_clear;
  logic peer_arrive;
  logic peer_halt_req;
  halt_cause_e peer_halt_cause;
  pc_t peer_halt_pc;
  logic peer_running;
  logic peer_halted;
  logic peer_idle;
  pc_t peer_pc;
  logic peer_host_req = 1'b0;
  logic [INSTR_WIDTH-1:0] peer_host_rdata;
  logic peer_host_error;

  aq_seq_lane #(
      .LANE (1),
      .DEPTH(DEPTH)
  ) u_peer (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .now_i              (time_t'(cycle)),
      .shot_strobe_i      (shot_strobe),
      .shot_number_i      (shot_number),
      .strobe_held_o      (peer_held),
      .strobe_lose_i      (strobe_lose),
      .run_i              (peer_run),
      .stop_i             (1'b0),
      .halt_i             (1'b0),
      .restart_i          (peer_restart),
      .release_i          (1'b0),
      .capture_valid_o    (peer_capture_valid),
      .capture_o          (peer_capture),
      .capture_rsp_valid_i(network_rsp_valid[1]),
      .capture_rsp_i      (network_rsp[1]),
      .meas_valid_o       (peer_meas_valid),
      .meas_o             (peer_meas),
      .meas_ready_i       (1'b1),
      .engine_busy_i      (1'b0),
      .shot_start_o       (peer_shot_start),
      .shot_o             (peer_shot),
      .shot_end_o         (peer_shot_end),
      .cause_o            (peer_cause),
      .play_valid_o       (peer_play_valid),
      .play_o             (peer_play),
      .drive_busy_i       (1'b0),
      .shelve_pulse_i     (8'hEE),
      .ff_valid_o         (peer_ff_valid),
      .ff_o               (peer_ff),
      .ff_mask_i          (ff_mask),
      .entry_clear_o      (peer_entry_clear),
      .arrive_o           (peer_arrive),
      .halt_req_o         (peer_halt_req),
      .halt_cause_o       (peer_halt_cause),
      .halt_pc_o          (peer_halt_pc),
      .running_o          (peer_running),
      .halted_o           (peer_halted),
      .idle_o             (peer_idle),
      .pc_o               (peer_pc),
      .host_req_i         (peer_host_req),
      .host_we_i          (host_we),
      .host_addr_i        (host_addr),
      .host_wdata_i       (host_wdata),
      .host_rdata_o       (peer_host_rdata),
      .host_error_o       (peer_host_error)
  );

  // Feedback network for source 0 (this lane) and source 1 (the peer). The testbench stands in
  // for the engine and the signal path: every accepted measure of this lane sends a result.
  logic [1:0] result_valid;
  result_t [1:0] result;
  logic network_flush;
  logic [1:0] own_valid;
  result_t [1:0] own_result;

  aq_feedback #(
      .NUM_QUBITS(2)
  ) u_network (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .flush_i            ({1'b0, halt || network_flush}),
      .clear_i            ({peer_entry_clear, entry_clear}),
      .shot_i             ({peer_shot, shot}),
      .own_valid_o        (own_valid),
      .own_result_o       (own_result),
      .capture_valid_i    ({peer_capture_valid, capture_valid}),
      .capture_i          ({peer_capture, capture}),
      .capture_rsp_valid_o(network_rsp_valid),
      .capture_rsp_o      (network_rsp),
      .entry_valid_o      (),
      .entry_o            ()
  );

  // Drive channels of both lanes, always ready. The lane sees its channel's busy only in the tests
  // that ask for it, so that the drain of the other tests depends on the script alone.
  logic use_channel_busy = 1'b0;
  logic [1:0] channel_valid;
  pulse_id_t [1:0] channel_pulse;
  logic [1:0] channel_phase_reset;
  logic [1:0] channel_fault;
  logic [1:0] channel_played;
  logic [1:0] channel_busy;

  assign lane_drive_busy = drive_busy || (use_channel_busy && channel_busy[0]);

  aq_drive_if #(
      .NUM_QUBITS(2)
  ) u_channels (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .play_valid_i       ({peer_play_valid, play_valid}),
      .play_i             ({peer_play, play}),
      .ff_valid_i         ('0),
      .ff_i               ('0),
      .trig_valid_i       ('0),
      .trig_i             ('0),
      .trig_cancel_i      ('0),
      .flush_i            ({1'b0, halt}),
      .drive_valid_o      (channel_valid),
      .drive_pulse_o      (channel_pulse),
      .drive_phase_reset_o(channel_phase_reset),
      .drive_ready_i      ('1),
      .fault_o            (channel_fault),
      .played_o           (channel_played),
      .busy_o             (channel_busy)
  );

  // Timebase ports
  timebase_cfg_t tb_cfg = '0;
  timebase_cmd_t tb_cmd;
  logic tb_trig;
  time_t tb_now;
  logic tb_strobe;
  shot_t tb_number;
  logic tb_running;
  logic tb_done;

  aq_timebase u_timebase (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (tb_cfg),
      .cmd_i        (tb_cmd),
      .trig_i       (tb_trig),
      .now_o        (tb_now),
      .shot_strobe_o(tb_strobe),
      .shot_number_o(tb_number),
      .running_o    (tb_running),
      .done_o       (tb_done)
  );

  // Stimulus plans, keyed by cycle
  shot_t plan_strobe[longint];
  bit plan_run[longint];
  bit plan_stop[longint];
  bit plan_halt[longint];
  bit plan_restart[longint];
  bit plan_release[longint];
  bit plan_refuse[longint];
  bit plan_engine_busy[longint];
  bit plan_drive_busy[longint];
  capture_rsp_t plan_rsp[longint];
  bit plan_tb_start[longint];
  bit plan_tb_stop[longint];
  bit plan_tb_soft[longint];
  bit plan_trig[longint];
  bit plan_peer_run[longint];
  bit plan_peer_restart[longint];
  bit plan_flush[longint];
  result_t plan_result[longint];
  logic [FF_TABLES-1:0][MAX_QUBITS-1:0] plan_mask[longint];
  pulse_id_t plan_shelve_pulse[longint];

  // Result of the n-th measure accepted in a network test: its delay and its state
  longint result_delay[int];
  qstate_e result_state[int];
  int accepted;

  // The timebase's cycle count runs this far ahead of the testbench's once it has been moved
  longint now_shift = 0;

  // A burst of timebase strobes numbered from 0, one per cycle, checked without the scoreboard
  longint burst_first = -1;
  longint burst_last = -1;
  longint burst_seen;

  // Scripted answers of the feedback network, one per capture request
  capture_rsp_t rsp_script[$];

  // Expectations
  event_t expected[$];
  level_t levels[$];
  lookup_t lookups[$];
  int errors = 0;
  int passed = 0;
  int failed = 0;

  function automatic void fail(string message);
    errors++;
    $error("lane_tb: cycle %0d: %s", cycle, message);
  endfunction

  // Every play reaches its drive port PLAY_LATENCY after its act
  function automatic void expect_event(event_kind_e kind, longint at, longint data);
    expected.push_back('{kind: kind, cycle: at, data: data});
    if (kind == EV_PLAY) begin
      expected.push_back('{kind: EV_DRIVE, cycle: at - Issue + PlayLatency, data: data});
    end else if (kind == EV_PEER_PLAY) begin
      expected.push_back('{kind: EV_PEER_DRIVE, cycle: at - Issue + PlayLatency, data: data});
    end
  endfunction

  function automatic void expect_lookup(longint at, ff_req_t request);
    lookups.push_back('{cycle: at, request: request});
  endfunction

  function automatic void observe_lookup(ff_req_t request);
    foreach (lookups[i]) begin
      if (lookups[i].cycle == cycle && lookups[i].request == request) begin
        lookups.delete(i);
        return;
      end
    end
    fail($sformatf(
         "unexpected lookup of table %0d, shot 0x%0h, indices %h",
         request.table_id,
         request.shot,
         request.index
         ));
  endfunction

  // A halt flushes the channel from its own cycle on, so plays after it never reach the port
  function automatic void cancel_drives();
    for (int i = expected.size() - 1; i >= 0; i--) begin
      if (expected[i].kind == EV_DRIVE && expected[i].cycle > cycle) begin
        expected.delete(i);
      end
    end
  endfunction

  function automatic void expect_level(level_kind_e kind, longint at, longint value);
    levels.push_back('{kind: kind, cycle: at, value: value});
  endfunction

  function automatic void observe(event_kind_e kind, longint data);
    foreach (expected[i]) begin
      if (expected[i].kind == kind && expected[i].cycle == cycle && expected[i].data == data) begin
        expected.delete(i);
        return;
      end
    end
    fail($sformatf("unexpected %s data 0x%0h", kind.name(), data));
  endfunction

  // The feedback network answers in the next cycle, and the group controller halts in the next cycle
  function automatic void answer_capture();
    plan_rsp[cycle+1] = rsp_script.size() != 0 ? rsp_script.pop_front() : '0;
  endfunction

  function automatic void answer_halt();
    plan_halt[cycle+HaltDelay] = 1'b1;
  endfunction

  function automatic longint level_of(level_kind_e kind);
    case (kind)
      LV_RUNNING: return longint'(running);
      LV_HALTED: return longint'(halted);
      LV_ARRIVE: return longint'(arrive);
      LV_IDLE: return longint'(idle);
      LV_PC: return longint'(pc);
      LV_HOST_ERROR: return longint'(host_error);
      LV_PEER_RUNNING: return longint'(peer_running);
      LV_TB_RUNNING: return longint'(tb_running);
      LV_TB_DONE: return longint'(tb_done);
      LV_ENTRY_CLEAR: return longint'(entry_clear);
      default: return -1;
    endcase
  endfunction

  // Drivers, changed between clock edges
  always @(negedge clk) begin
    shot_strobe <= plan_strobe.exists(cycle);
    shot_number <= plan_strobe.exists(cycle) ? plan_strobe[cycle] : '0;
    run <= plan_run.exists(cycle);
    stop <= plan_stop.exists(cycle);
    halt <= plan_halt.exists(cycle);
    restart <= plan_restart.exists(cycle);
    release_cmd <= plan_release.exists(cycle);
    meas_ready <= !plan_refuse.exists(cycle);
    engine_busy <= plan_engine_busy.exists(cycle);
    drive_busy <= plan_drive_busy.exists(cycle);
    capture_rsp_valid <= plan_rsp.exists(cycle);
    capture_rsp <= plan_rsp.exists(cycle) ? plan_rsp[cycle] : '0;
    tb_cmd <= '{
        start: plan_tb_start.exists(cycle),
        stop: plan_tb_stop.exists(cycle),
        soft_shot: plan_tb_soft.exists(cycle)
    };
    tb_trig <= plan_trig.exists(cycle);
    peer_run <= plan_peer_run.exists(cycle);
    peer_restart <= plan_peer_restart.exists(cycle);
    network_flush <= plan_flush.exists(cycle);
    result_valid <= {1'b0, plan_result.exists(cycle)};
    result[0] <= plan_result.exists(cycle) ? plan_result[cycle] : '0;
    result[1] <= '0;
    if (plan_mask.exists(cycle)) begin
      ff_mask <= plan_mask[cycle];
    end
    if (plan_shelve_pulse.exists(cycle)) begin
      shelve_pulse <= plan_shelve_pulse[cycle];
    end
  end

  // A measure accepted in a network test sends its result with its own tag
  function automatic void send_result();
    result_t answer;
    longint  delay;
    delay = result_delay.exists(accepted) ? result_delay[accepted] : ResultDelay;
    answer = '0;
    answer.state = result_state.exists(accepted) ? result_state[accepted] : STATE_EXCITED;
    answer.tag.shot = shot[SHOT_TAG_WIDTH-1:0];
    answer.tag.index = meas.index;
    plan_result[cycle+delay] = answer;
    accepted++;
  endfunction

  // Host access rule: refused unless the lane is stopped or halted, or when run_i comes with it
  logic host_refuse_due;
  logic peer_refuse_due;

  // Monitor, responders and level checks
  logic meas_waiting;

  // The entry of a lane is cleared in the cycle it takes a strobe, and in the last cycle before it
  // stops by a WAIT or stop_i, which is a fall of running_o without a halt or restart
  logic [1:0] clear_seen_q;
  logic [1:0] clear_take_q;
  logic [1:0] clear_running_q;
  logic [1:0] clear_command_q;

  function automatic void check_entry_clear(string lane, logic seen, logic took, logic was_running,
                                            logic now_running, logic command);
    logic due;
    due = took || (was_running && !now_running);
    if (!command && seen !== due) begin
      fail($sformatf("%s entry clear %0b in the cycle before, expected %0b", lane, seen, due));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_waiting <= 1'b0;
      clear_seen_q <= '0;
      clear_take_q <= '0;
      clear_running_q <= '0;
      clear_command_q <= '0;
      burst_seen <= 0;
      host_refuse_due <= 1'b0;
      peer_refuse_due <= 1'b0;
    end else begin
      if (host_error !== host_refuse_due) begin
        fail($sformatf("host_error %0b, expected %0b", host_error, host_refuse_due));
      end
      if (peer_host_error !== peer_refuse_due) begin
        fail($sformatf("peer host_error %0b, expected %0b", peer_host_error, peer_refuse_due));
      end
      host_refuse_due <= host_req && (running || run);
      peer_refuse_due <= peer_host_req && (peer_running || peer_run);
      if (use_network && meas_valid && meas_ready) begin
        send_result();
      end
      if (play_valid) begin
        observe(EV_PLAY, longint'(play));
      end
      if (ff_valid) begin
        observe_lookup(ff);
      end
      if (halt) begin
        cancel_drives();
      end
      if (channel_valid[0]) begin
        observe(EV_DRIVE, longint'({channel_pulse[0], channel_phase_reset[0]}));
      end
      if (channel_valid[1]) begin
        observe(EV_PEER_DRIVE, longint'({channel_pulse[1], channel_phase_reset[1]}));
      end
      if (channel_fault != '0 || channel_played != '0) begin
        fail("drive channel reported a fault or an engine trigger");
      end
      check_entry_clear("lane", clear_seen_q[0], clear_take_q[0], clear_running_q[0], running,
                        clear_command_q[0]);
      check_entry_clear("peer", clear_seen_q[1], clear_take_q[1], clear_running_q[1], peer_running,
                        clear_command_q[1]);
      clear_seen_q <= {peer_entry_clear, entry_clear};
      clear_take_q <= {peer_shot_start, shot_start};
      clear_running_q <= {peer_running, running};
      clear_command_q <= {peer_restart, halt || restart};
      if (meas_valid && !meas_waiting) begin
        observe(EV_MEAS, longint'(meas));
      end
      meas_waiting <= meas_valid && !meas_ready;
      if (capture_valid) begin
        observe(EV_CAPTURE, longint'(capture));
        answer_capture();
      end
      if (halt_req) begin
        observe(EV_HALT, longint'({halt_cause, halt_pc}));
        answer_halt();
      end
      if (cause.late) begin
        observe(EV_LATE, 0);
      end
      if (cause.timeout) begin
        observe(EV_TIMEOUT, 0);
      end
      if (cause.adc) begin
        observe(EV_ADC, 0);
      end
      if (cause.state) begin
        observe(EV_STATE, 0);
      end
      if (cause.halt || cause.channel || cause.exhausted) begin
        fail("lane raised a cause it does not own");
      end
      if (peer_play_valid) begin
        observe(EV_PEER_PLAY, longint'(peer_play));
      end
      if (peer_cause.late) begin
        observe(EV_PEER_LATE, 0);
      end
      if (peer_shot_start) begin
        observe(EV_PEER_START, longint'(peer_shot));
      end
      if (peer_shot_end) begin
        observe(EV_PEER_END, 0);
      end
      if (peer_halt_req || peer_meas_valid || peer_capture_valid || peer_ff_valid
          || peer_cause.timeout || peer_cause.adc || peer_cause.state || peer_cause.channel
          || peer_cause.halt || peer_cause.exhausted) begin
        fail("peer lane did something outside its program");
      end
      if (shot_start) begin
        observe(EV_START, longint'(shot));
      end
      if (shot_end) begin
        observe(EV_END, 0);
      end
      if (tb_strobe && cycle >= burst_first && cycle <= burst_last) begin
        if (longint'(tb_number) != cycle - burst_first) begin
          fail($sformatf("burst strobe number %0d", tb_number));
        end
        burst_seen <= burst_seen + 1;
      end else if (tb_strobe) begin
        observe(EV_TB_STROBE, longint'(tb_number));
      end
      if (tb_now != time_t'(cycle + now_shift)) begin
        fail($sformatf("timebase now %0d", tb_now));
      end
      for (int i = levels.size() - 1; i >= 0; i--) begin
        if (levels[i].cycle == cycle) begin
          if (level_of(levels[i].kind) != levels[i].value) begin
            fail($sformatf(
                 "%s is %0d, expected %0d",
                 levels[i].kind.name(),
                 level_of(
                     levels[i].kind
                 ),
                 levels[i].value
                 ));
          end
          levels.delete(i);
        end
      end
      if (cycle - cycle_jump > CycleLimit) begin
        fail("watchdog: cycle limit reached");
        $finish;
      end
    end
  end

  // Instruction encoding
  function automatic void check_field(string name, longint value, int width);
    if (value < 0 || value >= (longint'(1) << width)) begin
      fail($sformatf("%s %0d does not fit %0d bits", name, value, width));
    end
  endfunction

  function automatic instr_t encode(logic [OPCODE_WIDTH-1:0] opcode, longint ts,
                                    logic [OPERAND_WIDTH-1:0] operands);
    check_field("timestamp", ts, TIMESTAMP_WIDTH);
    return '{opcode: opcode, timestamp: timestamp_t'(ts), operands: operands};
  endfunction

  function automatic instr_t op_wait(longint ts, bit stop_run);
    return encode(OP_WAIT, ts, OPERAND_WIDTH'(stop_run));
  endfunction

  function automatic instr_t op_play(longint ts, pulse_id_t pulse, bit phase_reset = 1'b0);
    return encode(OP_PLAY, ts, OPERAND_WIDTH'({phase_reset, pulse}));
  endfunction

  function automatic instr_t op_measure(longint ts, int length, meas_mode_e mode = MEAS_PLAIN,
                                        bit lru = 1'b0, bit deplete = 1'b0, bit shelve = 1'b0);
    logic [OPERAND_WIDTH-1:0] operands;
    check_field("length", longint'(length), WINDOW_LEN_WIDTH);
    operands = OPERAND_WIDTH'({mode, window_len_t'(length)});
    operands[MEASURE_LRU_BIT] = lru;
    operands[MEASURE_SHELVE_BIT] = shelve;
    operands[MEASURE_DEPLETE_BIT] = deplete;
    return encode(OP_MEASURE, ts, operands);
  endfunction

  // Operand bit n alone
  function automatic logic [OPERAND_WIDTH-1:0] bit_at(int n);
    return OPERAND_WIDTH'(1) << n;
  endfunction

  // MEASURE at ts 15, the place of the illegal word, with any operand bits set
  function automatic instr_t raw_measure(logic [OPERAND_WIDTH-1:0] flags, int length);
    return encode(OP_MEASURE, 15, flags | OPERAND_WIDTH'(length));
  endfunction

  function automatic instr_t op_ext(longint ts, int subop, int operands);
    check_field("sub-opcode", longint'(subop), EXT_SUBOP_WIDTH);
    check_field("operands", longint'(operands), EXT_SUBOP_LSB);
    return encode(OP_EXT, ts, {EXT_SUBOP_WIDTH'(subop), EXT_SUBOP_LSB'(operands)});
  endfunction

  function automatic instr_t op_branch(longint ts, int source, int index, logic [3:0] states,
                                       int target);
    check_field("source", longint'(source), QUBIT_ID_WIDTH);
    check_field("index", longint'(index), MEAS_INDEX_WIDTH);
    check_field("target", longint'(target), PC_WIDTH);
    return encode(OP_BRANCH, ts, {pc_t'(target), states, 4'(index), qubit_id_t'(source)});
  endfunction

  function automatic instr_t op_count(longint ts, int counter, int iterations, int target);
    check_field("counter", longint'(counter), 2);
    check_field("iterations", longint'(iterations), LOOP_COUNT_WIDTH);
    check_field("target", longint'(target), PC_WIDTH);
    return encode(OP_COUNT, ts, {pc_t'(target), 10'(iterations), 2'(counter)});
  endfunction

  function automatic instr_t op_barrier(longint ts);
    return encode(OP_BARRIER, ts, '0);
  endfunction

  function automatic instr_t op_advance(longint ts, int source, int count);
    check_field("source", longint'(source), QUBIT_ID_WIDTH);
    check_field("count", longint'(count), MEAS_INDEX_WIDTH);
    return encode(OP_ADVANCE, ts, OPERAND_WIDTH'({8'(count), qubit_id_t'(source)}));
  endfunction

  // FEEDFORWARD t, i and the table form of ADVANCE t, n
  function automatic instr_t op_feedforward(longint ts, int table_id, int index);
    check_field("table", longint'(table_id), FF_TABLE_WIDTH);
    check_field("index", longint'(index), BRANCH_INDEX_WIDTH);
    return op_ext(ts, EXT_FEEDFORWARD, {4'(index), 2'b00, 2'(table_id)});
  endfunction

  function automatic instr_t op_advance_table(longint ts, int table_id, int count);
    check_field("table", longint'(table_id), FF_TABLE_WIDTH);
    check_field("count", longint'(count), MEAS_INDEX_WIDTH);
    return encode(
        OP_ADVANCE, ts, bit_at(ADVANCE_TABLE_BIT) | OPERAND_WIDTH'({8'(count), 2'b00, 2'(table_id)})
    );
  endfunction

  // Measure base arithmetic: sums stop at the index that never matches
  function automatic int index_add(int base, int step);
    return base + step >= IndexNone ? IndexNone : base + step;
  endfunction

  // Expected payloads
  function automatic longint play_data(pulse_id_t pulse, bit phase_reset = 1'b0);
    drive_req_t request;
    request = '{pulse: pulse, phase_reset: phase_reset};
    return longint'(request);
  endfunction

  function automatic longint meas_data(int length, meas_mode_e mode, int index, bit lru = 1'b0,
                                       bit deplete = 1'b0, bit shelve = 1'b0, bit capture = 1'b0,
                                       bit bin = 1'b0);
    meas_req_t request;
    check_field("length", longint'(length), WINDOW_LEN_WIDTH);
    check_field("index", longint'(index), MEAS_INDEX_WIDTH);
    request = '{
        length: window_len_t'(length),
        mode: mode,
        lru: lru,
        shelve: shelve,
        deplete: deplete,
        capture: capture,
        bin: bin,
        index: MEAS_INDEX_WIDTH'(index)
    };
    return longint'(request);
  endfunction

  function automatic longint capture_data(int source, shot_t number, int index);
    capture_req_t request;
    check_field("source", longint'(source), QUBIT_ID_WIDTH);
    check_field("index", longint'(index), MEAS_INDEX_WIDTH);
    request = '{source: qubit_id_t'(source), shot: number, index: MEAS_INDEX_WIDTH'(index)};
    return longint'(request);
  endfunction

  // A lookup names the lane's shot and base(s) + i for every source s
  function automatic ff_req_t lookup_data(int table_id, shot_t number, int base[MAX_QUBITS],
                                          int index);
    ff_req_t request;
    request.table_id = ff_table_t'(table_id);
    request.shot = number;
    for (int q = 0; q < MAX_QUBITS; q++) begin
      request.index[q] = MEAS_INDEX_WIDTH'(index_add(base[q], index));
    end
    return request;
  endfunction

  function automatic longint halt_data(halt_cause_e halt_cause_value, int halt_pc_value);
    check_field("pc", longint'(halt_pc_value), PC_WIDTH);
    return longint'({halt_cause_value, pc_t'(halt_pc_value)});
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Host access
  task automatic wait_cycle(longint at);
    while (cycle < at) begin
      @(negedge clk);
    end
  endtask

  task automatic load(instr_t image[int], input bit to_peer = 1'b0);
    foreach (image[address]) begin
      @(negedge clk);
      host_req <= !to_peer;
      peer_host_req <= to_peer;
      host_we <= 1'b1;
      host_addr <= pc_t'(address);
      host_wdata <= image[address];
    end
    @(negedge clk);
    host_req <= 1'b0;
    peer_host_req <= 1'b0;
    host_we <= 1'b0;
    check_ram(image, to_peer);
  endtask

  // Read every word back, each read accepted
  task automatic check_ram(instr_t image[int], input bit to_peer = 1'b0);
    foreach (image[address]) begin
      host_req <= !to_peer;
      peer_host_req <= to_peer;
      host_addr <= pc_t'(address);
      @(negedge clk);
      host_req <= 1'b0;
      peer_host_req <= 1'b0;
      #1;
      if ((to_peer ? peer_host_rdata : host_rdata) !== image[address]) begin
        fail($sformatf(
             "host read of %0d gave 0x%0h", address, to_peer ? peer_host_rdata : host_rdata));
      end
      if ((to_peer ? peer_host_error : host_error) !== 1'b0) begin
        fail($sformatf("host read of %0d refused", address));
      end
    end
  endtask

  task automatic host_write(longint at, pc_t address, instr_t word);
    wait_cycle(at);
    host_req <= 1'b1;
    host_we <= 1'b1;
    host_addr <= address;
    host_wdata <= word;
    @(negedge clk);
    host_req <= 1'b0;
    host_we  <= 1'b0;
  endtask

  task automatic host_read(longint at, pc_t address);
    wait_cycle(at);
    host_req  <= 1'b1;
    host_we   <= 1'b0;
    host_addr <= address;
    @(negedge clk);
    host_req <= 1'b0;
  endtask

  // Test bookkeeping
  int errors_before;
  string test_name;

  task automatic begin_test(string name);
    test_name = name;
    errors_before = errors;
    accepted = 0;
    wait_cycle(cycle + 2);
    if (running || !idle || peer_running) begin
      fail("lanes not stopped and idle at test start");
    end
  endtask

  task automatic end_test(longint stop_at);
    wait_cycle(stop_at);
    foreach (expected[i]) begin
      fail($sformatf(
           "%s: missing %s at %0d data 0x%0h",
           test_name,
           expected[i].kind.name(),
           expected[i].cycle,
           expected[i].data
           ));
    end
    foreach (lookups[i]) begin
      fail($sformatf(
           "%s: missing lookup at %0d of table %0d",
           test_name,
           lookups[i].cycle,
           lookups[i].request.table_id
           ));
    end
    expected.delete();
    levels.delete();
    lookups.delete();
    rsp_script.delete();
    result_delay.delete();
    result_state.delete();
    use_network = 1'b0;
    use_channel_busy = 1'b0;
    if (errors == errors_before) begin
      passed++;
      $display("lane_tb: %s passed", test_name);
    end else begin
      failed++;
      $display("lane_tb: %s FAILED", test_name);
    end
  endtask

  // Run a program whose word 0 is a WAIT for the strobe, and give the first strobe. The WAIT
  // acts RunGap after run_i, drains in DrainGap and ends the start-up segment with shot_end.
  task automatic begin_run(output longint strobe_at, input shot_t number);
    longint run_at;
    run_at = cycle + 2;
    plan_run[run_at] = 1'b1;
    expect_event(EV_END, run_at + RunGap + DrainGap + 1, 0);
    strobe_at = run_at + RunGap + DrainGap + 6;
    plan_strobe[strobe_at] = number;
    expect_event(EV_START, strobe_at, longint'(number));
  endtask

  // A WAIT that stops, acting in cycle at with nothing left to drain
  function automatic void expect_stop(longint at);
    expect_event(EV_END, at + DrainGap + 1, 0);
    expect_level(LV_RUNNING, at + DrainGap + 1, 1);
    expect_level(LV_RUNNING, at + DrainGap + 2, 0);
  endfunction

  // Tests
  task automatic test_straight_line();
    instr_t image[int];
    longint s;
    begin_test("straight_line");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'h11);
    image[2] = op_play(11, 8'h12, 1'b1);
    image[3] = op_play(12, 8'h13);
    image[4] = op_play(13, 8'h14);
    image[5] = op_measure(14, 100);
    image[6] = op_measure(130, 4);
    image[7] = op_wait(200, 1'b1);
    load(image);
    begin_run(s, 32'd7);
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h11));
    expect_event(EV_PLAY, s + 11 + Issue, play_data(8'h12, 1'b1));
    expect_event(EV_PLAY, s + 12 + Issue, play_data(8'h13));
    expect_event(EV_PLAY, s + 13 + Issue, play_data(8'h14));
    expect_event(EV_MEAS, s + 14 + Issue, meas_data(100, MEAS_PLAIN, 0));
    expect_event(EV_MEAS, s + 130 + Issue, meas_data(4, MEAS_PLAIN, 1));
    expect_stop(s + 200);
    end_test(s + 210);
  endtask

  task automatic test_loop();
    instr_t image[int];
    longint s;
    longint t0;
    begin_test("count_loop");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'h21);
    image[2] = op_play(14, 8'h22);
    image[3] = op_count(16, 1, 5, 1);
    image[4] = op_wait(40, 1'b1);
    load(image);
    begin_run(s, 32'd3);
    t0 = s;
    for (int k = 0; k < 5; k++) begin
      expect_event(EV_PLAY, t0 + 10 + Issue, play_data(8'h21));
      expect_event(EV_PLAY, t0 + 14 + Issue, play_data(8'h22));
      // A taken COUNT moves T0 so that its target acts exactly RefetchGap after it
      if (k < 4) begin
        t0 = t0 + 16 + RefetchGap - 10;
      end
    end
    expect_stop(t0 + 40);
    end_test(t0 + 50);
  endtask

  task automatic test_late();
    instr_t image[int];
    longint s;
    begin_test("late");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(0, 8'h31);
    image[2] = op_play(10, 8'h32);
    image[3] = op_play(5, 8'h33);
    image[4] = op_play(20, 8'h34);
    image[5] = op_measure(30, 16);
    image[6] = op_play(31, 8'h35);
    image[7] = op_measure(32, 8);
    image[8] = op_wait(50, 1'b1);
    load(image);
    begin_run(s, 32'd1);
    // Timestamp 0 after the strobe can act no earlier than StrobeGap after the take
    expect_event(EV_PLAY, s + StrobeGap + Issue, play_data(8'h31));
    expect_event(EV_LATE, s + StrobeGap + Issue, 0);
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h32));
    // Timestamp 5 has passed, so it follows the previous play in the next cycle
    expect_event(EV_PLAY, s + 11 + Issue, play_data(8'h33));
    expect_event(EV_LATE, s + 11 + Issue, 0);
    expect_event(EV_PLAY, s + 20 + Issue, play_data(8'h34));
    // The first measure is refused twice, the second has to wait for the first
    plan_refuse[s+30+Issue] = 1'b1;
    plan_refuse[s+31+Issue] = 1'b1;
    expect_event(EV_MEAS, s + 30 + Issue, meas_data(16, MEAS_PLAIN, 0));
    expect_event(EV_LATE, s + 30 + Issue + 1, 0);
    expect_event(EV_PLAY, s + 31 + Issue, play_data(8'h35));
    expect_event(EV_MEAS, s + 33 + Issue, meas_data(8, MEAS_PLAIN, 1));
    expect_event(EV_LATE, s + 33 + Issue, 0);
    expect_stop(s + 50);
    end_test(s + 60);
  endtask

  task automatic test_held_strobe();
    instr_t image[int];
    longint s;
    longint held_at;
    longint take_at;
    begin_test("held_strobe");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'h41);
    image[2] = op_wait(20, 1'b0);
    image[3] = op_play(40, 8'h42);
    image[4] = op_wait(50, 1'b1);
    load(image);
    begin_run(s, 32'd20);
    held_at = s + 15;
    plan_strobe[held_at] = 32'd21;
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h41));
    expect_event(EV_END, s + 20 + DrainGap + 1, 0);
    take_at = s + 20 + DrainGap + 2;
    expect_event(EV_START, take_at, 21);
    // T0 is the held strobe's cycle, not the take
    expect_event(EV_PLAY, held_at + 40 + Issue, play_data(8'h42));
    expect_stop(held_at + 50);
    end_test(held_at + 60);
  endtask

  // A strobe held for 2^24 cycles or more leaves every timestamp of its shot behind, so the play
  // after the WAIT acts late at the first cycle it can. The held count is moved close to its
  // stop instead of waiting that long.
  task automatic test_held_strobe_expired();
    instr_t image[int];
    longint s;
    longint held_at;
    longint take_at;
    begin_test("held_strobe_expired");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'h61);
    image[2] = op_wait(20, 1'b0);
    image[3] = op_play(40, 8'h62);
    image[4] = op_wait(50, 1'b1);
    load(image);
    begin_run(s, 32'd20);
    held_at = s + 15;
    plan_strobe[held_at] = 32'd21;
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h61));
    expect_event(EV_END, s + 20 + DrainGap + 1, 0);
    take_at = s + 20 + DrainGap + 2;
    expect_event(EV_START, take_at, 21);
    expect_event(EV_PLAY, take_at + StrobeGap + Issue, play_data(8'h62));
    expect_event(EV_LATE, take_at + StrobeGap + Issue, 0);
    expect_stop(take_at + StrobeGap + 1);
    wait_cycle(held_at + 2);
    force u_dut.u_shot.held_offset_q = 25'h0FF_FFFE;
    #0.1 release u_dut.u_shot.held_offset_q;
    end_test(take_at + 30);
  endtask

  task automatic test_lost_strobe();
    instr_t image[int];
    longint s;
    longint held_at;
    longint take_at;
    longint next_at;
    begin_test("lost_strobe");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'h51);
    image[2] = op_wait(20, 1'b0);
    image[3] = op_play(30, 8'h52);
    image[4] = op_wait(40, 1'b0);
    image[5] = op_play(10, 8'h53);
    image[6] = op_wait(20, 1'b1);
    load(image);
    begin_run(s, 32'd30);
    held_at = s + 12;
    plan_strobe[held_at] = 32'd31;
    plan_strobe[s+14] = 32'd32;
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h51));
    expect_event(EV_END, s + 20 + DrainGap + 1, 0);
    take_at = s + 20 + DrainGap + 2;
    expect_event(EV_START, take_at, 31);
    expect_event(EV_LATE, take_at + 1, 0);
    expect_event(EV_PLAY, held_at + 30 + Issue, play_data(8'h52));
    expect_event(EV_END, held_at + 40 + DrainGap + 1, 0);
    next_at = held_at + 40 + DrainGap + 10;
    plan_strobe[next_at] = 32'd33;
    expect_event(EV_START, next_at, 33);
    expect_event(EV_PLAY, next_at + 10 + Issue, play_data(8'h53));
    expect_stop(next_at + 20);
    end_test(next_at + 30);
  endtask

  // Program A: the target's timestamp is not later than the branch, so T0 moves
  // A hit on a faulty result raises adc, and a hit reading leakage or ambiguous raises state
  function automatic void expect_hit_causes(capture_rsp_t answer, longint at);
    if (answer.hit && answer.adc_fault) begin
      expect_event(EV_ADC, at, 0);
    end
    if (answer.hit && answer.state inside {STATE_LEAKAGE, STATE_AMBIGUOUS}) begin
      expect_event(EV_STATE, at, 0);
    end
  endfunction

  task automatic branch_run_a(string name, capture_rsp_t answer, bit taken, bit timeout,
                              shot_t number);
    instr_t image[int];
    longint s;
    longint t0;
    begin_test(name);
    image[0] = op_wait(0, 1'b0);
    image[1] = op_branch(10, 3, 2, 4'b0010, 5);
    image[2] = op_play(14, 8'h61);
    image[3] = op_wait(30, 1'b1);
    image[4] = op_play(0, 8'hee);
    image[5] = op_play(4, 8'h62);
    image[6] = op_play(5, 8'h63);
    image[7] = op_wait(20, 1'b1);
    load(image);
    rsp_script.push_back(answer);
    begin_run(s, number);
    expect_event(EV_CAPTURE, s + 10 + Issue, capture_data(3, number, 2));
    expect_hit_causes(answer, s + 10 + FallGap);
    if (taken) begin
      t0 = s + 10 + RefetchGap - 4;
      expect_event(EV_PLAY, t0 + 4 + Issue, play_data(8'h62));
      expect_event(EV_PLAY, t0 + 5 + Issue, play_data(8'h63));
      expect_stop(t0 + 20);
      end_test(t0 + 30);
    end else begin
      if (timeout) begin
        expect_event(EV_TIMEOUT, s + 10 + FallGap, 0);
      end
      expect_event(EV_PLAY, s + 14 + Issue, play_data(8'h61));
      expect_stop(s + 30);
      end_test(s + 40);
    end
  endtask

  // Program B: the target is later than the branch, so T0 stays and the target is late
  task automatic branch_run_b(string name, capture_rsp_t answer, bit taken, shot_t number);
    instr_t image[int];
    longint s;
    begin_test(name);
    image[0] = op_wait(0, 1'b0);
    image[1] = op_branch(10, 1, 0, 4'b0101, 4);
    image[2] = op_play(11, 8'h71);
    image[3] = op_wait(30, 1'b1);
    image[4] = op_play(12, 8'h72);
    image[5] = op_play(40, 8'h73);
    image[6] = op_wait(50, 1'b1);
    load(image);
    rsp_script.push_back(answer);
    begin_run(s, number);
    expect_event(EV_CAPTURE, s + 10 + Issue, capture_data(1, number, 0));
    expect_hit_causes(answer, s + 10 + FallGap);
    if (taken) begin
      expect_event(EV_PLAY, s + 10 + RefetchGap + Issue, play_data(8'h72));
      expect_event(EV_LATE, s + 10 + RefetchGap + Issue, 0);
      expect_event(EV_PLAY, s + 40 + Issue, play_data(8'h73));
      expect_stop(s + 50);
      end_test(s + 60);
    end else begin
      expect_event(EV_PLAY, s + 10 + FallGap + Issue, play_data(8'h71));
      expect_event(EV_LATE, s + 10 + FallGap + Issue, 0);
      expect_stop(s + 30);
      end_test(s + 40);
    end
  endtask

  task automatic test_branches();
    branch_run_a("branch_taken", '{hit: 1'b1, state: STATE_EXCITED, adc_fault: 1'b0}, 1'b1, 1'b0,
                 32'd18);
    branch_run_a("branch_not_taken", '{hit: 1'b1, state: STATE_GROUND, adc_fault: 1'b0}, 1'b0,
                 1'b0, 32'd19);
    branch_run_a("branch_timeout", '{hit: 1'b0, state: STATE_EXCITED, adc_fault: 1'b0}, 1'b0,
                 1'b1, 32'd20);
    branch_run_b("branch_taken_late_target", '{hit: 1'b1, state: STATE_LEAKAGE, adc_fault: 1'b0},
                 1'b1, 32'd5);
    branch_run_b("branch_fall_through_late", '{hit: 1'b1, state: STATE_EXCITED, adc_fault: 1'b0},
                 1'b0, 32'd6);
    // The branch decides by its state set as usual, and the hit raises its causes
    branch_run_a("branch_adc_fault_taken", '{hit: 1'b1, state: STATE_EXCITED, adc_fault: 1'b1},
                 1'b1, 1'b0, 32'h8000_0015);
    branch_run_a("branch_ambiguous_not_taken",
                 '{hit: 1'b1, state: STATE_AMBIGUOUS, adc_fault: 1'b0}, 1'b0, 1'b0, 32'd22);
    branch_run_a("branch_leakage_adc_fault", '{hit: 1'b1, state: STATE_LEAKAGE, adc_fault: 1'b1},
                 1'b0, 1'b0, 32'hffff_fff0);
  endtask

  // An illegal word at PC 2 raises halt_req in place of its act
  task automatic illegal_run(string name, instr_t bad, halt_cause_e expected_cause);
    instr_t image[int];
    longint s;
    longint h;
    begin_test(name);
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(5, 8'h81);
    image[2] = bad;
    image[3] = op_play(16, 8'h82);
    image[4] = op_wait(30, 1'b1);
    load(image);
    begin_run(s, 32'd2);
    expect_event(EV_PLAY, s + 5 + Issue, play_data(8'h81));
    h = s + 15 + Issue;
    expect_event(EV_HALT, h, halt_data(expected_cause, 2));
    expect_level(LV_PC, h, 2);
    expect_level(LV_HALTED, h + HaltDelay, 0);
    expect_level(LV_HALTED, h + HaltDelay + 1, 1);
    expect_level(LV_RUNNING, h + HaltDelay + 1, 0);
    expect_level(LV_ARRIVE, h + HaltDelay + 1, 1);
    plan_restart[h+8] = 1'b1;
    expect_level(LV_HALTED, h + 9, 0);
    expect_level(LV_PC, h + 9, 0);
    // A halted lane gives the host its RAM
    expect_level(LV_IDLE, h + 4, 1);
    expect_level(LV_HOST_ERROR, h + 5, 0);
    host_read(h + 4, 2);
    #1;
    if (host_rdata !== bad) begin
      fail($sformatf("read while halted gave 0x%0h", host_rdata));
    end
    end_test(h + 40);
  endtask

  task automatic test_runoff();
    instr_t image[int];
    longint s;
    longint t0;
    begin_test("run_off_end");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_count(5, 0, 2, DEPTH - 2);
    image[DEPTH-2] = op_play(0, 8'h91);
    image[DEPTH-1] = op_play(1, 8'h92);
    load(image);
    begin_run(s, 32'd4);
    t0 = s + 5 + RefetchGap;
    expect_event(EV_PLAY, t0 + Issue, play_data(8'h91));
    expect_event(EV_PLAY, t0 + 1 + Issue, play_data(8'h92));
    // Past the last word the lane halts in the next cycle, naming the last PC
    expect_event(EV_HALT, t0 + 2 + Issue, halt_data(HALT_RUNOFF, DEPTH - 1));
    plan_restart[t0+20] = 1'b1;
    expect_level(LV_HALTED, t0 + 2 + Issue + HaltDelay + 1, 1);
    expect_level(LV_HALTED, t0 + 21, 0);
    end_test(t0 + 50);
  endtask

  task automatic test_illegal();
    logic [OPERAND_WIDTH-1:0] flags;
    int table_reserved[4] = '{2, 3, 13, 20};
    int feedforward_reserved[6] = '{2, 3, 8, 9, 12, 17};
    illegal_run("reserved_advance_low", encode(OP_ADVANCE, 15, 21'h2000 | 21'h0ff3), HALT_RESERVED);
    illegal_run("reserved_advance_high", encode(OP_ADVANCE, 15, 21'h100000), HALT_RESERVED);
    // The table form reserves bits 3:2 of the source field as well
    foreach (table_reserved[k]) begin
      illegal_run($sformatf("advance_table_reserved_%0d", table_reserved[k]), encode(
                  OP_ADVANCE, 15, bit_at(ADVANCE_TABLE_BIT) | bit_at(table_reserved[k]) | 21'h0ff1),
                  HALT_RESERVED);
    end
    illegal_run("reserved_play", encode(OP_PLAY, 15, 21'h0200), HALT_RESERVED);
    illegal_run("reserved_wait", encode(OP_WAIT, 15, 21'h0020), HALT_RESERVED);
    illegal_run("reserved_barrier", encode(OP_BARRIER, 15, 21'h100000), HALT_RESERVED);
    illegal_run("reserved_measure", raw_measure(bit_at(MEASURE_BIN_BIT + 1), 64), HALT_RESERVED);
    illegal_run("reserved_measure_top", raw_measure(bit_at(20), 64), HALT_RESERVED);
    flags = bit_at(MEASURE_SHELVE_BIT) | bit_at(MEASURE_BIN_BIT + 1);
    illegal_run("measure_shelve_reserved", raw_measure(flags, 64), HALT_RESERVED);
    // A reserved bit is found before the window length, and the LRU, SHELVE, DEPLETE, CAPTURE and
    // BIN flags leave the length check
    illegal_run("measure_reserved_window_3", raw_measure(bit_at(MEASURE_BIN_BIT + 1), 3),
                HALT_RESERVED);
    illegal_run("measure_capture_bin_window_3",
                raw_measure(bit_at(MEASURE_CAPTURE_BIT) | bit_at(MEASURE_BIN_BIT), 3), HALT_WINDOW);
    illegal_run("measure_shelve_window_3", raw_measure(bit_at(MEASURE_SHELVE_BIT), 3),
                HALT_WINDOW);
    illegal_run("measure_all_flags_reset_window_1025",
                op_measure(15, 1025, MEAS_RESET, 1'b1, 1'b1, 1'b1), HALT_WINDOW);
    illegal_run("measure_lru_window_3", op_measure(15, 3, MEAS_PLAIN, 1'b1), HALT_WINDOW);
    illegal_run("measure_deplete_window_3", raw_measure(bit_at(MEASURE_DEPLETE_BIT), 3),
                HALT_WINDOW);
    illegal_run("measure_deplete_reset_window_1025", op_measure(15, 1025, MEAS_RESET, 1'b1, 1'b1),
                HALT_WINDOW);
    illegal_run("measure_lru_reset_window_1025", op_measure(15, 1025, MEAS_RESET, 1'b1),
                HALT_WINDOW);
    // Sub-opcodes 1 to 7 are undefined whatever their operands, and the sub-opcode is checked
    // before the reserved bits of FEEDFORWARD
    for (int subop = 1; subop < 2 ** EXT_SUBOP_WIDTH; subop++) begin
      illegal_run($sformatf("ext_subop_%0d", subop), op_ext(15, subop, 'h2_a5a5), HALT_OPCODE);
      illegal_run($sformatf("ext_subop_%0d_zero", subop), op_ext(15, subop, 0), HALT_OPCODE);
    end
    illegal_run("feedforward_reserved_mix", op_ext(15, EXT_FEEDFORWARD, 'h2_a5a5), HALT_RESERVED);
    foreach (feedforward_reserved[k]) begin
      illegal_run($sformatf("feedforward_reserved_%0d", feedforward_reserved[k]), encode(
                  OP_EXT, 15, bit_at(feedforward_reserved[k]) | 21'h00f3), HALT_RESERVED);
    end
    illegal_run("count_zero_iterations", op_count(15, 0, 0, 0), HALT_RESERVED);
    illegal_run("window_3", op_measure(15, 3), HALT_WINDOW);
    illegal_run("window_1025", op_measure(15, 1025), HALT_WINDOW);
    if (DEPTH < 2 ** PC_WIDTH) begin
      illegal_run("branch_target", op_branch(15, 0, 0, 4'b1111, DEPTH), HALT_TARGET);
      illegal_run("count_target", op_count(15, 0, 3, DEPTH), HALT_TARGET);
    end
    test_runoff();
  endtask

  task automatic test_drain();
    instr_t image  [int];
    longint s;
    longint second;
    begin_test("wait_drain");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(5, 8'ha1);
    image[2] = op_measure(8, 32);
    image[3] = op_wait(10, 1'b0);
    image[4] = op_play(3, 8'ha2);
    image[5] = op_measure(5, 4);
    image[6] = op_wait(6, 1'b1);
    load(image);
    begin_run(s, 32'd9);
    expect_event(EV_PLAY, s + 5 + Issue, play_data(8'ha1));
    expect_event(EV_MEAS, s + 8 + Issue, meas_data(32, MEAS_PLAIN, 0));
    for (longint c = s + 7; c <= s + 20; c++) begin
      plan_drive_busy[c] = 1'b1;
    end
    for (longint c = s + 10; c <= s + 25; c++) begin
      plan_engine_busy[c] = 1'b1;
    end
    // shot_end follows the first cycle from WAIT + DrainGap with nothing busy or pending
    expect_event(EV_END, max2(s + 10 + DrainGap, s + 26) + 1, 0);
    expect_level(LV_IDLE, s + 24, 0);
    // Waiting for a strobe is not idle
    expect_level(LV_IDLE, s + 34, 0);
    second = s + 40;
    plan_strobe[second] = 32'd10;
    expect_event(EV_START, second, 10);
    expect_event(EV_PLAY, second + 3 + Issue, play_data(8'ha2));
    expect_event(EV_MEAS, second + 5 + Issue, meas_data(4, MEAS_PLAIN, 0));
    for (longint c = second + 6; c <= second + 12; c++) begin
      plan_refuse[c] = 1'b1;
    end
    expect_event(EV_LATE, second + 7, 0);
    expect_event(EV_END, second + 14 + 1, 0);
    expect_level(LV_RUNNING, second + 15, 1);
    expect_level(LV_RUNNING, second + 16, 0);
    expect_level(LV_IDLE, second + 16, 1);
    end_test(second + 30);
  endtask

  task automatic test_stop();
    instr_t image  [int];
    longint s;
    longint run_at;
    begin_test("stop_request");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(5, 8'hb1);
    image[2] = op_wait(10, 1'b0);
    image[3] = op_play(5, 8'hb2);
    image[4] = op_wait(10, 1'b1);
    load(image);
    begin_run(s, 32'd11);
    plan_stop[s+3] = 1'b1;
    expect_event(EV_PLAY, s + 5 + Issue, play_data(8'hb1));
    expect_stop(s + 10);
    end_test(s + 30);

    begin_test("stop_while_waiting");
    run_at = cycle + 2;
    plan_run[run_at] = 1'b1;
    expect_event(EV_END, run_at + RunGap + DrainGap + 1, 0);
    plan_stop[run_at+11] = 1'b1;
    expect_level(LV_RUNNING, run_at + 11, 1);
    expect_level(LV_RUNNING, run_at + 12, 0);
    end_test(run_at + 30);
  endtask

  task automatic test_barrier();
    instr_t image  [int];
    longint s;
    longint first;
    longint second;
    begin_test("barrier_and_reset");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_barrier(5);
    image[2] = op_play(1, 8'hc1);
    image[3] = op_play(10, 8'hc2);
    image[4] = op_measure(12, 20, MEAS_RESET);
    image[5] = op_play(3, 8'hc3);
    image[6] = op_measure(4, 10);
    image[7] = op_wait(20, 1'b1);
    load(image);
    begin_run(s, 32'd12);
    plan_release[s+2] = 1'b1;
    expect_level(LV_ARRIVE, s + 5, 0);
    expect_level(LV_ARRIVE, s + 5 + Issue, 1);
    first = s + 20;
    plan_release[first] = 1'b1;
    expect_level(LV_ARRIVE, first, 1);
    expect_level(LV_ARRIVE, first + 1, 0);
    // Timestamp 1 after the release acts ReleaseGap after it, late
    expect_event(EV_PLAY, first + ReleaseGap + Issue, play_data(8'hc1));
    expect_event(EV_LATE, first + ReleaseGap + Issue, 0);
    expect_event(EV_PLAY, first + 10 + Issue, play_data(8'hc2));
    expect_event(EV_MEAS, first + 12 + Issue, meas_data(20, MEAS_RESET, 0));
    expect_level(LV_ARRIVE, first + 12 + Issue, 0);
    expect_level(LV_ARRIVE, first + 12 + Issue + 1, 0);
    expect_level(LV_ARRIVE, second - 1, 0);
    second = first + 40;
    plan_release[second] = 1'b1;
    expect_event(EV_PLAY, second + 3 + Issue, play_data(8'hc3));
    expect_event(EV_MEAS, second + 4 + Issue, meas_data(10, MEAS_PLAIN, 1));
    expect_stop(second + 20);
    end_test(second + 30);
  endtask

  // LRU measures go out at their timestamps, back to back and while the engine is busy, and the
  // flag reaches the request in both modes
  task automatic test_lru();
    instr_t image[int];
    longint s;
    longint released;
    begin_test("lru_measures");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(10, 4, MEAS_PLAIN, 1'b1);
    image[2] = op_measure(11, 4, MEAS_PLAIN, 1'b1);
    image[3] = op_measure(12, 4);
    image[4] = op_measure(20, 8, MEAS_RESET, 1'b1);
    image[5] = op_play(3, 8'hd1);
    image[6] = op_measure(4, 1024, MEAS_PLAIN, 1'b1);
    image[7] = op_wait(10, 1'b1);
    load(image);
    begin_run(s, 32'd21);
    for (longint c = s + 11; c <= s + 45; c++) begin
      plan_engine_busy[c] = 1'b1;
    end
    expect_event(EV_MEAS, s + 10 + Issue, meas_data(4, MEAS_PLAIN, 0, 1'b1));
    expect_event(EV_MEAS, s + 11 + Issue, meas_data(4, MEAS_PLAIN, 1, 1'b1));
    expect_event(EV_MEAS, s + 12 + Issue, meas_data(4, MEAS_PLAIN, 2));
    expect_event(EV_MEAS, s + 20 + Issue, meas_data(8, MEAS_RESET, 3, 1'b1));
    expect_level(LV_ARRIVE, s + 20 + Issue + 1, 0);
    released = s + 50;
    plan_release[released] = 1'b1;
    expect_event(EV_PLAY, released + 3 + Issue, play_data(8'hd1));
    expect_event(EV_MEAS, released + 4 + Issue, meas_data(1024, MEAS_PLAIN, 4, 1'b1));
    expect_stop(released + 10);
    end_test(released + 30);
  endtask

  // The DEPLETE flag is accepted and reaches the request as it is. The first run has the word that
  // the reserved-bit cases place at PC 2, and the second combines the flag with the LRU flag and
  // with mode reset.
  task automatic test_deplete();
    instr_t image[int];
    longint s;
    longint released;
    begin_test("measure_deplete");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(5, 8'h81);
    image[2] = raw_measure(bit_at(MEASURE_DEPLETE_BIT), 64);
    image[3] = op_play(16, 8'h82);
    image[4] = op_wait(30, 1'b1);
    load(image);
    begin_run(s, 32'd2);
    expect_event(EV_PLAY, s + 5 + Issue, play_data(8'h81));
    expect_event(EV_MEAS, s + 15 + Issue, meas_data(64, MEAS_PLAIN, 0, 1'b0, 1'b1));
    expect_event(EV_PLAY, s + 16 + Issue, play_data(8'h82));
    expect_stop(s + 30);
    end_test(s + 60);

    begin_test("measure_deplete_lru_reset");
    image.delete();
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(10, 4, MEAS_PLAIN, 1'b1, 1'b1);
    image[2] = op_measure(11, 4, MEAS_PLAIN, 1'b0, 1'b1);
    image[3] = op_measure(12, 4);
    image[4] = op_measure(20, 8, MEAS_RESET, 1'b0, 1'b1);
    image[5] = op_measure(3, 16, MEAS_RESET, 1'b1, 1'b1);
    image[6] = op_measure(4, 1024, MEAS_PLAIN, 1'b1);
    image[7] = op_wait(10, 1'b1);
    load(image);
    begin_run(s, 32'd22);
    for (longint c = s + 11; c <= s + 45; c++) begin
      plan_engine_busy[c] = 1'b1;
    end
    expect_event(EV_MEAS, s + 10 + Issue, meas_data(4, MEAS_PLAIN, 0, 1'b1, 1'b1));
    expect_event(EV_MEAS, s + 11 + Issue, meas_data(4, MEAS_PLAIN, 1, 1'b0, 1'b1));
    expect_event(EV_MEAS, s + 12 + Issue, meas_data(4, MEAS_PLAIN, 2));
    expect_event(EV_MEAS, s + 20 + Issue, meas_data(8, MEAS_RESET, 3, 1'b0, 1'b1));
    expect_level(LV_ARRIVE, s + 20 + Issue + 1, 0);
    released = s + 50;
    plan_release[released] = 1'b1;
    expect_event(EV_MEAS, released + 3 + Issue, meas_data(16, MEAS_RESET, 4, 1'b1, 1'b1));
    expect_level(LV_ARRIVE, released + 3 + Issue + 1, 0);
    plan_release[released+40] = 1'b1;
    expect_event(EV_MEAS, released + 44 + Issue, meas_data(1024, MEAS_PLAIN, 5, 1'b1));
    expect_stop(released + 50);
    end_test(released + 70);
  endtask

  task automatic test_timebase();
    longint c;
    begin_test("timebase_software");
    tb_cfg = '{source: SHOT_SOFTWARE, period: 32'd0, repetitions: 32'd0};
    c = cycle + 4;
    plan_tb_soft[c-2] = 1'b1;
    plan_tb_start[c] = 1'b1;
    plan_tb_soft[c+3] = 1'b1;
    plan_tb_soft[c+4] = 1'b1;
    plan_tb_soft[c+10] = 1'b1;
    plan_tb_stop[c+15] = 1'b1;
    plan_tb_soft[c+20] = 1'b1;
    expect_event(EV_TB_STROBE, c + 4, 0);
    expect_event(EV_TB_STROBE, c + 5, 1);
    expect_event(EV_TB_STROBE, c + 11, 2);
    expect_level(LV_TB_RUNNING, c + 1, 1);
    expect_level(LV_TB_RUNNING, c + 16, 0);
    expect_level(LV_TB_DONE, c + 16, 0);
    end_test(c + 30);

    begin_test("timebase_external");
    tb_cfg = '{source: SHOT_EXTERNAL, period: 32'd0, repetitions: 32'd2};
    c = cycle + 4;
    plan_tb_start[c] = 1'b1;
    for (longint t = c + 5; t <= c + 9; t++) begin
      plan_trig[t] = 1'b1;
    end
    plan_trig[c+12] = 1'b1;
    plan_trig[c+20] = 1'b1;
    expect_event(EV_TB_STROBE, c + 5 + TriggerLatency, 0);
    expect_event(EV_TB_STROBE, c + 12 + TriggerLatency, 1);
    expect_level(LV_TB_RUNNING, c + 12 + TriggerLatency, 1);
    expect_level(LV_TB_RUNNING, c + 12 + TriggerLatency + 1, 0);
    expect_level(LV_TB_DONE, c + 12 + TriggerLatency + 1, 1);
    expect_level(LV_TB_DONE, c + 28, 1);
    end_test(c + 30);

    begin_test("timebase_periodic");
    tb_cfg = '{source: SHOT_PERIODIC, period: 32'd5, repetitions: 32'd3};
    c = cycle + 4;
    plan_tb_start[c] = 1'b1;
    expect_event(EV_TB_STROBE, c + 1, 0);
    expect_event(EV_TB_STROBE, c + 6, 1);
    expect_event(EV_TB_STROBE, c + 11, 2);
    expect_level(LV_TB_DONE, c + 11, 0);
    expect_level(LV_TB_DONE, c + 12, 1);
    expect_level(LV_TB_RUNNING, c + 12, 0);
    end_test(c + 30);

    begin_test("timebase_periodic_stop");
    tb_cfg = '{source: SHOT_PERIODIC, period: 32'd2, repetitions: 32'd0};
    c = cycle + 4;
    plan_tb_start[c] = 1'b1;
    plan_tb_stop[c+6] = 1'b1;
    expect_event(EV_TB_STROBE, c + 1, 0);
    expect_event(EV_TB_STROBE, c + 3, 1);
    expect_event(EV_TB_STROBE, c + 5, 2);
    expect_level(LV_TB_DONE, c + 1, 0);
    expect_level(LV_TB_RUNNING, c + 6, 1);
    expect_level(LV_TB_RUNNING, c + 7, 0);
    expect_level(LV_TB_DONE, c + 7, 0);
    end_test(c + 30);

    // Counts past 16 bits: a long period, and more strobes than 2^16
    begin_test("timebase_long_period");
    tb_cfg = '{source: SHOT_PERIODIC, period: 32'd70000, repetitions: 32'd3};
    c = cycle + 4;
    plan_tb_start[c] = 1'b1;
    expect_event(EV_TB_STROBE, c + 1, 0);
    expect_event(EV_TB_STROBE, c + 70001, 1);
    expect_event(EV_TB_STROBE, c + 140001, 2);
    expect_level(LV_TB_RUNNING, c + 140001, 1);
    expect_level(LV_TB_DONE, c + 140002, 1);
    end_test(c + 140010);

    // A period whose low half is exactly 2^15
    begin_test("timebase_half_period");
    tb_cfg = '{source: SHOT_PERIODIC, period: 32'h8000, repetitions: 32'd2};
    c = cycle + 4;
    plan_tb_start[c] = 1'b1;
    expect_event(EV_TB_STROBE, c + 1, 0);
    expect_event(EV_TB_STROBE, c + 32769, 1);
    expect_level(LV_TB_RUNNING, c + 32769, 1);
    expect_level(LV_TB_DONE, c + 32770, 1);
    end_test(c + 32780);

    begin_test("timebase_many_shots");
    tb_cfg = '{source: SHOT_SOFTWARE, period: 32'd0, repetitions: 32'd65538};
    c = cycle + 4;
    plan_tb_start[c] = 1'b1;
    for (longint t = c + 1; t <= c + 65600; t++) begin
      plan_tb_soft[t] = 1'b1;
    end
    burst_first = c + 2;
    burst_last  = c + 65539;
    expect_level(LV_TB_RUNNING, c + 65539, 1);
    expect_level(LV_TB_RUNNING, c + 65540, 0);
    expect_level(LV_TB_DONE, c + 65540, 1);
    wait_cycle(c + 65610);
    if (burst_seen != 65538) begin
      fail($sformatf("burst gave %0d strobes", burst_seen));
    end
    end_test(c + 65610);

    // The lower half of the cycle count is moved to 8 below its carry, so the upper half steps
    // within the test. Every cycle the count must still follow the testbench's own. The timebase's
    // own check of a steady count is off across the jump.
    begin_test("timebase_carry");
    $assertoff(0, u_timebase);
    @(negedge clk);
    now_shift = longint'(24'hFF_FFF8) - longint'(tb_now);
    force u_timebase.now_low_q = 24'hFF_FFF8;
    #0.1 release u_timebase.now_low_q;
    repeat (2) @(negedge clk);
    $asserton(0, u_timebase);
    c = cycle + 20;
    wait_cycle(c);
    if (tb_now[47:24] != 24'd1 || tb_now[23:0] > 24'd64) begin
      fail($sformatf("timebase now %0h after the carry", tb_now));
    end
    end_test(c + 2);
  endtask

  // A host write while the lane waits for its strobe is refused and leaves the fetched word
  task automatic test_rewrite();
    instr_t image  [int];
    longint s;
    longint second;
    begin_test("write_refused_while_waiting");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'hd1);
    image[2] = op_wait(20, 1'b0);
    image[3] = op_play(10, 8'hd2);
    image[4] = op_wait(20, 1'b1);
    load(image);
    begin_run(s, 32'd13);
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'hd1));
    expect_event(EV_END, s + 20 + DrainGap + 1, 0);
    expect_level(LV_IDLE, s + 29, 0);
    expect_level(LV_HOST_ERROR, s + 31, 1);
    second = s + 50;
    plan_strobe[second] = 32'd14;
    expect_event(EV_START, second, 14);
    expect_event(EV_PLAY, second + 10 + Issue, play_data(8'hd2));
    expect_stop(second + 20);
    host_write(s + 30, 3, op_play(10, 8'hd3));
    end_test(second + 30);
    check_ram(image);
  endtask

  // A group halt from elsewhere drops what the lane holds, and strobes while stopped are ignored
  task automatic test_outside_halt();
    instr_t image[int];
    longint s;
    begin_test("outside_halt");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(5, 8'he1);
    image[2] = op_measure(8, 12);
    image[3] = op_play(15, 8'he2);
    image[4] = op_wait(30, 1'b1);
    load(image);
    plan_strobe[cycle+1] = 32'd99;
    begin_run(s, 32'd15);
    expect_event(EV_PLAY, s + 5 + Issue, play_data(8'he1));
    expect_event(EV_MEAS, s + 8 + Issue, meas_data(12, MEAS_PLAIN, 0));
    for (longint c = s + 8 + Issue; c <= s + 13; c++) begin
      plan_refuse[c] = 1'b1;
    end
    expect_event(EV_LATE, s + 8 + Issue + 1, 0);
    plan_halt[s+11] = 1'b1;
    expect_level(LV_HALTED, s + 11, 0);
    expect_level(LV_HALTED, s + 12, 1);
    expect_level(LV_PC, s + 12, 2);
    plan_restart[s+20] = 1'b1;
    expect_level(LV_HALTED, s + 21, 0);
    end_test(s + 40);
  endtask

  // The measure index counts measures in the shot and stops at 255. With the network in place,
  // the last result in the table carries index 255, and a branch that names 255 still misses.
  task automatic test_index();
    instr_t image[int];
    localparam int Loops = 258;
    longint s;
    longint t0;
    longint branch_at;
    int base;
    begin_test("index_saturates");
    use_network = 1'b1;
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(10, 4);
    image[2] = op_count(12, 2, Loops, 1);
    image[3] = op_advance(40, 0, 250);
    image[4] = op_advance(41, 0, 3);
    image[5] = op_branch(42, 0, 2, 4'b1111, 7);
    image[6] = op_wait(50, 1'b1);
    image[7] = op_wait(60, 1'b1);
    load(image);
    plan_flush[cycle+1] = 1'b1;
    begin_run(s, 32'h0000_0316);
    t0 = s;
    for (int k = 0; k < Loops; k++) begin
      expect_event(EV_MEAS, t0 + 10 + Issue, meas_data(4, MEAS_PLAIN, index_add(k, 0)));
      if (k < Loops - 1) begin
        t0 = t0 + 12 + RefetchGap - 10;
      end
    end
    base = index_add(index_add(0, 250), 3);
    branch_at = t0 + 42;
    expect_event(EV_CAPTURE, branch_at + Issue, capture_data(0, 32'h0000_0316, index_add(base, 2)));
    // Index 255 never matches, so the branch times out and falls through
    expect_event(EV_TIMEOUT, branch_at + FallGap, 0);
    expect_stop(t0 + 50);
    end_test(t0 + 60);
  endtask


  // ADVANCE moves the measure base of its source, saturating, and a branch names base + index.
  // The bases are cleared at the next shot start. Every answer is a miss here.
  task automatic test_advance();
    instr_t image[int];
    longint s;
    longint second;
    int base[16];
    shot_t number;
    begin_test("advance_bases");
    number = 32'h0001_2345;
    foreach (base[i]) begin
      base[i] = 0;
    end
    image[0]  = op_wait(0, 1'b0);
    image[1]  = op_advance(5, 5, 250);
    image[2]  = op_advance(4, 3, 5);
    image[3]  = op_advance(7, 3, 7);
    image[4]  = op_advance(8, 5, 10);
    image[5]  = op_branch(9, 5, 0, 4'b1111, 0);
    image[6]  = op_branch(12, 3, 4, 4'b1111, 0);
    image[7]  = op_branch(15, 6, 15, 4'b1111, 0);
    image[8]  = op_advance(18, 3, 240);
    image[9]  = op_branch(19, 3, 2, 4'b1111, 0);
    image[10] = op_branch(22, 3, 3, 4'b1111, 0);
    image[11] = op_wait(30, 1'b0);
    image[12] = op_branch(5, 3, 4, 4'b1111, 0);
    image[13] = op_wait(10, 1'b1);
    load(image);
    begin_run(s, number);
    base[5] = index_add(base[5], 250);
    // Timestamp 4 has passed when the ADVANCE before it acts, so this one is late
    expect_event(EV_LATE, s + 6 + Issue, 0);
    base[3] = index_add(base[3], 5);
    base[3] = index_add(base[3], 7);
    base[5] = index_add(base[5], 10);
    // A branch sees the ADVANCE of the cycle before it
    expect_event(EV_CAPTURE, s + 9 + Issue, capture_data(5, number, index_add(base[5], 0)));
    expect_event(EV_TIMEOUT, s + 9 + FallGap, 0);
    expect_event(EV_CAPTURE, s + 12 + Issue, capture_data(3, number, index_add(base[3], 4)));
    expect_event(EV_TIMEOUT, s + 12 + FallGap, 0);
    expect_event(EV_CAPTURE, s + 15 + Issue, capture_data(6, number, index_add(base[6], 15)));
    expect_event(EV_TIMEOUT, s + 15 + FallGap, 0);
    base[3] = index_add(base[3], 240);
    expect_event(EV_CAPTURE, s + 19 + Issue, capture_data(3, number, index_add(base[3], 2)));
    expect_event(EV_TIMEOUT, s + 19 + FallGap, 0);
    expect_event(EV_CAPTURE, s + 22 + Issue, capture_data(3, number, index_add(base[3], 3)));
    expect_event(EV_TIMEOUT, s + 22 + FallGap, 0);
    expect_event(EV_END, s + 30 + DrainGap + 1, 0);
    second = s + 50;
    number = number + 1;
    plan_strobe[second] = number;
    expect_event(EV_START, second, number);
    foreach (base[i]) begin
      base[i] = 0;
    end
    expect_event(EV_CAPTURE, second + 5 + Issue, capture_data(3, number, index_add(base[3], 4)));
    expect_event(EV_TIMEOUT, second + 5 + FallGap, 0);
    expect_stop(second + 10);
    end_test(second + 20);
  endtask

  // A loop that measures its own qubit and branches on that measure in every pass, through the
  // feedback network. The taken path advances the base, so pass k names index k. The result of
  // pass late_pass (if any) enters the network late_by cycles after its deadline would allow.
  task automatic loop_run(string name, int passes, int late_pass, shot_t number);
    instr_t image[int];
    longint s;
    longint t0;
    longint branch_at;
    longint accept_at;
    longint arrival[int];
    int entry_index;
    int request;
    int base;
    bit hit;
    begin_test(name);
    use_network = 1'b1;
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(10, 4);
    image[2] = op_branch(40, 0, 0, 4'b0010, 4);
    image[3] = op_wait(50, 1'b1);
    image[4] = op_advance(36, 0, 1);
    image[5] = op_play(37, 8'h5a);
    image[6] = op_count(39, 0, passes, 1);
    image[7] = op_wait(60, 1'b1);
    load(image);
    plan_flush[cycle+1] = 1'b1;
    begin_run(s, number);
    t0   = s;
    base = 0;
    for (int k = 0; k < passes; k++) begin
      expect_event(EV_MEAS, t0 + 10 + Issue, meas_data(4, MEAS_PLAIN, k));
      accept_at = t0 + 10 + Issue;
      branch_at = t0 + 40;
      if (k == late_pass) begin
        // Enters so that it arrives one cycle after the branch's deadline
        result_delay[k] = branch_at + 1 - NetworkDepth - accept_at;
      end
      arrival[k] = result_delay.exists(k) ? result_delay[k] : ResultDelay;
      arrival[k] += accept_at + NetworkDepth;
      // The capture sees the latest result that arrived by the deadline
      entry_index = -1;
      for (int m = 0; m <= k; m++) begin
        if (arrival[m] <= branch_at) begin
          entry_index = m;
        end
      end
      request = index_add(base, 0);
      hit = entry_index >= 0 && entry_index == request && request != IndexNone;
      expect_event(EV_CAPTURE, branch_at + Issue, capture_data(0, number, request));
      if (!hit) begin
        // Every result reads excited, so only a miss falls through, to the WAIT that stops
        expect_event(EV_TIMEOUT, branch_at + FallGap, 0);
        expect_stop(t0 + 50);
        t0 = t0 + 50;
        break;
      end
      base = index_add(base, 1);
      expect_event(EV_PLAY, branch_at + RefetchGap + 1 + Issue, play_data(8'h5a));
      if (k < passes - 1) begin
        t0 = branch_at + RefetchGap + 3 + RefetchGap - 10;
      end else begin
        expect_stop(branch_at + RefetchGap - 36 + 60);
        t0 = branch_at + RefetchGap - 36 + 60;
      end
    end
    end_test(t0 + 40);
  endtask

  task automatic test_loops();
    loop_run("advance_loop_hits", 6, -1, 32'h0000_0a01);
    loop_run("advance_loop_late_result", 6, 1, 32'h0000_0a02);
  endtask

  // The table keeps whole shot numbers, so a result of shot 0x105 does not answer a branch of
  // shot 0x205 on the same index
  task automatic test_shot_wrap();
    instr_t image[int];
    longint s;
    longint second;
    shot_t first_shot;
    shot_t second_shot;
    bit hit;
    begin_test("shot_wrap_misses");
    use_network = 1'b1;
    first_shot = 32'h0000_0105;
    second_shot = 32'h0000_0205;
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(10, 4);
    image[2] = op_wait(50, 1'b0);
    image[3] = op_branch(10, 0, 0, 4'b1111, 5);
    image[4] = op_wait(20, 1'b1);
    image[5] = op_wait(30, 1'b1);
    load(image);
    plan_flush[cycle+1] = 1'b1;
    begin_run(s, first_shot);
    expect_event(EV_MEAS, s + 10 + Issue, meas_data(4, MEAS_PLAIN, 0));
    expect_event(EV_END, s + 50 + DrainGap + 1, 0);
    second = s + 70;
    plan_strobe[second] = second_shot;
    expect_event(EV_START, second, second_shot);
    expect_event(EV_CAPTURE, second + 10 + Issue, capture_data(0, second_shot, 0));
    hit = first_shot == second_shot;
    if (!hit) begin
      expect_event(EV_TIMEOUT, second + 10 + FallGap, 0);
      expect_stop(second + 20);
    end
    end_test(second + 40);
  endtask

  // Two lanes of one group take the same strobe. A second strobe comes while both hold the
  // first, so both lose it and both mark the shot of the held strobe late. Both stay on it.
  task automatic test_group_strobe();
    instr_t image[int];
    instr_t peer_image[int];
    longint run_at;
    longint s;
    longint held_at;
    longint take_at;
    longint peer_take_at;
    longint next_at;
    begin_test("group_double_strobe");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'h71);
    image[2] = op_wait(30, 1'b0);
    image[3] = op_play(40, 8'h72);
    image[4] = op_wait(60, 1'b0);
    image[5] = op_play(5, 8'h73);
    image[6] = op_wait(10, 1'b1);
    peer_image[0] = op_wait(0, 1'b0);
    peer_image[1] = op_play(10, 8'h81);
    peer_image[2] = op_wait(40, 1'b0);
    peer_image[3] = op_play(40, 8'h82);
    peer_image[4] = op_wait(60, 1'b0);
    peer_image[5] = op_play(5, 8'h83);
    peer_image[6] = op_wait(10, 1'b1);
    load(image);
    load(peer_image, 1'b1);
    run_at = cycle + 2;
    plan_run[run_at] = 1'b1;
    plan_peer_run[run_at] = 1'b1;
    expect_event(EV_END, run_at + RunGap + DrainGap + 1, 0);
    expect_event(EV_PEER_END, run_at + RunGap + DrainGap + 1, 0);
    s = run_at + RunGap + DrainGap + 6;
    plan_strobe[s] = 32'd40;
    expect_event(EV_START, s, 40);
    expect_event(EV_PEER_START, s, 40);
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h71));
    expect_event(EV_PEER_PLAY, s + 10 + Issue, play_data(8'h81));
    held_at = s + 15;
    plan_strobe[held_at] = 32'd41;
    plan_strobe[s+17] = 32'd42;
    // Each takes the held strobe at its own WAIT and marks that shot late
    expect_event(EV_END, s + 30 + DrainGap + 1, 0);
    take_at = s + 30 + DrainGap + 2;
    expect_event(EV_START, take_at, 41);
    expect_event(EV_LATE, take_at + 1, 0);
    expect_event(EV_PEER_END, s + 40 + DrainGap + 1, 0);
    peer_take_at = s + 40 + DrainGap + 2;
    expect_event(EV_PEER_START, peer_take_at, 41);
    expect_event(EV_PEER_LATE, peer_take_at + 1, 0);
    // T0 of both is the held strobe's cycle, so they play together
    expect_event(EV_PLAY, held_at + 40 + Issue, play_data(8'h72));
    expect_event(EV_PEER_PLAY, held_at + 40 + Issue, play_data(8'h82));
    expect_event(EV_END, held_at + 60 + DrainGap + 1, 0);
    expect_event(EV_PEER_END, held_at + 60 + DrainGap + 1, 0);
    next_at = held_at + 60 + DrainGap + 10;
    plan_strobe[next_at] = 32'd43;
    expect_event(EV_START, next_at, 43);
    expect_event(EV_PEER_START, next_at, 43);
    expect_event(EV_PLAY, next_at + 5 + Issue, play_data(8'h73));
    expect_event(EV_PEER_PLAY, next_at + 5 + Issue, play_data(8'h83));
    expect_stop(next_at + 10);
    expect_event(EV_PEER_END, next_at + 10 + DrainGap + 1, 0);
    expect_level(LV_PEER_RUNNING, next_at + 10 + DrainGap + 2, 0);
    end_test(next_at + 30);
  endtask

  // While the peer holds a strobe, a waiting lane loses a new one and marks its next shot. The
  // peer loses it too, before it takes its held strobe, so that mark lands on the held shot.
  task automatic test_group_strobe_waiting();
    instr_t image[int];
    instr_t peer_image[int];
    longint run_at;
    longint s;
    longint peer_take_at;
    begin_test("group_strobe_lost_while_waiting");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(5, 8'h91);
    image[2] = op_wait(10, 1'b0);
    image[3] = op_play(5, 8'h92);
    image[4] = op_wait(10, 1'b0);
    image[5] = op_play(5, 8'h93);
    image[6] = op_wait(10, 1'b1);
    peer_image[0] = op_wait(0, 1'b0);
    peer_image[1] = op_play(5, 8'ha1);
    peer_image[2] = op_wait(40, 1'b0);
    peer_image[3] = op_play(5, 8'ha2);
    peer_image[4] = op_wait(40, 1'b0);
    peer_image[5] = op_play(5, 8'ha3);
    peer_image[6] = op_wait(10, 1'b1);
    load(image);
    load(peer_image, 1'b1);
    run_at = cycle + 2;
    plan_run[run_at] = 1'b1;
    plan_peer_run[run_at] = 1'b1;
    expect_event(EV_END, run_at + RunGap + DrainGap + 1, 0);
    expect_event(EV_PEER_END, run_at + RunGap + DrainGap + 1, 0);
    s = run_at + RunGap + DrainGap + 6;
    plan_strobe[s] = 32'd50;
    expect_event(EV_START, s, 50);
    expect_event(EV_PEER_START, s, 50);
    expect_event(EV_PLAY, s + 5 + Issue, play_data(8'h91));
    expect_event(EV_PEER_PLAY, s + 5 + Issue, play_data(8'ha1));
    expect_event(EV_END, s + 10 + DrainGap + 1, 0);
    // Strobe 51: the waiting lane takes it, the running peer holds it
    plan_strobe[s+20] = 32'd51;
    expect_event(EV_START, s + 20, 51);
    expect_event(EV_PLAY, s + 25 + Issue, play_data(8'h92));
    expect_event(EV_END, s + 30 + DrainGap + 1, 0);
    // Strobe 52 comes while the peer holds 51, so it is lost to both
    plan_strobe[s+36] = 32'd52;
    expect_event(EV_PEER_END, s + 40 + DrainGap + 1, 0);
    peer_take_at = s + 40 + DrainGap + 2;
    expect_event(EV_PEER_START, peer_take_at, 51);
    expect_event(EV_PEER_LATE, peer_take_at + 1, 0);
    // The peer's T0 is s + 20, so timestamp 5 has passed and its play is late
    expect_event(EV_PEER_PLAY, peer_take_at + StrobeGap + Issue, play_data(8'ha2));
    expect_event(EV_PEER_LATE, peer_take_at + StrobeGap + Issue, 0);
    expect_event(EV_PEER_END, s + 20 + 40 + DrainGap + 1, 0);
    // Strobe 53 finds both waiting, and the lane marks it for the strobe it lost
    plan_strobe[s+70] = 32'd53;
    expect_event(EV_START, s + 70, 53);
    expect_event(EV_LATE, s + 71, 0);
    expect_event(EV_PEER_START, s + 70, 53);
    expect_event(EV_PLAY, s + 75 + Issue, play_data(8'h93));
    expect_event(EV_PEER_PLAY, s + 75 + Issue, play_data(8'ha3));
    expect_stop(s + 80);
    expect_event(EV_PEER_END, s + 80 + DrainGap + 1, 0);
    expect_level(LV_PEER_RUNNING, s + 80 + DrainGap + 2, 0);
    end_test(s + 100);
  endtask

  // FEEDFORWARD requests name the table, the shot and base(s) + i of every source, with the bases
  // as a BRANCH in the same cycle would see them. The table form of ADVANCE steps the bases of its
  // table's mask as the mask is in the act cycle. Lookups, plays and a late lookup in
  // consecutive cycles each give their own request.
  task automatic test_feedforward();
    instr_t image[int];
    longint s;
    longint second;
    int base[MAX_QUBITS];
    shot_t number;
    logic [FF_TABLES-1:0][MAX_QUBITS-1:0] masks;
    begin_test("feedforward_requests");
    number = 32'hc0ff_ee01;
    foreach (base[q]) begin
      base[q] = 0;
    end
    image[0]  = op_wait(0, 1'b0);
    image[1]  = op_advance(5, 3, 7);
    image[2]  = op_advance(6, 9, 250);
    image[3]  = op_advance(7, 15, 248);
    image[4]  = op_feedforward(8, 2, 5);
    image[5]  = op_feedforward(9, 0, 15);
    image[6]  = op_advance(10, 4, 239);
    image[7]  = op_advance_table(12, 1, 6);
    image[8]  = op_feedforward(13, 3, 15);
    image[9]  = op_branch(14, 2, 1, 4'b1111, 0);
    image[10] = op_play(20, 8'h44);
    image[11] = op_feedforward(21, 1, 2);
    image[12] = op_play(22, 8'h45, 1'b1);
    image[13] = op_feedforward(23, 0, 0);
    image[14] = op_play(30, 8'h46);
    image[15] = op_feedforward(25, 2, 3);
    image[16] = op_wait(40, 1'b0);
    image[17] = op_feedforward(5, 2, 1);
    image[18] = op_wait(10, 1'b1);
    load(image);
    begin_run(s, number);
    expect_level(LV_ENTRY_CLEAR, s, 1);
    expect_level(LV_ENTRY_CLEAR, s + 1, 0);

    base[3]  = index_add(base[3], 7);
    base[9]  = index_add(base[9], 250);
    base[15] = index_add(base[15], 248);
    expect_lookup(s + 8 + Issue, lookup_data(2, number, base, 5));
    expect_lookup(s + 9 + Issue, lookup_data(0, number, base, 15));
    base[4] = index_add(base[4], 239);

    // Only the mask of the act cycle counts
    masks = '0;
    masks[0] = 16'h0001;
    masks[1] = 16'h0020;
    masks[2] = 16'hffff;
    plan_mask[s+11] = masks;
    masks[1] = 16'h8206;
    plan_mask[s+12] = masks;
    foreach (base[q]) begin
      if (masks[1][q]) base[q] = index_add(base[q], 6);
    end
    masks[1] = 16'h0040;
    plan_mask[s+13] = masks;
    expect_lookup(s + 13 + Issue, lookup_data(3, number, base, 15));
    expect_event(EV_CAPTURE, s + 14 + Issue, capture_data(2, number, index_add(base[2], 1)));
    expect_event(EV_TIMEOUT, s + 14 + FallGap, 0);

    expect_event(EV_PLAY, s + 20 + Issue, play_data(8'h44));
    expect_lookup(s + 21 + Issue, lookup_data(1, number, base, 2));
    expect_event(EV_PLAY, s + 22 + Issue, play_data(8'h45, 1'b1));
    expect_lookup(s + 23 + Issue, lookup_data(0, number, base, 0));
    expect_event(EV_PLAY, s + 30 + Issue, play_data(8'h46));
    expect_lookup(s + 31 + Issue, lookup_data(2, number, base, 3));
    expect_event(EV_LATE, s + 31 + Issue, 0);
    expect_event(EV_END, s + 40 + DrainGap + 1, 0);
    expect_level(LV_ENTRY_CLEAR, s + 40 + DrainGap + 1, 0);

    // The next shot starts with its own number and every base at 0
    second = s + 50;
    number = number + 1;
    plan_strobe[second] = number;
    expect_event(EV_START, second, longint'(number));
    expect_level(LV_ENTRY_CLEAR, second, 1);
    foreach (base[q]) begin
      base[q] = 0;
    end
    expect_lookup(second + 5 + Issue, lookup_data(2, number, base, 1));
    expect_stop(second + 10);
    expect_level(LV_ENTRY_CLEAR, second + 10 + DrainGap + 1, 1);
    expect_level(LV_ENTRY_CLEAR, second + 10 + DrainGap + 2, 0);
    end_test(second + 30);
    plan_mask.delete();
    ff_mask = '0;
  endtask

  // A halt in the act cycle drops the lookup, and one in the cycle after leaves it to the
  // feedforward block's flush
  task automatic feedforward_halt_run(string name, longint halt_offset);
    instr_t image[int];
    longint s;
    int base[MAX_QUBITS];
    begin_test(name);
    foreach (base[q]) begin
      base[q] = 0;
    end
    image[0] = op_wait(0, 1'b0);
    image[1] = op_feedforward(10, 1, 4);
    image[2] = op_play(11, 8'h47);
    image[3] = op_wait(20, 1'b1);
    load(image);
    begin_run(s, 32'd77);
    plan_halt[s+10+halt_offset] = 1'b1;
    if (halt_offset > 0) begin
      expect_lookup(s + 10 + Issue, lookup_data(1, 32'd77, base, 4));
    end
    expect_level(LV_HALTED, s + 10 + halt_offset, 0);
    expect_level(LV_HALTED, s + 11 + halt_offset, 1);
    plan_restart[s+30] = 1'b1;
    expect_level(LV_HALTED, s + 31, 0);
    end_test(s + 50);
  endtask

  task automatic test_feedforward_halt();
    feedforward_halt_run("feedforward_halt_in_act", 0);
    feedforward_halt_run("feedforward_halt_after_act", 1);
  endtask

  // With the lane on its drive channel, a WAIT drains until the last play's fault report, which is
  // PLAY_LATENCY + 1 after the play acts
  function automatic longint drain_end(longint wait_at, longint play_at);
    return max2(wait_at + DrainGap, play_at + ChannelBusy + 1) + 1;
  endfunction

  task automatic test_play_drain();
    instr_t image  [int];
    longint s;
    longint second;
    begin_test("play_drain");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'h51);
    image[2] = op_wait(11, 1'b0);
    image[3] = op_play(3, 8'h52);
    image[4] = op_wait(4, 1'b1);
    load(image);
    begin_run(s, 32'd88);
    use_channel_busy = 1'b1;
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h51));
    expect_event(EV_END, drain_end(s + 11, s + 10), 0);
    second = s + 40;
    plan_strobe[second] = 32'd89;
    expect_event(EV_START, second, 89);
    expect_event(EV_PLAY, second + 3 + Issue, play_data(8'h52));
    expect_event(EV_END, drain_end(second + 4, second + 3), 0);
    expect_level(LV_RUNNING, drain_end(second + 4, second + 3), 1);
    expect_level(LV_ENTRY_CLEAR, drain_end(second + 4, second + 3), 1);
    expect_level(LV_RUNNING, drain_end(second + 4, second + 3) + 1, 0);
    end_test(second + 40);
  endtask

  // A shelved measure plays the qubit's shelve pulse, as the lane sees it in the act cycle, from
  // the drive slot of that cycle with phase reset 0, and hands the measure on with the flag. The
  // flag combines with LRU, DEPLETE and mode reset, and a measure without it plays nothing.
  task automatic test_shelve();
    instr_t image[int];
    longint s;
    longint released;
    begin_test("measure_shelve");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(10, 16, MEAS_PLAIN, 1'b0, 1'b0, 1'b1);
    image[2] = op_play(11, 8'h71, 1'b1);
    image[3] = op_measure(12, 8, MEAS_PLAIN, 1'b1, 1'b1, 1'b1);
    image[4] = op_measure(13, 4);
    image[5] = op_measure(20, 8, MEAS_RESET, 1'b1, 1'b0, 1'b1);
    image[6] = op_measure(3, 64, MEAS_PLAIN, 1'b0, 1'b0, 1'b1);
    image[7] = op_wait(10, 1'b1);
    load(image);
    begin_run(s, 32'd23);
    plan_shelve_pulse[s] = 8'hA7;
    for (longint c = s + 21; c <= s + 45; c++) begin
      plan_engine_busy[c] = 1'b1;
    end
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'hA7));
    expect_event(EV_MEAS, s + 10 + Issue, meas_data(16, MEAS_PLAIN, 0, 1'b0, 1'b0, 1'b1));
    expect_event(EV_PLAY, s + 11 + Issue, play_data(8'h71, 1'b1));
    expect_event(EV_PLAY, s + 12 + Issue, play_data(8'hA7));
    expect_event(EV_MEAS, s + 12 + Issue, meas_data(8, MEAS_PLAIN, 1, 1'b1, 1'b1, 1'b1));
    expect_event(EV_MEAS, s + 13 + Issue, meas_data(4, MEAS_PLAIN, 2));
    expect_event(EV_PLAY, s + 20 + Issue, play_data(8'hA7));
    expect_event(EV_MEAS, s + 20 + Issue, meas_data(8, MEAS_RESET, 3, 1'b1, 1'b0, 1'b1));
    expect_level(LV_ARRIVE, s + 20 + Issue + 1, 0);
    // The pulse is read at the act, so a new active value shows from the next shelve on
    released = s + 50;
    plan_shelve_pulse[released] = 8'h3C;
    plan_release[released] = 1'b1;
    expect_event(EV_PLAY, released + 3 + Issue, play_data(8'h3C));
    expect_event(EV_MEAS, released + 3 + Issue, meas_data(64, MEAS_PLAIN, 4, 1'b0, 1'b0, 1'b1));
    expect_stop(released + 10);
    end_test(released + 30);

    // The late rule of a plain measure holds unchanged. The first request is refused in its first
    // two cycles and is late, and it plays no shelve. The second measure acts when the first is
    // taken, late, and is taken at once, so its shelve goes out from that act.
    begin_test("measure_shelve_late");
    image.delete();
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(30, 16, MEAS_PLAIN, 1'b0, 1'b0, 1'b1);
    image[2] = op_play(31, 8'h35);
    image[3] = op_measure(32, 8, MEAS_PLAIN, 1'b0, 1'b0, 1'b1);
    image[4] = op_wait(50, 1'b1);
    load(image);
    begin_run(s, 32'd24);
    plan_shelve_pulse[s] = 8'h5B;
    plan_refuse[s+30+Issue] = 1'b1;
    plan_refuse[s+31+Issue] = 1'b1;
    expect_event(EV_MEAS, s + 30 + Issue, meas_data(16, MEAS_PLAIN, 0, 1'b0, 1'b0, 1'b1));
    expect_event(EV_LATE, s + 30 + Issue + 1, 0);
    expect_event(EV_PLAY, s + 31 + Issue, play_data(8'h35));
    expect_event(EV_PLAY, s + 33 + Issue, play_data(8'h5B));
    expect_event(EV_MEAS, s + 33 + Issue, meas_data(8, MEAS_PLAIN, 1, 1'b0, 1'b0, 1'b1));
    expect_event(EV_LATE, s + 33 + Issue, 0);
    expect_stop(s + 50);
    end_test(s + 60);

    // The shelve keeps the drive channel busy like a play, so the shot drains after its fault
    // report
    begin_test("measure_shelve_drain");
    image.delete();
    image[0] = op_wait(0, 1'b0);
    image[1] = op_measure(10, 4, MEAS_PLAIN, 1'b0, 1'b0, 1'b1);
    image[2] = op_wait(11, 1'b1);
    load(image);
    begin_run(s, 32'd25);
    use_channel_busy = 1'b1;
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'h5B));
    expect_event(EV_MEAS, s + 10 + Issue, meas_data(4, MEAS_PLAIN, 0, 1'b0, 1'b0, 1'b1));
    expect_event(EV_END, drain_end(s + 11, s + 10), 0);
    expect_level(LV_RUNNING, drain_end(s + 11, s + 10), 1);
    expect_level(LV_RUNNING, drain_end(s + 11, s + 10) + 1, 0);
    end_test(s + 40);
  endtask

  // A strobe in the cycle a held one is taken is lost, because the held flag is still up
  task automatic test_take_cycle_strobe();
    instr_t image[int];
    longint s;
    longint held_at;
    longint take_at;
    longint next_at;
    begin_test("strobe_in_take_cycle");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(10, 8'hb1);
    image[2] = op_wait(20, 1'b0);
    image[3] = op_play(30, 8'hb2);
    image[4] = op_wait(40, 1'b0);
    image[5] = op_play(10, 8'hb3);
    image[6] = op_wait(20, 1'b1);
    load(image);
    begin_run(s, 32'd60);
    held_at = s + 12;
    plan_strobe[held_at] = 32'd61;
    expect_event(EV_PLAY, s + 10 + Issue, play_data(8'hb1));
    expect_event(EV_END, s + 20 + DrainGap + 1, 0);
    take_at = s + 20 + DrainGap + 2;
    plan_strobe[take_at] = 32'd62;
    expect_event(EV_START, take_at, 61);
    expect_event(EV_PLAY, held_at + 30 + Issue, play_data(8'hb2));
    expect_event(EV_END, held_at + 40 + DrainGap + 1, 0);
    next_at = held_at + 40 + DrainGap + 10;
    plan_strobe[next_at] = 32'd63;
    expect_event(EV_START, next_at, 63);
    expect_event(EV_LATE, next_at + 1, 0);
    expect_event(EV_PLAY, next_at + 10 + Issue, play_data(8'hb3));
    expect_stop(next_at + 20);
    end_test(next_at + 30);
  endtask

  // Host requests meet run_i, the strobe cycle and the two cycles after it. Each is refused, the
  // RAM keeps its words and the shot fetches and plays them as written.
  task automatic test_host_refused();
    instr_t image  [int];
    longint run_at;
    longint s;
    begin_test("host_refused");
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(3, 8'hc1);
    image[2] = op_play(4, 8'hc2);
    image[3] = op_wait(10, 1'b1);
    load(image);
    run_at = cycle + 3;
    plan_run[run_at] = 1'b1;
    expect_event(EV_END, run_at + RunGap + DrainGap + 1, 0);
    s = run_at + RunGap + DrainGap + 6;
    plan_strobe[s] = 32'd70;
    expect_event(EV_START, s, 70);
    expect_event(EV_PLAY, s + 3 + Issue, play_data(8'hc1));
    expect_event(EV_PLAY, s + 4 + Issue, play_data(8'hc2));
    expect_stop(s + 10);
    expect_level(LV_HOST_ERROR, run_at + 1, 1);
    expect_level(LV_HOST_ERROR, s + 1, 1);
    expect_level(LV_HOST_ERROR, s + 2, 1);
    expect_level(LV_HOST_ERROR, s + 3, 1);
    expect_level(LV_HOST_ERROR, s + 4, 0);
    host_write(run_at, 1, op_play(3, 8'hee));
    host_write(s, 2, op_play(4, 8'hef));
    host_read(s + 1, 1);
    host_write(s + 2, 1, op_play(3, 8'hed));
    end_test(s + 20);
    check_ram(image);
  endtask

  // No register preloads the cycle count, so this test deposits it. At a falling edge, with
  // both lanes stopped and idle, the testbench's count and the timebase's two counter halves
  // jump to the same value, and from there both count on as usual. The jump also ends any shift
  // that an earlier test put between the two counts. The jump is the one place
  // where now_i does not step by one, which a stopped lane does not use. The design's own checks
  // that the count steps by one are switched off over the two edges that see the jump.
  task automatic jump_time(longint to);
    @(negedge clk);
    if (running || !idle || peer_running) fail("lanes not stopped and idle at a time jump");
    $assertoff;
    cycle_jump += to - cycle;
    cycle = to;
    now_shift = 0;
    {u_timebase.now_high_q, u_timebase.now_low_q} = time_t'(to);
    repeat (2) @(negedge clk);
    $asserton;
  endtask

  // Carries of the 48-bit cycle count into bits 24, 32 and 40, and its wrap past 2^48 - 1. The
  // timebase's count is compared with the testbench's own in every cycle, a periodic run sends
  // its strobes across each carry, and at each carry but the wrap a lane's strobe comes 20
  // cycles before it and a COUNT loop plays on both sides of it.
  task automatic test_time_carries();
    instr_t image[int];
    longint carries[4] = '{
        longint'(1) << 24,
        longint'(1) << 32,
        longint'(1) << 40,
        longint'(1) << 48
    };
    longint s;
    longint t0;
    longint c;
    image[0] = op_wait(0, 1'b0);
    image[1] = op_play(19, 8'h61);
    image[2] = op_play(20, 8'h62);
    image[3] = op_play(21, 8'h63);
    image[4] = op_count(24, 0, 3, 1);
    image[5] = op_wait(40, 1'b1);
    load(image);
    foreach (carries[k]) begin
      begin_test($sformatf("time_carry_%0d", k < 3 ? 24 + 8 * k : 48));
      jump_time(carries[k] - 37);

      // Periodic strobes, four before the carry and four after it
      tb_cfg = '{source: SHOT_PERIODIC, period: 32'd7, repetitions: 32'd8};
      c = carries[k] - 25;
      plan_tb_start[c] = 1'b1;
      for (int n = 0; n < 8; n++) expect_event(EV_TB_STROBE, c + 1 + 7 * n, n);
      expect_level(LV_TB_DONE, c + 1 + 7 * 7 + 1, 1);

      // Lane plays at the carry minus 1, the carry and the carry plus 1, three times over
      if (k < 3) begin
        begin_run(s, shot_t'(k));
        if (s + 20 != carries[k])
          fail($sformatf("strobe in %0d, not 20 cycles before the carry", s));
        for (int pass = 0; pass < 3; pass++) begin
          t0 = s + 11 * pass;
          expect_event(EV_PLAY, t0 + 19 + Issue, play_data(8'h61));
          expect_event(EV_PLAY, t0 + 20 + Issue, play_data(8'h62));
          expect_event(EV_PLAY, t0 + 21 + Issue, play_data(8'h63));
        end
        expect_stop(s + 22 + 40);
      end
      end_test(c + 100);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    test_timebase();
    test_straight_line();
    test_loop();
    test_late();
    test_held_strobe();
    test_held_strobe_expired();
    test_lost_strobe();
    test_branches();
    test_illegal();
    test_drain();
    test_stop();
    test_barrier();
    test_lru();
    test_deplete();
    test_shelve();
    test_rewrite();
    test_outside_halt();
    test_index();
    test_advance();
    test_loops();
    test_shot_wrap();
    test_group_strobe();
    test_group_strobe_waiting();
    test_take_cycle_strobe();
    test_host_refused();
    test_feedforward();
    test_feedforward_halt();
    test_play_drain();
    test_time_carries();
    $display("lane_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || errors != 0) begin
      $fatal(1, "lane_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
