// Reset engine of one qubit: measurement control, conditional reset and LRU pulses.
//
// Every window of the qubit, from the lane or from a herald, is issued here and kept in the
// in-flight list, so each result is checked against its tag and its exact cycle. A conditional
// reset decides on its result in two register stages and triggers a pulse at a fixed latency, then
// optionally heralds and retries. A plain measure with the LRU flag gets a trigger at the same
// latency from a slot path beside the reset. A shelved window is requested the qubit's shelve lead
// later, and a shelved herald gets its shelve from the engine where its window would have opened.
// The causes and records of the qubit are built in aq_engine_records.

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
    output logic           win_deplete_o,
    input  logic           window_busy_i,
    // own results from the feedback network
    input  logic           own_valid_i,
    // verilator lint_off UNUSEDSIGNAL // the window length and the physical class serve the tracker
    input  result_t        own_result_i,
    // verilator lint_on UNUSEDSIGNAL
    // triggers to drive_if and its reports
    output logic           trig_valid_o,
    output drive_req_t     trig_o,
    output logic           trig_cancel_o,
    input  logic           drive_fault_i,
    input  logic           drive_played_i,
    // depletion trigger reports from readout_if
    input  logic           readout_fault_i,
    // group
    output logic           arrive_o,
    input  logic           release_i,
    input  logic           halt_i,
    input  logic           restart_i,
    // records, counters and sticky status
    output logic           record_valid_o,
    output record_desc_t   record_o,
    output counter_event_t counter_o,
    output cause_t         cause_event_o,
    // decoder port
    output cause_t           causes_o,
    output decoder_pending_t dec_lane_o,
    output decoder_pending_t dec_herald_o
);

  // A herald window is issued HeraldOffset + pulse_slot + settle cycles after the result it follows
  localparam int HeraldOffset =
      int'(FEEDBACK_LATENCY) - int'(RESULT_LATENCY) - int'(ENGINE_REQ_DEPTH) - int'(WINDOW_LEAD) + 1;
  localparam int unsigned HeraldDelayWidth = SLOT_WIDTH + 2;

  // The reset record waits for the drive fault report of its last trigger
  localparam int unsigned ArriveDelay = ENGINE_LATENCY;
  localparam int unsigned RecordDelay = ENGINE_DEPTH + DRIVE_DEPTH + 2;
  localparam int unsigned TimerWidth = $clog2(RecordDelay + 1);

  // The drive channel reports on a trigger ReportDelay cycles after the request
  localparam int unsigned ReportDelay = DRIVE_DEPTH + 1;

  `AQ_STATIC_ASSERT(g_herald_offset, HeraldOffset >= 0)
  `AQ_STATIC_ASSERT(g_arrive_delay, ArriveDelay >= 1 && ArriveDelay < RecordDelay)
  `AQ_STATIC_ASSERT(g_engine_depth, ENGINE_DEPTH == 2)
  `AQ_STATIC_ASSERT(g_report_delay, ReportDelay >= 2)

  typedef enum logic [2:0] {
    PULSE_IDENTITY   = 3'd0,
    PULSE_PI         = 3'd1,
    PULSE_LRU        = 3'd2,
    PULSE_SHELVED_PI = 3'd3,
    PULSE_SHELVE     = 3'd4
  } pulse_kind_e;

  // Control state
  logic        halted_q;
  logic        halt_now;
  logic        clear;
  logic        meas_ready_q;
  window_len_t hold_q;

  assign halt_now = halt_i && !halted_q;
  assign clear = halt_i || restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (clear) begin
      halted_q <= halt_i;
    end
  end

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

  // Window issue, from an accepted measure, a shelved one after its lead, or a herald
  logic           accept;
  logic           accept_shelved;
  logic           herald_issue;
  logic           deferred_issue;
  logic           issue;
  logic           push;
  engine_window_t request_window;
  engine_window_t issue_window;
  window_len_t    issue_length;
  trace_tag_t     request_trace;
  trace_tag_t     issue_trace;
  meas_tag_t      reset_tag_q;
  logic           reset_deplete_q;
  engine_window_t deferred_window_q;
  window_len_t    deferred_length_q;
  logic           deferred_deplete_q;
  trace_tag_t     deferred_trace_q;

  assign accept = meas_valid_i && meas_ready_q;
  assign accept_shelved = accept && meas_i.shelve;
  assign issue = (accept && !meas_i.shelve) || deferred_issue || herald_issue;
  assign push = issue && !clear;

  always_comb begin
    request_window.kind = (meas_i.mode == MEAS_RESET) ? WINDOW_RESET : WINDOW_PLAIN;
    request_window.lru = meas_i.lru;
    request_window.tag.shelved = meas_i.shelve;
    request_window.tag.herald = 1'b0;
    request_window.tag.shot = shot_i[SHOT_TAG_WIDTH-1:0];
    request_window.tag.index = meas_i.index;
  end

  // A plain measure and the first window of a reset carry the capture flags, a herald never does
  assign request_trace = '{capture: meas_i.capture, bin: meas_i.bin};

  always_comb begin
    if (herald_issue) begin
      issue_window.kind = WINDOW_HERALD;
      issue_window.lru = 1'b0;
      issue_window.tag = reset_tag_q;
      issue_window.tag.herald = 1'b1;
      issue_length = cfg_i.herald_length;
      issue_trace = '0;
    end else if (deferred_issue) begin
      issue_window = deferred_window_q;
      issue_length = deferred_length_q;
      issue_trace = deferred_trace_q;
    end else begin
      issue_window = request_window;
      issue_length = meas_i.length;
      issue_trace = request_trace;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_req_o <= 1'b0;
    end else begin
      win_req_o <= push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      win_req_data_o.trace <= issue_trace;
      win_req_data_o.length <= issue_length;
      win_req_data_o.tag <= issue_window.tag;
      win_deplete_o <= herald_issue ? reset_deplete_q : meas_i.deplete;
      if (deferred_issue) begin
        win_deplete_o <= deferred_deplete_q;
      end
    end
    if (accept_shelved) begin
      deferred_window_q <= request_window;
      deferred_length_q <= meas_i.length;
      deferred_deplete_q <= meas_i.deplete;
      deferred_trace_q <= request_trace;
    end
  end

  // Shelve lead. A shelved window is requested D cycles after the cycle in which it would have been
  // requested without the flag, both for an accepted measure and for a herald. The two never wait at
  // once, because no measure is accepted while a reset runs or while a deferred window waits. The
  // counter loads the lead while it is idle, which keeps the acceptance off its load path. Each kind
  // of issue gets a strobe register of its own, because the strobes select the window, its length
  // and its due cycle.
  logic                         lead_start;
  logic                         lead_herald;
  logic                         lead_herald_next;
  logic                         lead_issue_next;
  logic                         lead_pending_q;
  logic                         lead_herald_q;
  logic [SHELVE_LEAD_WIDTH-1:0] lead_wait_q;
  logic                         lead_issue_q;
  logic                         deferred_issue_q;
  logic                         lead_herald_issue_q;
  logic                         deferred_pending;

  assign lead_start = accept_shelved || lead_herald;

  always_comb begin
    if (lead_start) begin
      lead_herald_next = lead_herald;
      lead_issue_next = cfg_i.shelve_lead <= SHELVE_LEAD_WIDTH'(1);
    end else begin
      lead_herald_next = lead_herald_q;
      lead_issue_next = lead_pending_q && !lead_issue_q && lead_wait_q == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_pending_q <= 1'b0;
      lead_herald_q <= 1'b0;
      lead_wait_q <= '0;
      lead_issue_q <= 1'b0;
      deferred_issue_q <= 1'b0;
      lead_herald_issue_q <= 1'b0;
    end else if (clear) begin
      lead_pending_q <= 1'b0;
      lead_herald_q <= 1'b0;
      lead_wait_q <= '0;
      lead_issue_q <= 1'b0;
      deferred_issue_q <= 1'b0;
      lead_herald_issue_q <= 1'b0;
    end else begin
      lead_herald_q <= lead_herald_next;
      lead_issue_q <= lead_issue_next;
      deferred_issue_q <= lead_issue_next && !lead_herald_next;
      lead_herald_issue_q <= lead_issue_next && lead_herald_next;
      if (lead_start) begin
        lead_pending_q <= 1'b1;
      end else if (lead_issue_q) begin
        lead_pending_q <= 1'b0;
      end
      if (!lead_pending_q) begin
        lead_wait_q <= cfg_i.shelve_lead - SHELVE_LEAD_WIDTH'(2);
      end else if (!lead_issue_q) begin
        lead_wait_q <= lead_wait_q - 1'b1;
      end
    end
  end

  assign deferred_issue = deferred_issue_q;
  assign deferred_pending = lead_pending_q && !lead_herald_q;

  // In-flight list
  logic           pop;
  engine_window_t due_window;
  time_t          due_timestamp;
  logic           list_empty;
  logic           list_room;
  logic           oldest_valid;
  // verilator lint_off UNUSEDSIGNAL // the decoder port takes no LRU flag
  engine_window_t oldest_window;
  // verilator lint_on UNUSEDSIGNAL

  aq_engine_inflight u_inflight (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .clear_i        (clear),
      .push_i         (push),
      .push_window_i  (issue_window),
      .push_length_i  (issue_length),
      .pop_o          (pop),
      .due_window_o   (due_window),
      .due_timestamp_o(due_timestamp),
      .oldest_valid_o (oldest_valid),
      .oldest_window_o(oldest_window),
      .empty_o        (list_empty),
      .room_o         (list_room)
  );

  // Result check
  logic    result_match;
  logic    result_ok;
  logic    result_missing;
  logic    result_adc;
  logic    result_leakage;
  logic    result_bad_state;
  logic    result_usable;
  logic    result_excited;
  qstate_e result_state;

  assign result_match = own_valid_i && own_result_i.tag == due_window.tag;
  assign result_ok = pop && result_match;
  assign result_missing = pop && !result_match;
  assign result_adc = result_ok && own_result_i.adc_fault;
  assign result_leakage = result_ok && own_result_i.state == STATE_LEAKAGE;
  assign result_bad_state = result_ok
      && (own_result_i.state == STATE_LEAKAGE || own_result_i.state == STATE_AMBIGUOUS);
  assign result_usable = result_ok && !result_adc && !result_bad_state;
  assign result_excited = own_result_i.state == STATE_EXCITED;
  assign result_state = result_ok ? own_result_i.state : STATE_GROUND;

  logic plain_done;
  logic first_done;
  logic herald_done;

  assign plain_done  = pop && due_window.kind == WINDOW_PLAIN;
  assign first_done  = pop && due_window.kind == WINDOW_RESET;
  assign herald_done = pop && due_window.kind == WINDOW_HERALD;

  // Causes found in this cycle. A shot error (adc, timeout, channel or late) ends the retries of a
  // reset in progress. State does not, because a result of the reset that reads leakage or
  // ambiguous decides by itself, and exhausted comes from the decision.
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
      errors.channel = drive_fault_i || readout_fault_i;
      errors.state = lane_cause_i.state || (result_bad_state && !clear);
      errors.adc = lane_cause_i.adc || (result_adc && !clear);
    end
  end

  assign shot_error_now = errors.adc || errors.timeout || errors.channel || errors.late;

  always_comb begin
    events = errors;
    events.exhausted = exhausted && !clear && !halted_q;
  end

  // Conditional reset decision. With the LRU flag a leakage result is usable and asks for the lru
  // pulse, as excited asks for the pi pulse.
  logic                            reset_active_q;
  logic                            reset_lru_q;
  logic                            error_q;
  logic        [ATTEMPT_WIDTH-1:0] attempts_q;
  logic                            error_seen;
  logic                            rounds_left;
  logic                            reset_usable;
  logic                            needs_pulse;
  logic                            herald_pass;
  logic                            fire;
  pulse_kind_e                     fire_pulse;
  logic                            schedule_herald;
  logic                            finish;
  logic                            give_up;

  assign error_seen = error_q || shot_error_now;
  assign rounds_left = attempts_q <= ATTEMPT_WIDTH'(cfg_i.retry_limit);
  assign reset_usable = result_usable || (reset_lru_q && result_leakage && !result_adc);
  assign needs_pulse = result_excited || (reset_lru_q && result_leakage);
  assign herald_pass = result_usable && own_result_i.state == STATE_GROUND;
  assign exhausted = herald_done && reset_usable && needs_pulse && !rounds_left && !error_seen;

  always_comb begin
    fire = 1'b0;
    finish = 1'b0;
    give_up = 1'b0;
    if (first_done) begin
      fire = reset_usable && !error_seen;
      finish = !(fire && cfg_i.herald_enable);
      give_up = !fire;
    end else if (herald_done) begin
      fire = reset_usable && needs_pulse && rounds_left && !error_seen;
      finish = !fire;
      give_up = !(herald_pass && !error_seen);
    end
  end

  always_comb begin
    if (result_leakage) begin
      fire_pulse = PULSE_LRU;
    end else if (result_excited) begin
      fire_pulse = due_window.tag.shelved ? PULSE_SHELVED_PI : PULSE_PI;
    end else begin
      fire_pulse = PULSE_IDENTITY;
    end
  end

  assign schedule_herald = fire && cfg_i.herald_enable;

  // Plain LRU slot: every plain measure with the flag triggers, the lru pulse on a leakage result
  // on time and the identity pulse otherwise
  logic        slot_fire;
  pulse_kind_e slot_pulse;

  assign slot_fire  = plain_done && due_window.lru;
  assign slot_pulse = result_leakage ? PULSE_LRU : PULSE_IDENTITY;

  // Herald window timing. The point strobe comes from a register in the cycle where the herald
  // window is requested without shelving. A shelved reset sends its shelve three cycles after the
  // point, so it is on the port where the window would have opened, and requests the window after
  // the lead.
  logic                        herald_pending_q;
  logic [HeraldDelayWidth-1:0] herald_wait_q;
  logic                        herald_point_next;
  logic                        herald_point_q;
  logic                        herald_plain_issue_q;
  logic [                 1:0] shelve_point_q;
  logic                        shelve_due;

  assign herald_point_next = schedule_herald ? herald_next_cycle_q
      : herald_pending_q && herald_wait_q == '0;
  assign herald_issue = herald_plain_issue_q || lead_herald_issue_q;
  assign lead_herald = herald_point_q && reset_tag_q.shelved;
  assign shelve_due = shelve_point_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      herald_pending_q <= 1'b0;
      herald_wait_q <= '0;
      herald_point_q <= 1'b0;
      herald_plain_issue_q <= 1'b0;
      shelve_point_q <= '0;
    end else if (clear) begin
      herald_pending_q <= 1'b0;
      herald_wait_q <= '0;
      herald_point_q <= 1'b0;
      herald_plain_issue_q <= 1'b0;
      shelve_point_q <= '0;
    end else begin
      shelve_point_q <= {shelve_point_q[0], lead_herald};
      herald_point_q <= herald_point_next;
      herald_plain_issue_q <= herald_point_next && !reset_tag_q.shelved;
      if (schedule_herald) begin
        herald_pending_q <= !herald_next_cycle_q;
        herald_wait_q <= herald_wait_load_q;
      end else begin
        if (herald_pending_q) begin
          herald_pending_q <= herald_wait_q != '0;
          herald_wait_q <= herald_wait_q - 1'b1;
        end
      end
    end
  end

  // Trigger stages: decision, then pulse select. The reset's trigger would win over a slot. A
  // herald's shelve joins at the pulse select, and it is withheld once the reset has seen a shot
  // error.
  logic        fire_q;
  logic        fire_slot_q;
  pulse_kind_e fire_pulse_q;
  logic        shelve_fire;
  logic        trig_slot_q;
  pulse_kind_e trig_pulse_q;

  assign shelve_fire = shelve_due && !error_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q <= 1'b0;
      trig_valid_o <= 1'b0;
      trig_slot_q <= 1'b0;
    end else begin
      fire_q <= (fire || slot_fire) && !clear;
      trig_valid_o <= (fire_q || shelve_fire) && !clear;
      trig_slot_q <= fire_q && fire_slot_q && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire || slot_fire) begin
      fire_slot_q  <= !fire;
      fire_pulse_q <= fire ? fire_pulse : slot_pulse;
    end
    if (fire_q || shelve_fire) begin
      trig_pulse_q <= shelve_fire ? PULSE_SHELVE : fire_pulse_q;
      trig_o.phase_reset <= 1'b0;
      if (shelve_fire) begin
        trig_o.pulse <= cfg_i.shelve_pulse;
      end else begin
        case (fire_pulse_q)
          PULSE_PI:         trig_o.pulse <= cfg_i.pi_pulse;
          PULSE_SHELVED_PI: trig_o.pulse <= cfg_i.shelved_pi_pulse;
          PULSE_LRU:        trig_o.pulse <= cfg_i.lru_pulse;
          default:          trig_o.pulse <= cfg_i.identity_pulse;
        endcase
      end
    end
  end

  // Shelve cancel. A shot error found while the shelve sits in the channel's first stage stops it
  // there. Only registered inputs feed the cancel, to keep the path into the channel short. No
  // result is due in that cycle, so the result checks cannot add an error.
  logic shelve_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shelve_stage_q <= 1'b0;
    end else begin
      shelve_stage_q <= trig_valid_o && trig_pulse_q == PULSE_SHELVE && !clear;
    end
  end

  assign trig_cancel_o = shelve_stage_q && (error_q || drive_fault_i || readout_fault_i
      || lane_cause_i.late || lane_cause_i.timeout || lane_cause_i.adc);

  // Trigger owners until the channel's played report
  logic [ReportDelay-1:0] report_lru_q;
  logic [ReportDelay-1:0] report_slot_q;
  logic                   lru_taken;
  logic                   slot_lru_taken;
  logic                   reset_lru_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_lru_q  <= '0;
      report_slot_q <= '0;
    end else begin
      report_lru_q  <= {report_lru_q[ReportDelay-2:0], trig_valid_o && trig_pulse_q == PULSE_LRU};
      report_slot_q <= {report_slot_q[ReportDelay-2:0], trig_valid_o && trig_slot_q};
    end
  end

  assign lru_taken = drive_played_i && report_lru_q[ReportDelay-1];
  assign slot_lru_taken = lru_taken && report_slot_q[ReportDelay-1];
  assign reset_lru_taken = lru_taken && !report_slot_q[ReportDelay-1];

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
  logic                          start_reset;
  time_t                         reset_timestamp_q;
  qstate_e                       first_state_q;
  iq_t                           first_i_q;
  iq_t                           first_q_q;
  qstate_e                       herald_state_q;
  logic                          heralded_q;
  logic                          leakage_seen_q;
  logic                          gave_up_q;
  logic    [LRU_COUNT_WIDTH-1:0] lru_count_q;

  assign start_reset = accept && meas_i.mode == MEAS_RESET && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_active_q <= 1'b0;
      reset_lru_q <= 1'b0;
      reset_deplete_q <= 1'b0;
      error_q <= 1'b0;
      attempts_q <= '0;
      herald_state_q <= STATE_GROUND;
      heralded_q <= 1'b0;
      leakage_seen_q <= 1'b0;
      gave_up_q <= 1'b0;
      lru_count_q <= '0;
    end else if (clear) begin
      reset_active_q <= 1'b0;
      error_q <= 1'b0;
    end else if (start_reset) begin
      reset_active_q <= 1'b1;
      reset_lru_q <= meas_i.lru;
      reset_deplete_q <= meas_i.deplete;
      error_q <= shot_error_now;
      attempts_q <= '0;
      herald_state_q <= STATE_GROUND;
      heralded_q <= 1'b0;
      leakage_seen_q <= 1'b0;
      gave_up_q <= 1'b0;
      lru_count_q <= '0;
    end else begin
      if (record_reset) reset_active_q <= 1'b0;
      if (reset_active_q && shot_error_now) error_q <= 1'b1;
      if (fire) attempts_q <= attempts_q + 1'b1;
      if (herald_issue) heralded_q <= 1'b1;
      if ((first_done || herald_done) && result_bad_state) leakage_seen_q <= 1'b1;
      if (herald_done && result_ok) herald_state_q <= own_result_i.state;
      if (finish) gave_up_q <= give_up;
      if (reset_active_q && reset_lru_taken) lru_count_q <= lru_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_reset) begin
      reset_tag_q <= request_window.tag;
    end
    if (first_done) begin
      reset_timestamp_q <= due_timestamp;
      first_state_q <= result_state;
      first_i_q <= result_ok ? own_result_i.i : '0;
      first_q_q <= result_ok ? own_result_i.q : '0;
    end
  end

  // Records and causes. The reset record may come in the cycle of its last trigger's played report.
  record_desc_t reset_record;
  record_desc_t measure_record;
  logic         records_pending;
  logic         discard_event;

  always_comb begin
    reset_record = '0;
    reset_record.timestamp = reset_timestamp_q;
    reset_record.state = first_state_q;
    reset_record.i = first_i_q;
    reset_record.q = first_q_q;
    reset_record.herald_state = herald_state_q;
    reset_record.attempts = attempts_q;
    reset_record.leakage_seen = leakage_seen_q;
    reset_record.heralded = heralded_q;
    reset_record.lru_count = lru_count_q + LRU_COUNT_WIDTH'(reset_active_q && reset_lru_taken);
    reset_record.shelved = reset_tag_q.shelved;
  end

  always_comb begin
    measure_record = '0;
    measure_record.timestamp = due_timestamp;
    measure_record.state = result_state;
    measure_record.i = result_ok ? own_result_i.i : '0;
    measure_record.q = result_ok ? own_result_i.q : '0;
    measure_record.shelved = due_window.tag.shelved;
  end

  aq_engine_records #(
      .QUBIT(QUBIT)
  ) u_records (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .now_i              (now_i),
      .shot_i             (shot_i),
      .halted_i           (halted_q),
      .halt_now_i         (halt_now),
      .restart_i          (restart_i),
      .clear_i            (clear),
      .shot_start_i       (shot_start_i),
      .shot_end_i         (shot_end_i),
      .errors_i           (errors),
      .events_i           (events),
      .reset_record_i     (record_reset),
      .reset_record_desc_i(reset_record),
      .reset_gave_up_i    (gave_up_q),
      .measure_done_i     (plain_done),
      .measure_lru_i      (due_window.lru),
      .measure_desc_i     (measure_record),
      .slot_lru_taken_i   (slot_lru_taken),
      .record_valid_o     (record_valid_o),
      .record_o           (record_o),
      .discard_event_o    (discard_event),
      .cause_event_o      (cause_event_o),
      .causes_o           (causes_o),
      .pending_o          (records_pending)
  );

  // Counter events
  logic attempt_event_q;
  logic herald_fail_event_q;
  logic leakage_event_q;
  logic lru_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_event_q <= 1'b0;
      herald_fail_event_q <= 1'b0;
      leakage_event_q <= 1'b0;
      lru_event_q <= 1'b0;
    end else begin
      attempt_event_q <= fire_q && !fire_slot_q && !clear;
      herald_fail_event_q <= herald_done && !herald_pass && !clear;
      leakage_event_q <= result_bad_state && !clear;
      lru_event_q <= lru_taken && !clear && !halted_q;
    end
  end

  assign counter_o = '{
          lru: lru_event_q,
          discard: discard_event,
          leakage: leakage_event_q,
          herald_fail: herald_fail_event_q,
          attempt: attempt_event_q
      };

  // Ready and busy. Pending LRU slots do not hold the next measure back. The hold of a shelved
  // measure covers its lead as well, so the next window still starts after this one's last word.
  // A herald's hold is copied from the configuration ahead of time, to keep the herald strobes off
  // the subtraction.
  logic        reset_active_next;
  logic        halted_next;
  window_len_t                  herald_hold_q;
  logic [SHELVE_LEAD_WIDTH-1:0] lead_less_one;
  window_len_t                  hold_load;

  assign lead_less_one = cfg_i.shelve_lead - 1'b1;
  assign hold_load = !accept ? herald_hold_q
      : meas_i.shelve ? meas_i.length + window_len_t'(lead_less_one) : meas_i.length - 1'b1;

  assign reset_active_next = !clear && (start_reset || (reset_active_q && !record_reset));
  assign halted_next = halt_i || (halted_q && !restart_i);

  always_ff @(posedge clk_i) begin
    herald_hold_q <= cfg_i.herald_length - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      meas_ready_q <= 1'b0;
    end else begin
      if (clear) begin
        hold_q <= '0;
      end else if (accept || herald_issue) begin
        hold_q <= hold_load;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      meas_ready_q <= !halted_next && !reset_active_next && !accept && !herald_issue
          && hold_q <= window_len_t'(1) && list_room;
    end
  end

  assign meas_ready_o = meas_ready_q;
  assign busy_o = !list_empty || deferred_pending || reset_active_q || records_pending;

  // Outstanding windows for the decoder port. A lane window counts from the cycle its request is
  // presented and a herald from the cycle after the result that schedules it, each up to the cycle
  // of its own result. Herald windows only follow the first result of a reset, so the list never
  // holds a lane window behind a herald, and a request that waits for the engine is newer than both.
  logic herald_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      herald_outstanding_q <= 1'b0;
    end else if (clear) begin
      herald_outstanding_q <= 1'b0;
    end else if (schedule_herald) begin
      herald_outstanding_q <= 1'b1;
    end else if (herald_done) begin
      herald_outstanding_q <= 1'b0;
    end
  end

  always_comb begin
    dec_lane_o = '0;
    if (oldest_valid && oldest_window.kind != WINDOW_HERALD) begin
      dec_lane_o.valid = 1'b1;
      dec_lane_o.shelved = oldest_window.tag.shelved;
      dec_lane_o.index = oldest_window.tag.index;
    end else if (deferred_pending) begin
      dec_lane_o.valid = 1'b1;
      dec_lane_o.shelved = deferred_window_q.tag.shelved;
      dec_lane_o.index = deferred_window_q.tag.index;
    end else if (meas_valid_i && !halted_q) begin
      dec_lane_o.valid = 1'b1;
      dec_lane_o.shelved = meas_i.shelve;
      dec_lane_o.index = meas_i.index;
    end
  end

  always_comb begin
    dec_herald_o = '0;
    dec_herald_o.valid = herald_outstanding_q;
    dec_herald_o.herald = 1'b1;
    dec_herald_o.shelved = reset_tag_q.shelved;
    dec_herald_o.index = reset_tag_q.index;
  end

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
  `AQ_ASSERT_KNOWN(a_meas_valid_known, meas_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_own_valid_known, own_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_played_known, drive_played_i, clk_i, rst_ni)

  `AQ_ASSERT(a_meas_payload_known, meas_valid_i |-> !$isunknown(meas_i), clk_i, rst_ni)
  `AQ_ASSERT(a_meas_length, accept |-> length_ok(meas_i.length), clk_i, rst_ni)
  `AQ_ASSERT(a_herald_length, herald_issue |-> length_ok(cfg_i.herald_length), clk_i, rst_ni)
  `AQ_ASSERT(a_issue_single, $onehot0({accept, deferred_issue, herald_issue}), clk_i, rst_ni)
  `AQ_ASSERT(a_herald_not_traced,
             win_req_o && win_req_data_o.tag.herald |-> win_req_data_o.trace == '0, clk_i, rst_ni)
  `AQ_ASSERT(a_window_spacing, accept || herald_issue |-> hold_q <= window_len_t'(1), clk_i,
             rst_ni)
  `AQ_ASSERT(a_deferred_spacing, deferred_issue |-> hold_q == deferred_length_q, clk_i, rst_ni)
  `AQ_ASSERT(a_deferred_alone, deferred_pending |-> !meas_ready_q, clk_i, rst_ni)
  `AQ_ASSERT(a_lead_min,
             lead_start |-> 32'(cfg_i.shelve_lead) >= SHELVE_LEAD_MIN && !lead_pending_q, clk_i,
             rst_ni)
  `AQ_ASSERT(a_result_expected, own_valid_i && !halted_q && !clear |-> result_ok, clk_i, rst_ni)
  `AQ_ASSERT(a_window_busy_owned, window_busy_i && !halted_q |-> !list_empty, clk_i, rst_ni)
  `AQ_ASSERT(a_trigger_latency,
             trig_valid_o && trig_pulse_q != PULSE_SHELVE |-> $past(pop, ENGINE_DEPTH), clk_i,
             rst_ni)
  `AQ_ASSERT(a_shot_start_idle, shot_start_i |-> !busy_o, clk_i, rst_ni)
  `AQ_ASSERT(a_shot_end_idle, shot_end_i |-> !busy_o, clk_i, rst_ni)
  `AQ_ASSERT(a_lane_cause_bits, (lane_cause_i & ~LaneCauses) == '0, clk_i, rst_ni)
  `AQ_ASSERT(a_arrive_held, arrive_o && !release_i && !clear |=> arrive_o, clk_i, rst_ni)
  `AQ_ASSERT(a_reset_alone, reset_active_q |-> !accept, clk_i, rst_ni)
  `AQ_ASSERT(a_halted_quiet,
             halted_q |-> !win_req_o && !trig_valid_o && list_empty && !records_pending, clk_i,
             rst_ni)

  // LRU pulses. A reset's trigger and a slot never meet, because they follow the results of
  // different windows by the same two cycles.
  `AQ_ASSERT(a_slot_never_meets_reset, !(fire && slot_fire), clk_i, rst_ni)
  `AQ_ASSERT(a_slot_trigger_latency,
             slot_fire && !clear ##1 !clear |=> trig_valid_o && trig_slot_q, clk_i, rst_ni)
  `AQ_ASSERT(
      a_slot_trigger_pulse,
      trig_valid_o && trig_slot_q |-> trig_pulse_q == PULSE_LRU || trig_pulse_q == PULSE_IDENTITY,
      clk_i, rst_ni)
  `AQ_ASSERT(a_reset_lru_count, record_reset |-> reset_record.lru_count <= attempts_q, clk_i,
             rst_ni)
  `AQ_ASSERT(a_busy_covers_slots, records_pending |-> busy_o, clk_i, rst_ni)

  // Herald shelves. The shelve follows the round's trigger by at least two cycles and comes long
  // before the herald result, so it meets no other trigger of the engine and no result.
  `AQ_ASSERT(a_shelve_alone, !(fire_q && shelve_fire), clk_i, rst_ni)
  `AQ_ASSERT(a_shelve_in_reset, shelve_due |-> reset_active_q && reset_tag_q.shelved, clk_i,
             rst_ni)
  `AQ_ASSERT(a_shelve_stage_no_result, shelve_stage_q |-> !pop, clk_i, rst_ni)
  `AQ_ASSERT(a_shelved_pi_pulse,
             trig_valid_o && trig_pulse_q == PULSE_SHELVED_PI |-> !trig_slot_q, clk_i, rst_ni)

  // Completion bound. A reset's member arrives ENGINE_LATENCY after the last result it used, and its
  // herald windows end R apart, so the arrival is exactly rounds x R + 21 cycles after E0 with at
  // most limit + 1 rounds. R is taken from the configuration here, apart from the herald timers,
  // and a shelved reset adds its lead to every round.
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
          : bound_t'(cfg_i.pulse_slot) + bound_t'(cfg_i.settle))
      + (reset_tag_q.shelved ? bound_t'(cfg_i.shelve_lead) : bound_t'(0));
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

  // Every played report belongs to a trigger of this engine
  logic [ReportDelay-1:0] report_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= '0;
    end else begin
      report_valid_q <= {report_valid_q[ReportDelay-2:0], trig_valid_o};
    end
  end

  `AQ_ASSERT(a_played_has_trigger, drive_played_i |-> report_valid_q[ReportDelay-1], clk_i, rst_ni)
`endif

  `AQ_COVER(c_trigger_pi, trig_valid_o && trig_pulse_q == PULSE_PI, clk_i, rst_ni)
  `AQ_COVER(c_trigger_identity, trig_valid_o && trig_pulse_q == PULSE_IDENTITY, clk_i, rst_ni)
  `AQ_COVER(c_trigger_lru_reset, trig_valid_o && !trig_slot_q && trig_pulse_q == PULSE_LRU, clk_i,
            rst_ni)
  `AQ_COVER(c_trigger_lru_slot, trig_valid_o && trig_slot_q && trig_pulse_q == PULSE_LRU, clk_i,
            rst_ni)
  `AQ_COVER(c_reset_over_slots, start_reset && records_pending, clk_i, rst_ni)
  `AQ_COVER(c_retry, herald_done && fire, clk_i, rst_ni)
  `AQ_COVER(c_retry_lru, herald_done && fire && result_leakage, clk_i, rst_ni)
  `AQ_COVER(c_give_up, finish && give_up, clk_i, rst_ni)
  `AQ_COVER(c_exhausted, events.exhausted, clk_i, rst_ni)
  `AQ_COVER(c_back_to_back, accept && $past(accept, MIN_WINDOW), clk_i, rst_ni)
  `AQ_COVER(c_trigger_shelve, trig_valid_o && trig_pulse_q == PULSE_SHELVE, clk_i, rst_ni)
  `AQ_COVER(c_trigger_shelved_pi, trig_valid_o && trig_pulse_q == PULSE_SHELVED_PI, clk_i, rst_ni)
  `AQ_COVER(c_shelve_withheld, shelve_due && !shelve_fire, clk_i, rst_ni)
  `AQ_COVER(c_shelve_cancelled, trig_cancel_o, clk_i, rst_ni)
  `AQ_COVER(c_deferred_issue, deferred_issue, clk_i, rst_ni)

endmodule
