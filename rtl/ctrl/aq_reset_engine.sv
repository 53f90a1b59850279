// Reset engine of one qubit: measurement control, conditional reset and the qubit's records.
//
// Every window of the qubit, from the lane or from a herald, is issued here and kept in an in-flight
// list with the cycle its result is due, so each result is checked against its tag and its exact cycle.
// A conditional reset decides on its result in two register stages and triggers the pi or identity pulse
// at a fixed latency, then optionally heralds and retries. The engine keeps the shot's cause accumulator
// and builds every record of its qubit.

`include "aq_assert.svh"

module aq_reset_engine
  import aq_pkg::*;
#(
    parameter int unsigned QUBIT = 0
) (
    input  logic           clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  time_t          now_i,
    // verilator lint_off UNUSEDSIGNAL // the engine reads only the reset fields of the configuration
    input  qubit_cfg_t     cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // lane
    input  logic           meas_valid_i,
    input  meas_req_t      meas_i,
    output logic           meas_ready_o,
    output logic           busy_o,
    input  logic           shot_start_i,
    input  shot_t          shot_i,
    input  logic           shot_end_i,
    input  cause_t         lane_cause_i,
    // window requests to adc_if
    output logic           win_req_o,
    output window_req_t    win_req_data_o,
    input  logic           window_busy_i,
    // own results from the feedback network
    input  logic           own_valid_i,
    input  result_t        own_result_i,
    // conditional trigger to drive_if and its fault report
    output logic           trig_valid_o,
    output drive_req_t     trig_o,
    input  logic           drive_fault_i,
    // group
    output logic           arrive_o,
    input  logic           release_i,
    input  logic           halt_i,
    input  logic           restart_i,
    // records, counters and sticky status
    output logic           record_valid_o,
    output record_desc_t   record_o,
    output counter_event_t counter_o,
    output cause_t         cause_event_o
);

  // A window issued in cycle c has its first word at c + StampDelay and its result due at
  // c + length + DueOffset + 1. The list keeps the due cycle minus one, so the due flag is registered.
  localparam int unsigned StampDelay = ENGINE_REQ_DEPTH + WINDOW_LEAD;
  localparam int unsigned DueOffset = ENGINE_REQ_DEPTH + WINDOW_LEAD + RESULT_LATENCY - 2;
  localparam int unsigned DueWidth = 12;

  // A herald window is issued HeraldOffset + pulse_slot + settle cycles after the result it follows
  localparam int HeraldOffset =
      int'(FEEDBACK_LATENCY) - int'(RESULT_LATENCY) - int'(ENGINE_REQ_DEPTH) - int'(WINDOW_LEAD) + 1;
  localparam int unsigned HeraldDelayWidth = SLOT_WIDTH + 2;

  // The reset record waits for the drive fault report of its last trigger
  localparam int unsigned ArriveDelay = ENGINE_LATENCY;
  localparam int unsigned RecordDelay = ENGINE_DEPTH + DRIVE_DEPTH + 2;
  localparam int unsigned TimerWidth = $clog2(RecordDelay + 1);

  localparam int unsigned PointerWidth = (MEAS_INFLIGHT > 1) ? $clog2(MEAS_INFLIGHT) : 1;
  localparam int unsigned CountWidth = $clog2(MEAS_INFLIGHT + 1);

  `AQ_STATIC_ASSERT(g_stamp_delay, StampDelay >= 2 && StampDelay < MIN_WINDOW + RESULT_LATENCY)
  `AQ_STATIC_ASSERT(g_due_range, MAX_WINDOW + DueOffset + 2 < 2 ** DueWidth)
  `AQ_STATIC_ASSERT(g_herald_offset, HeraldOffset >= 0)
  `AQ_STATIC_ASSERT(g_arrive_delay, ArriveDelay >= 1 && ArriveDelay < RecordDelay)
  `AQ_STATIC_ASSERT(g_engine_depth, ENGINE_DEPTH == 2)

  typedef enum logic [1:0] {
    WINDOW_PLAIN  = 2'd0,
    WINDOW_RESET  = 2'd1,
    WINDOW_HERALD = 2'd2
  } window_kind_e;

  typedef struct packed {
    window_kind_e        kind;
    meas_tag_t           tag;
    logic [DueWidth-1:0] due;
  } inflight_t;

  // Control state
  logic        halted_q;
  logic        halt_now;
  logic        clear;
  logic        meas_ready_q;
  window_len_t hold_q;
  logic        due_q;

  assign halt_now = halt_i && !halted_q;
  assign clear = halt_i || restart_i;

  // Herald delay, precomputed from the configuration. A delay of 0 would issue the herald window in
  // the cycle of the decision, straight from the result compare, so we take it as 1 to keep that path
  // registered. A pulse slot of 0 cycles has no use anyway.
  // The slot and settle times come from the register block, which lies far from the engines of the
  // full-size build, so we copy them before the sum. The delay then follows a change of the
  // configuration two cycles later, long before the first result of a shot can ask for a herald.
  logic [      SLOT_WIDTH-1:0] pulse_slot_q;
  logic [      SLOT_WIDTH-1:0] settle_q;
  logic [HeraldDelayWidth-1:0] herald_delay;
  logic                        herald_short;
  logic [HeraldDelayWidth-1:0] herald_wait_load_q;
  logic                        herald_next_cycle_q;

  assign herald_delay = HeraldDelayWidth'(HeraldOffset)
      + HeraldDelayWidth'(pulse_slot_q) + HeraldDelayWidth'(settle_q);
  assign herald_short = herald_delay <= HeraldDelayWidth'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_slot_q        <= '0;
      settle_q            <= '0;
      herald_wait_load_q  <= '0;
      herald_next_cycle_q <= 1'b1;
    end else begin
      pulse_slot_q        <= cfg_i.pulse_slot;
      settle_q            <= cfg_i.settle;
      herald_wait_load_q  <= herald_short ? '0 : herald_delay - HeraldDelayWidth'(2);
      herald_next_cycle_q <= herald_short;
    end
  end

  // Window issue, from an accepted measure or from a herald
  logic         accept;
  logic         herald_issue;
  logic         issue;
  window_kind_e issue_kind;
  meas_tag_t    issue_tag;
  window_len_t  issue_length;
  meas_tag_t    reset_tag_q;

  assign accept = meas_valid_i && meas_ready_q;
  assign issue  = accept || herald_issue;

  always_comb begin
    if (herald_issue) begin
      issue_kind = WINDOW_HERALD;
      issue_tag = reset_tag_q;
      issue_tag.herald = 1'b1;
      issue_length = cfg_i.herald_length;
    end else begin
      issue_kind = (meas_i.mode == MEAS_RESET) ? WINDOW_RESET : WINDOW_PLAIN;
      issue_tag.herald = 1'b0;
      issue_tag.shot = shot_i[SHOT_TAG_WIDTH-1:0];
      issue_tag.index = meas_i.index;
      issue_length = meas_i.length;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_req_o <= 1'b0;
    end else begin
      win_req_o <= issue && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      win_req_data_o.length <= issue_length;
      win_req_data_o.tag <= issue_tag;
    end
  end

  // In-flight list
  inflight_t [MEAS_INFLIGHT-1:0] list_q;
  inflight_t                     head;
  inflight_t                     issue_entry;
  logic      [ PointerWidth-1:0] write_pointer_q;
  logic      [ PointerWidth-1:0] read_pointer_q;
  logic      [   CountWidth-1:0] count_q;
  logic      [   CountWidth-1:0] count_next;
  logic                          push;
  logic                          pop;

  assign head = list_q[read_pointer_q];
  assign push = issue && !clear;
  assign pop = due_q;

  assign issue_entry.kind = issue_kind;
  assign issue_entry.tag = issue_tag;
  assign issue_entry.due = now_i[DueWidth-1:0] + DueWidth'(issue_length) + DueWidth'(DueOffset);

  function automatic logic [PointerWidth-1:0] next_pointer(logic [PointerWidth-1:0] pointer);
    return (32'(pointer) == MEAS_INFLIGHT - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign count_next = clear ? '0 : count_q + CountWidth'(push) - CountWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      count_q <= count_next;
      if (clear) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
      end else begin
        if (push) write_pointer_q <= next_pointer(write_pointer_q);
        if (pop) read_pointer_q <= next_pointer(read_pointer_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      list_q[write_pointer_q] <= issue_entry;
    end
  end

  // The timestamp is the cycle count in the port cycle of the window's first word, so we write now_i
  // into the entry StampDelay cycles after the push instead of adding an offset to a 48-bit count.
  time_t [MEAS_INFLIGHT-1:0]                   stamp_list_q;
  time_t                                       head_timestamp;
  logic  [   StampDelay-1:0]                   stamp_valid_q;
  logic  [   StampDelay-1:0][PointerWidth-1:0] stamp_pointer_q;

  assign head_timestamp = stamp_list_q[read_pointer_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_valid_q <= '0;
    end else if (clear) begin
      stamp_valid_q <= '0;
    end else begin
      stamp_valid_q <= {stamp_valid_q[StampDelay-2:0], push};
    end
  end

  always_ff @(posedge clk_i) begin
    stamp_pointer_q <= {stamp_pointer_q[StampDelay-2:0], write_pointer_q};
    if (stamp_valid_q[StampDelay-1]) begin
      stamp_list_q[stamp_pointer_q[StampDelay-1]] <= now_i;
    end
  end

  // Results are due in order, so only the head is compared. The head is copied in the cycle before
  // its result, which keeps the list read off the decision path.
  logic         due_next;
  window_kind_e due_kind_q;
  meas_tag_t    due_tag_q;
  time_t        due_timestamp_q;

  assign due_next = count_q != '0 && !pop && !clear && head.due == now_i[DueWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
    end else begin
      due_q <= due_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (due_next) begin
      due_kind_q <= head.kind;
      due_tag_q <= head.tag;
      due_timestamp_q <= head_timestamp;
    end
  end

  // Result check
  logic result_match;
  logic result_ok;
  logic result_missing;
  logic result_adc;
  logic result_bad_state;
  logic result_usable;
  logic result_excited;
  qstate_e result_state;

  assign result_match = own_valid_i && own_result_i.tag == due_tag_q;
  assign result_ok = pop && result_match;
  assign result_missing = pop && !result_match;
  assign result_adc = result_ok && own_result_i.adc_fault;
  assign result_bad_state = result_ok
      && (own_result_i.state == STATE_LEAKAGE || own_result_i.state == STATE_AMBIGUOUS);
  assign result_usable = result_ok && !result_adc && !result_bad_state;
  assign result_excited = own_result_i.state == STATE_EXCITED;
  assign result_state = result_ok ? own_result_i.state : STATE_GROUND;

  logic plain_done;
  logic first_done;
  logic herald_done;

  assign plain_done  = pop && due_kind_q == WINDOW_PLAIN;
  assign first_done  = pop && due_kind_q == WINDOW_RESET;
  assign herald_done = pop && due_kind_q == WINDOW_HERALD;

  // Causes found in this cycle. A shot error (adc, timeout, drive or late) ends the retries of a
  // reset in progress. State does not, because a result of the reset that reads leakage gives up by
  // itself, and exhausted comes from the decision.
  cause_t errors;
  cause_t events;
  logic   exhausted;
  logic   shot_error_now;

  // A result due in the halt cycle is abandoned along with its causes
  always_comb begin
    errors = '0;
    if (!halted_q) begin
      errors.late = lane_cause_i.late;
      errors.timeout = lane_cause_i.timeout || (result_missing && !clear);
      errors.drive = drive_fault_i;
      errors.state = lane_cause_i.state || (result_bad_state && !clear);
      errors.adc = lane_cause_i.adc || (result_adc && !clear);
    end
  end

  assign shot_error_now = errors.adc || errors.timeout || errors.drive || errors.late;

  always_comb begin
    events = errors;
    events.exhausted = exhausted && !clear && !halted_q;
  end

  // Conditional reset decision
  logic                     reset_active_q;
  logic                     error_q;
  logic [ATTEMPT_WIDTH-1:0] attempts_q;
  logic                     error_seen;
  logic                     rounds_left;
  logic                     herald_pass;
  logic                     fire;
  logic                     schedule_herald;
  logic                     finish;
  logic                     give_up;

  assign error_seen = error_q || shot_error_now;
  assign rounds_left = attempts_q <= ATTEMPT_WIDTH'(cfg_i.retry_limit);
  assign herald_pass = result_usable && own_result_i.state == STATE_GROUND;
  assign exhausted = herald_done && result_usable && result_excited && !rounds_left && !error_seen;

  always_comb begin
    fire = 1'b0;
    finish = 1'b0;
    give_up = 1'b0;
    if (first_done) begin
      fire = result_usable && !error_seen;
      finish = !(fire && cfg_i.herald_enable);
      give_up = !fire;
    end else if (herald_done) begin
      fire = result_usable && result_excited && rounds_left && !error_seen;
      finish = !fire;
      give_up = !(herald_pass && !error_seen);
    end
  end

  assign schedule_herald = fire && cfg_i.herald_enable;

  // Trigger stages: decision, then pulse select
  logic fire_q;
  logic fire_excited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q <= 1'b0;
      trig_valid_o <= 1'b0;
    end else begin
      fire_q <= fire && !clear;
      trig_valid_o <= fire_q && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      fire_excited_q <= result_excited;
    end
    if (fire_q) begin
      trig_o.pulse <= fire_excited_q ? cfg_i.pi_pulse : cfg_i.identity_pulse;
      trig_o.phase_reset <= 1'b0;
    end
  end

  // Herald window timing, the issue strobe comes from a register
  logic                        herald_pending_q;
  logic [HeraldDelayWidth-1:0] herald_wait_q;
  logic                        herald_issue_q;

  assign herald_issue = herald_issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      herald_pending_q <= 1'b0;
      herald_wait_q <= '0;
      herald_issue_q <= 1'b0;
    end else if (clear) begin
      herald_pending_q <= 1'b0;
      herald_wait_q <= '0;
      herald_issue_q <= 1'b0;
    end else if (schedule_herald) begin
      herald_pending_q <= !herald_next_cycle_q;
      herald_wait_q <= herald_wait_load_q;
      herald_issue_q <= herald_next_cycle_q;
    end else begin
      herald_issue_q <= herald_pending_q && herald_wait_q == '0;
      if (herald_pending_q) begin
        herald_pending_q <= herald_wait_q != '0;
        herald_wait_q <= herald_wait_q - 1'b1;
      end
    end
  end

  // Finish timer: arrival after ArriveDelay, reset record after RecordDelay
  logic [TimerWidth-1:0] finish_timer_q;
  logic                  record_reset;

  assign record_reset = finish_timer_q == TimerWidth'(1) && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_timer_q <= '0;
    end else if (clear) begin
      finish_timer_q <= '0;
    end else if (finish) begin
      finish_timer_q <= TimerWidth'(RecordDelay - 1);
    end else if (finish_timer_q != '0) begin
      finish_timer_q <= finish_timer_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_o <= 1'b0;
    end else if (clear) begin
      arrive_o <= 1'b0;
    end else if (finish_timer_q == TimerWidth'(RecordDelay - ArriveDelay + 1)) begin
      arrive_o <= 1'b1;
    end else if (release_i) begin
      arrive_o <= 1'b0;
    end
  end

  // Reset context
  logic    start_reset;
  time_t   reset_timestamp_q;
  qstate_e first_state_q;
  iq_t     first_i_q;
  iq_t     first_q_q;
  qstate_e herald_state_q;
  logic    heralded_q;
  logic    leakage_seen_q;
  logic    gave_up_q;

  assign start_reset = accept && meas_i.mode == MEAS_RESET && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_active_q <= 1'b0;
      error_q <= 1'b0;
      attempts_q <= '0;
      herald_state_q <= STATE_GROUND;
      heralded_q <= 1'b0;
      leakage_seen_q <= 1'b0;
      gave_up_q <= 1'b0;
    end else if (clear) begin
      reset_active_q <= 1'b0;
      error_q <= 1'b0;
    end else if (start_reset) begin
      reset_active_q <= 1'b1;
      error_q <= shot_error_now;
      attempts_q <= '0;
      herald_state_q <= STATE_GROUND;
      heralded_q <= 1'b0;
      leakage_seen_q <= 1'b0;
      gave_up_q <= 1'b0;
    end else begin
      if (record_reset) reset_active_q <= 1'b0;
      if (reset_active_q && shot_error_now) error_q <= 1'b1;
      if (fire) attempts_q <= attempts_q + 1'b1;
      if (herald_issue) heralded_q <= 1'b1;
      if ((first_done || herald_done) && result_bad_state) leakage_seen_q <= 1'b1;
      if (herald_done && result_ok) herald_state_q <= own_result_i.state;
      if (finish) gave_up_q <= give_up;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_reset) begin
      reset_tag_q <= issue_tag;
    end
    if (first_done) begin
      reset_timestamp_q <= due_timestamp_q;
      first_state_q <= result_state;
      first_i_q <= result_ok ? own_result_i.i : '0;
      first_q_q <= result_ok ? own_result_i.q : '0;
    end
  end

  // Cause accumulator. It is also cleared at the end of a shot, after the shot error record has taken
  // what was left, because a run starts the lane without a shot start.
  cause_t accumulated_q;
  cause_t reported_q;
  cause_t causes_now;
  cause_t unreported;

  // Exhausted is found at a herald result, and no record can appear in that cycle, so it goes into
  // the accumulator without passing through the record select
  assign causes_now = accumulated_q | errors;
  assign unreported = causes_now & ~reported_q;

  logic         record_valid_d;
  record_desc_t record_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      accumulated_q <= '0;
      reported_q <= '0;
    end else if (clear) begin
      halted_q <= halt_i;
      accumulated_q <= '0;
      reported_q <= '0;
    end else if (shot_start_i && !halted_q) begin
      accumulated_q <= events;
      reported_q <= '0;
    end else if (shot_end_i && !halted_q) begin
      accumulated_q <= '0;
      reported_q <= '0;
    end else begin
      accumulated_q <= causes_now | events;
      if (record_valid_d) reported_q <= reported_q | record_d.causes;
    end
  end

  // Record select, at most one per cycle
  logic shot_error_record;

  assign shot_error_record = shot_end_i && !halted_q && unreported != '0;

  always_comb begin
    record_valid_d = 1'b0;
    record_d = '0;
    record_d.qubit = qubit_id_t'(QUBIT);
    record_d.shot = shot_i;
    record_d.state = STATE_GROUND;
    record_d.herald_state = STATE_GROUND;
    if (halt_now) begin
      record_valid_d = 1'b1;
      record_d.kind = REC_HALT;
      record_d.timestamp = now_i;
      record_d.causes = unreported;
      record_d.causes.halt = 1'b1;
      record_d.discard = 1'b1;
    end else if (restart_i) begin
      record_valid_d = 1'b0;
    end else if (record_reset) begin
      record_valid_d = 1'b1;
      record_d.kind = REC_RESET;
      record_d.timestamp = reset_timestamp_q;
      record_d.state = first_state_q;
      record_d.i = first_i_q;
      record_d.q = first_q_q;
      record_d.herald_state = herald_state_q;
      record_d.attempts = attempts_q;
      record_d.leakage_seen = leakage_seen_q;
      record_d.heralded = heralded_q;
      record_d.causes = causes_now;
      record_d.discard = gave_up_q || causes_now != '0;
    end else if (plain_done) begin
      record_valid_d = 1'b1;
      record_d.kind = REC_MEASURE;
      record_d.timestamp = due_timestamp_q;
      record_d.state = result_state;
      record_d.i = result_ok ? own_result_i.i : '0;
      record_d.q = result_ok ? own_result_i.q : '0;
      record_d.causes = causes_now;
      record_d.discard = causes_now != '0;
    end else if (shot_error_record) begin
      record_valid_d = 1'b1;
      record_d.kind = REC_SHOT_ERROR;
      record_d.timestamp = now_i;
      record_d.causes = unreported;
      record_d.discard = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_o <= 1'b0;
    end else begin
      record_valid_o <= record_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_valid_d) begin
      record_o <= record_d;
    end
  end

  // Counter events and sticky causes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_o <= '0;
      cause_event_o <= '0;
    end else begin
      counter_o.attempt <= fire_q && !clear;
      counter_o.herald_fail <= herald_done && !herald_pass && !clear;
      counter_o.leakage <= result_bad_state && !clear;
      counter_o.discard <= record_valid_d && record_d.discard;
      cause_event_o <= events;
      cause_event_o.halt <= halt_now;
    end
  end

  // Ready and busy
  logic reset_active_next;
  logic halted_next;

  assign reset_active_next = !clear && (start_reset || (reset_active_q && !record_reset));
  assign halted_next = halt_i || (halted_q && !restart_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      meas_ready_q <= 1'b0;
    end else begin
      if (clear) begin
        hold_q <= '0;
      end else if (issue) begin
        hold_q <= issue_length - 1'b1;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      meas_ready_q <= !halted_next && !reset_active_next && !issue && hold_q <= window_len_t'(1)
          && 32'(count_next) < MEAS_INFLIGHT;
    end
  end

  assign meas_ready_o = meas_ready_q;
  assign busy_o = count_q != '0 || reset_active_q;

  // Assertions
  localparam cause_t LaneCauses = '{
      late: 1'b1,
      timeout: 1'b1,
      adc: 1'b1,
      state: 1'b1,
      default: 1'b0
  };

  function automatic logic length_ok(window_len_t length);
    return length >= window_len_t'(MIN_WINDOW) && length <= window_len_t'(MAX_WINDOW);
  endfunction

  `AQ_ASSERT_KNOWN(a_ready_known, meas_ready_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_win_req_known, win_req_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_trig_known, trig_valid_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_record_known, record_valid_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_meas_valid_known, meas_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_own_valid_known, own_valid_i, clk_i, rst_ni)

  `AQ_ASSERT(a_meas_payload_known, meas_valid_i |-> !$isunknown(meas_i), clk_i, rst_ni)
  `AQ_ASSERT(a_meas_length, accept |-> length_ok(meas_i.length), clk_i, rst_ni)
  `AQ_ASSERT(a_herald_length, herald_issue |-> length_ok(cfg_i.herald_length), clk_i, rst_ni)
  `AQ_ASSERT(a_issue_single, !(accept && herald_issue), clk_i, rst_ni)
  `AQ_ASSERT(a_window_spacing, issue |-> hold_q <= window_len_t'(1), clk_i, rst_ni)
  `AQ_ASSERT(a_list_room, push |-> 32'(count_q) < MEAS_INFLIGHT || pop, clk_i, rst_ni)
  `AQ_ASSERT(a_result_expected, own_valid_i && !halted_q && !clear |-> result_ok, clk_i, rst_ni)
  `AQ_ASSERT(a_window_busy_owned, window_busy_i && !halted_q |-> count_q != '0, clk_i, rst_ni)
  `AQ_ASSERT(a_trigger_latency, trig_valid_o |-> $past(pop, ENGINE_DEPTH), clk_i, rst_ni)
  `AQ_ASSERT(a_record_sources_exclusive, $onehot0({record_reset, plain_done, shot_error_record}),
             clk_i, rst_ni)
  `AQ_ASSERT(a_shot_start_idle, shot_start_i |-> !busy_o, clk_i, rst_ni)
  `AQ_ASSERT(a_shot_end_idle, shot_end_i |-> !busy_o, clk_i, rst_ni)
  `AQ_ASSERT(a_lane_cause_bits, (lane_cause_i & ~LaneCauses) == '0, clk_i, rst_ni)
  `AQ_ASSERT(a_arrive_held, arrive_o && !release_i && !clear |=> arrive_o, clk_i, rst_ni)
  `AQ_ASSERT(a_reset_alone, reset_active_q |-> !accept, clk_i, rst_ni)
  `AQ_ASSERT(a_halted_quiet, halted_q |-> !win_req_o && !trig_valid_o && count_q == '0, clk_i,
             rst_ni)

  // Completion bound. A reset's member arrives ENGINE_LATENCY after the last result it used, and its
  // herald windows end R apart, so the arrival is exactly rounds x R + 21 cycles after E0 with at
  // most limit + 1 rounds. R is taken from the configuration here, apart from the herald timers.
`ifdef AQ_ASSERTIONS_ON
  localparam int unsigned BoundWidth = 24;

  typedef logic [BoundWidth-1:0] bound_t;

  bound_t                   since_first_q;
  logic   [ATTEMPT_WIDTH:0] heralds_done_q;
  logic                     arrive_q;
  bound_t                   round_length;
  bound_t                   arrival_expected;

  assign round_length = bound_t'(FEEDBACK_LATENCY) + bound_t'(cfg_i.herald_length)
      + ((32'(cfg_i.pulse_slot) + 32'(cfg_i.settle) == 0) ? bound_t'(1)
          : bound_t'(cfg_i.pulse_slot) + bound_t'(cfg_i.settle));
  assign arrival_expected = bound_t'(heralds_done_q) * round_length
      + bound_t'(RESULT_LATENCY + ENGINE_LATENCY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_first_q <= '0;
      heralds_done_q <= '0;
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= arrive_o;
      if (first_done) begin
        since_first_q <= bound_t'(RESULT_LATENCY + 1);
      end else if (since_first_q != '1) begin
        since_first_q <= since_first_q + 1'b1;
      end
      if (start_reset) begin
        heralds_done_q <= '0;
      end else if (herald_done) begin
        heralds_done_q <= heralds_done_q + 1'b1;
      end
    end
  end

  `AQ_ASSERT(a_arrival_time, arrive_o && !arrive_q |-> since_first_q == arrival_expected, clk_i,
             rst_ni)
  `AQ_ASSERT(a_rounds_bound,
             arrive_o && !arrive_q |-> 32'(heralds_done_q) <= 32'(cfg_i.retry_limit) + 1, clk_i,
             rst_ni)
`endif

  `AQ_COVER(c_trigger_pi, trig_valid_o && fire_excited_q, clk_i, rst_ni)
  `AQ_COVER(c_trigger_identity, trig_valid_o && !fire_excited_q, clk_i, rst_ni)
  `AQ_COVER(c_retry, herald_done && fire, clk_i, rst_ni)
  `AQ_COVER(c_give_up, finish && give_up, clk_i, rst_ni)
  `AQ_ASSERT(a_exhausted_no_record, events.exhausted |-> !record_valid_d, clk_i, rst_ni)
  `AQ_COVER(c_exhausted, events.exhausted, clk_i, rst_ni)
  `AQ_COVER(c_shot_error, shot_error_record, clk_i, rst_ni)
  `AQ_COVER(c_back_to_back, accept && $past(accept, MIN_WINDOW), clk_i, rst_ni)

endmodule
