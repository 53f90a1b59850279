// One group member for the proofs: reset engine, a lane stub and the signal path as result timing
//
// The lane stub presents measures at free times and holds each until it is accepted. Every window
// ends WINDOW_LEAD + length - 1 cycles after its request (E0) and its result reaches the engine in
// E0 + RESULT_LATENCY, with a free state, ADC fault or loss. A model of the reset decision follows
// the specification, so the harness knows the first window's E0, the final decision of the reset and
// the causes of the shot without looking at the engine's state.

module fv_member
  import aq_pkg::*;
#(
    parameter int unsigned QUBIT = 0,
    // only one measure, a conditional reset, per run
    parameter bit SINGLE_RESET = 1'b1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  time_t              now_i,
    // free choices
    input  logic               running_i,
    input  logic               meas_valid_i,
    input  logic               meas_long_i,
    input  logic               meas_reset_i,
    input  logic               meas_lru_i,
    input  logic               meas_shelve_i,
    input  logic               shot_start_i,
    input  logic               shot_end_i,
    input  cause_t             lane_cause_i,
    input  qstate_e            result_state_i,
    input  logic               result_adc_i,
    input  logic               result_lost_i,
    input  logic               drive_fault_i,
    input  logic               drive_ready_i,
    input  logic               pulse_slot_i,
    input  logic               settle_i,
    input  logic               herald_long_i,
    input  logic               retry_limit_i,
    input  logic               herald_enable_i,
    input  logic               shelve_long_i,
    // group
    input  logic               release_i,
    input  logic               halt_i,
    input  logic               restart_i,
    output logic               arrive_o,
    output logic               lane_arrive_o,
    // engine outputs
    output logic               record_valid_o,
    output record_desc_t       record_o,
    output logic               trig_valid_o,
    output cause_t             cause_event_o,
    output logic               busy_o,
    // model
    output logic               first_ended_o,
    output logic         [7:0] age_o,
    output logic               decided_o,
    output logic               gave_up_o,
    output logic               exhausted_o,
    output logic         [5:0] round_o,
    output logic         [2:0] limit_o,
    output logic               shelved_o,
    output cause_t             causes_o,
    output logic               halted_o
);

  localparam int unsigned MaxLength = MIN_WINDOW + 1;
  localparam int unsigned ScheduleDepth = WINDOW_LEAD + MaxLength - 1 + RESULT_LATENCY;
  localparam int unsigned IndexWidth = $clog2(ScheduleDepth);

  // Configuration
  qubit_cfg_t cfg;
  qubit_cfg_t cfg_q;

  always_comb begin
    cfg = '0;
    cfg.pulse_slot = SLOT_WIDTH'(pulse_slot_i);
    cfg.settle = SLOT_WIDTH'(settle_i);
    cfg.herald_length = window_len_t'(MIN_WINDOW) + window_len_t'(herald_long_i);
    cfg.retry_limit = RETRY_WIDTH'(retry_limit_i);
    cfg.herald_enable = herald_enable_i;
    cfg.pi_pulse = pulse_id_t'(1);
    cfg.identity_pulse = pulse_id_t'(2);
    cfg.lru_pulse = pulse_id_t'(3);
    cfg.shelve_pulse = pulse_id_t'(4);
    cfg.shelved_pi_pulse = pulse_id_t'(5);
    cfg.shelve_lead = SHELVE_LEAD_WIDTH'(SHELVE_LEAD_MIN) + SHELVE_LEAD_WIDTH'(shelve_long_i);
    cfg.group = '0;
  end

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg;
  end

  // Engine
  meas_req_t      meas;
  logic           meas_ready;
  logic           win_req;
  window_req_t    win_req_data;
  logic           own_valid;
  result_t        own_result;
  drive_req_t     trig;
  counter_event_t counter;
  logic           meas_valid;

  always_comb begin
    meas = '0;
    meas.length = window_len_t'(MIN_WINDOW) + window_len_t'(meas_long_i);
    meas.mode = meas_reset_i ? MEAS_RESET : MEAS_PLAIN;
    meas.lru = meas_lru_i;
    meas.shelve = meas_shelve_i;
    meas.index = '0;
  end

  assign meas_valid = meas_valid_i;
  // Drive channel: a trigger is on the port DRIVE_DEPTH after its request, and is reported as
  // played in the next cycle if the port was ready. A flush drops it, and the engine's cancel drops
  // it in the stage before the port.
  logic [DRIVE_DEPTH:0] trigger_line_q;
  logic                 drive_played;
  logic                 trig_cancel;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i) begin
      trigger_line_q <= '0;
    end else begin
      trigger_line_q <= {trigger_line_q[DRIVE_DEPTH-1:0], trig_valid_o};
      trigger_line_q[DRIVE_DEPTH-1] <= trigger_line_q[DRIVE_DEPTH-2] && !trig_cancel;
    end
  end

  assign drive_played = trigger_line_q[DRIVE_DEPTH] && drive_ready_i;

  aq_reset_engine #(
      .QUBIT(QUBIT)
  ) u_engine (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .cfg_i         (cfg),
      .meas_valid_i  (meas_valid),
      .meas_i        (meas),
      .meas_ready_o  (meas_ready),
      .busy_o        (busy_o),
      .shot_start_i  (shot_start_i),
      .shot_i        ('0),
      .shot_end_i    (shot_end_i),
      .lane_cause_i  (lane_cause_i),
      .win_req_o     (win_req),
      .win_req_data_o(win_req_data),
      .win_deplete_o (),
      .window_busy_i (1'b0),
      .own_valid_i   (own_valid),
      .own_result_i  (own_result),
      .trig_valid_o  (trig_valid_o),
      .trig_o        (trig),
      .trig_cancel_o (trig_cancel),
      .drive_fault_i (drive_fault_i),
      .drive_played_i(drive_played),
      .readout_fault_i(1'b0),
      .arrive_o      (arrive_o),
      .release_i     (release_i),
      .halt_i        (halt_i),
      .restart_i     (restart_i),
      .record_valid_o(record_valid_o),
      .record_o      (record_o),
      .counter_o     (counter),
      .cause_event_o (cause_event_o),
      .causes_o      (),
      .dec_lane_o    (),
      .dec_herald_o  ()
  );

  // Lane stub: stopped lanes measure nothing, and a running one waits at the reset's implicit barrier
  logic      accepted_q;
  logic      waiting_q;
  meas_req_t meas_q;
  logic      halted_q;
  logic      accept;

  assign accept = meas_valid && meas_ready;
  assign lane_arrive_o = !running_i || halted_q;
  assign halted_o = halted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      waiting_q  <= 1'b0;
      halted_q   <= 1'b0;
    end else begin
      if (accept) begin
        accepted_q <= 1'b1;
      end
      waiting_q <= meas_valid && !meas_ready && !halt_i;
      if (halt_i) begin
        halted_q <= 1'b1;
      end else if (restart_i) begin
        halted_q <= 1'b0;
      end
    end
    meas_q <= meas;
  end

  always_comb begin
    if (rst_ni) begin
      assume (cfg == cfg_q);
      if (waiting_q) begin
        assume (meas_valid && meas == meas_q);
      end
      assume (!meas_valid || (running_i && !halted_q));
      assume (!(shot_start_i || shot_end_i) || (!busy_o && !meas_valid && running_i));
      assume ((lane_cause_i & ~cause_t
'{late: 1'b1, timeout: 1'b1, adc: 1'b1, state: 1'b1, default: 1'b0}
      ) == '0);
      if (SINGLE_RESET) begin
        assume (!meas_valid || (meas_reset_i && !accepted_q));
        assume (!shot_start_i && !shot_end_i);
      end
    end else begin
      assume (!meas_valid);
    end
  end

  // Windows and their results
  typedef enum logic [1:0] {
    KIND_PLAIN  = 2'd0,
    KIND_RESET  = 2'd1,
    KIND_HERALD = 2'd2
  } kind_e;

  typedef struct packed {
    logic valid;
    kind_e kind;
    logic lru;
    meas_tag_t tag;
  } scheduled_t;

  scheduled_t [ScheduleDepth-1:0] schedule_q;
  logic                           accepted_reset_q;
  logic                           accepted_lru_q;
  logic                           accepted_shelve_q;
  kind_e                          issue_kind;
  logic       [   IndexWidth-1:0] insert_at;
  scheduled_t                     due;

  assign issue_kind = win_req_data.tag.herald ? KIND_HERALD
                    : accepted_reset_q ? KIND_RESET : KIND_PLAIN;
  assign insert_at = IndexWidth'(WINDOW_LEAD) + IndexWidth'(win_req_data.length)
      + IndexWidth'(RESULT_LATENCY) - IndexWidth'(2);
  assign due = schedule_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i || restart_i) begin
      schedule_q <= '0;
    end else begin
      for (int d = 0; d < ScheduleDepth; d++) begin
        schedule_q[d] <= (d + 1 < ScheduleDepth) ? schedule_q[d+1] : '0;
      end
      if (win_req) begin
        schedule_q[insert_at].valid <= 1'b1;
        schedule_q[insert_at].kind  <= issue_kind;
        schedule_q[insert_at].lru   <= accepted_lru_q;
        schedule_q[insert_at].tag   <= win_req_data.tag;
      end
    end
    // a herald takes the flag of its reset, the last measure accepted
    if (!rst_ni) begin
      accepted_reset_q  <= 1'b0;
      accepted_lru_q    <= 1'b0;
      accepted_shelve_q <= 1'b0;
    end else if (accept) begin
      accepted_reset_q  <= meas.mode == MEAS_RESET;
      accepted_lru_q    <= meas.lru;
      accepted_shelve_q <= meas.shelve;
    end
  end

  always_comb begin
    own_valid = due.valid && !result_lost_i;
    own_result = '0;
    own_result.state = result_state_i;
    own_result.adc_fault = result_adc_i;
    own_result.tag = due.tag;
  end

  // Reset decision model. With the LRU flag a leakage result fires the lru pulse and retries like
  // an excited one, and a leakage herald is a failed one.
  logic       delivered;
  logic       usable;
  logic       excited;
  logic       leaked;
  logic       deciding;
  logic       shot_error;
  logic       reset_on_q;
  logic       error_q;
  logic       error_seen;
  logic [5:0] rounds_q;
  logic       fire;
  logic       success;
  logic       final_decision;
  logic       exhausted;

  assign delivered = due.valid && !result_lost_i;
  assign excited = result_state_i == STATE_EXCITED;
  assign leaked = result_state_i == STATE_LEAKAGE && due.lru;
  assign usable = delivered && !result_adc_i
      && (result_state_i == STATE_GROUND || excited || leaked);
  assign deciding = due.valid && due.kind != KIND_PLAIN && !halt_i && !restart_i && !halted_q;
  assign shot_error = !halted_q && (lane_cause_i.late || lane_cause_i.timeout || lane_cause_i.adc
      || drive_fault_i || (due.valid && !halt_i && !restart_i && (result_lost_i || result_adc_i)));
  assign error_seen = error_q || shot_error;
  assign fire = deciding && usable && !error_seen
      && (due.kind == KIND_RESET || ((excited || leaked) && 32'(rounds_q) <= 32'(retry_limit_i)));
  assign success = deciding && (due.kind == KIND_RESET ? fire && !herald_enable_i
      : usable && result_state_i == STATE_GROUND && !error_seen);
  assign final_decision = deciding && !(fire && herald_enable_i);
  assign exhausted = deciding && due.kind == KIND_HERALD && usable && (excited || leaked)
      && !error_seen && 32'(rounds_q) > 32'(retry_limit_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i || restart_i) begin
      reset_on_q <= 1'b0;
      error_q <= 1'b0;
      rounds_q <= '0;
    end else if (accept && meas.mode == MEAS_RESET) begin
      reset_on_q <= 1'b1;
      error_q <= shot_error;
      rounds_q <= '0;
    end else begin
      if (reset_on_q && shot_error) begin
        error_q <= 1'b1;
      end
      if (fire) begin
        rounds_q <= rounds_q + 6'd1;
      end
      if (final_decision) begin
        reset_on_q <= 1'b0;
      end
    end
  end

  // Age since the end of the reset's first window (E0), final decision and outcome
  logic       first_pending_q;
  logic [3:0] to_end_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i || restart_i) begin
      first_pending_q <= 1'b0;
      to_end_q <= '0;
      first_ended_o <= 1'b0;
      age_o <= '0;
      decided_o <= 1'b0;
      gave_up_o <= 1'b0;
      exhausted_o <= 1'b0;
    end else begin
      if (first_pending_q) begin
        to_end_q <= to_end_q - 4'd1;
        if (to_end_q == 4'd1) begin
          first_pending_q <= 1'b0;
          first_ended_o <= 1'b1;
          age_o <= '0;
        end
      end else if (first_ended_o && age_o != 8'hff) begin
        age_o <= age_o + 8'd1;
      end
      if (win_req && issue_kind == KIND_RESET) begin
        // the window ends WINDOW_LEAD + length - 1 cycles after its request
        first_pending_q <= 1'b1;
        to_end_q <= 4'(WINDOW_LEAD) + 4'(win_req_data.length) - 4'd1;
        first_ended_o <= 1'b0;
        decided_o <= 1'b0;
        gave_up_o <= 1'b0;
        exhausted_o <= 1'b0;
      end
      if (final_decision) begin
        decided_o   <= 1'b1;
        gave_up_o   <= !success;
        exhausted_o <= exhausted;
      end
    end
  end

  assign round_o = rounds_q;
  assign limit_o = RETRY_WIDTH'(retry_limit_i);
  assign shelved_o = accepted_shelve_q;

  // Causes of the shot, from every source the specification names
  cause_t events;

  always_comb begin
    events = '0;
    if (!halted_q && !halt_i && !restart_i) begin
      events.late = lane_cause_i.late;
      events.timeout = lane_cause_i.timeout || (due.valid && result_lost_i);
      events.adc = lane_cause_i.adc || (delivered && result_adc_i);
      events.state = lane_cause_i.state
          || (delivered && !(result_state_i == STATE_GROUND || excited));
      events.channel = drive_fault_i;
      events.exhausted = exhausted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i || restart_i) begin
      causes_o <= '0;
    end else if (shot_start_i && !halted_q) begin
      causes_o <= events;
    end else if (shot_end_i && !halted_q) begin
      causes_o <= '0;
    end else begin
      causes_o <= causes_o | events;
    end
  end

`ifndef FV_NO_HELPERS
  // Helper invariants for induction: the engine's in-flight list holds exactly the scheduled
  // windows, and its reset state follows the decision model
  localparam int unsigned Slots = MEAS_INFLIGHT;
  localparam int unsigned DueToResult = ENGINE_REQ_DEPTH + WINDOW_LEAD + RESULT_LATENCY - 1;
  localparam int unsigned QueueDepth = 2;

  // The newest entry may still sit in the list's write register
  logic [11:0] offset   [Slots];
  logic [ 1:0] slot_kind[Slots];
  logic        slot_lru [Slots];
  meas_tag_t   slot_tag [Slots];
  logic [31:0] scheduled;
  logic [31:0] queued_lru;
  logic [31:0] lead_length;
  logic        deferred_pending;

  assign lead_length = SHELVE_LEAD_MIN + 32'(shelve_long_i);
  assign deferred_pending = u_engine.lead_pending_q && !u_engine.lead_herald_q;

  always_comb begin
    queued_lru = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if ((e + QueueDepth - 32'(u_engine.u_records.queue_read_q)) % QueueDepth
          < 32'(u_engine.u_records.queue_count_q)) begin
        queued_lru += 32'(u_engine.u_records.queue_lru_q[e]);
      end
    end
  end

  always_comb begin
    scheduled = '0;
    for (int d = 0; d < ScheduleDepth; d++) begin
      scheduled += 32'(schedule_q[d].valid);
    end
    for (int j = 0; j < Slots; j++) begin
      int unsigned slot;
      slot = (32'(u_engine.u_inflight.read_pointer_q) + j) % Slots;
      if (u_engine.u_inflight.write_q && 32'(u_engine.u_inflight.write_slot_q) == slot) begin
        offset[j] = u_engine.u_inflight.write_entry_q.due + 12'd1 - now_i[11:0];
        slot_kind[j] = 2'(u_engine.u_inflight.write_entry_q.window.kind);
        slot_lru[j] = u_engine.u_inflight.write_entry_q.window.lru;
        slot_tag[j] = u_engine.u_inflight.write_entry_q.window.tag;
      end else begin
        offset[j] = u_engine.u_inflight.list_q[slot].due + 12'd1 - now_i[11:0];
        slot_kind[j] = 2'(u_engine.u_inflight.list_q[slot].window.kind);
        slot_lru[j] = u_engine.u_inflight.list_q[slot].window.lru;
        slot_tag[j] = u_engine.u_inflight.list_q[slot].window.tag;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_halted : assert (halted_q == u_engine.halted_q);
      if (halted_q) begin
        h_halted_quiet : assert (u_engine.u_inflight.count_q == '0 && !u_engine.win_req_o
                                 && !u_engine.u_inflight.write_q && !reset_on_q
                                 && !u_engine.reset_active_q && u_engine.finish_timer_q == '0
                                 && !u_engine.herald_pending_q && !u_engine.herald_point_q
                                 && !u_engine.lead_pending_q && !u_engine.lead_issue_q
                                 && u_engine.shelve_point_q == '0);
      end
      h_count : assert (32'(u_engine.u_inflight.count_q) <= Slots
                        && 32'(u_engine.u_inflight.count_q) == scheduled + 32'(u_engine.win_req_o));
      h_pointers : assert (32'(u_engine.u_inflight.write_pointer_q)
                           == (32'(u_engine.u_inflight.read_pointer_q)
                               + 32'(u_engine.u_inflight.count_q)) % Slots);
      h_write : assert (u_engine.u_inflight.write_q == u_engine.win_req_o);
      if (u_engine.u_inflight.write_q) begin
        h_write_newest : assert (u_engine.u_inflight.count_q != '0
                                 && 32'(u_engine.u_inflight.write_pointer_q)
                                    == (32'(u_engine.u_inflight.write_slot_q) + 1) % Slots);
      end
      for (int j = 0; j < Slots; j++) begin
        if (j < 32'(u_engine.u_inflight.count_q)) begin
          // the newest window may still be in the request register
          if (j + 1 == 32'(u_engine.u_inflight.count_q) && u_engine.win_req_o) begin
            assert (32'(offset[j]) == 32'(insert_at) + 1 && slot_tag[j] == win_req_data.tag
                    && slot_kind[j] == 2'(issue_kind)
                    && (issue_kind != KIND_PLAIN || slot_lru[j] == accepted_lru_q));
          end else begin
            assert (32'(offset[j]) < ScheduleDepth && schedule_q[offset[j]].valid
                    && schedule_q[offset[j]].tag == slot_tag[j]
                    && 2'(schedule_q[offset[j]].kind) == slot_kind[j]
                    && (slot_kind[j] != 2'd0 || schedule_q[offset[j]].lru == slot_lru[j]));
          end
          if (j > 0) begin
            assert (32'(offset[j]) >= 32'(offset[j-1]) + MIN_WINDOW);
          end
          // the newest window holds the next issue back for its length, unless a shelved window
          // waits behind it, which then holds the issue back for its lead and length
          if (j + 1 == 32'(u_engine.u_inflight.count_q)) begin
            if (deferred_pending) begin
              assert (32'(offset[j]) + 32'(u_engine.deferred_length_q) + lead_length - 1
                      <= 32'(u_engine.hold_q) + DueToResult);
            end else if (u_engine.hold_q != '0) begin
              assert (32'(offset[j]) == 32'(u_engine.hold_q) + DueToResult);
            end else begin
              assert (32'(offset[j]) <= DueToResult);
            end
          end
          // a reset's window is always the newest, because nothing is accepted while it runs
          if (slot_kind[j] != 2'd0) begin
            assert (reset_on_q && j + 1 == 32'(u_engine.u_inflight.count_q) && !deferred_pending
                    && (slot_kind[j] == 2'd1 || (slot_kind[j] == 2'd2 && herald_enable_i)));
            assert ((slot_kind[j] == 2'd1) == (rounds_q == '0));
          end
          // a herald is issued into an empty list, and nothing is accepted behind it
          if (slot_kind[j] == 2'd2) begin
            assert (j == 0);
          end
        end
      end
      if (u_engine.u_inflight.count_q != '0) begin
        h_head_due : assert (u_engine.u_inflight.due_q == (offset[0] == '0));
      end else begin
        h_idle : assert (!u_engine.u_inflight.due_q && (u_engine.hold_q == '0 || deferred_pending));
      end
      if (u_engine.u_inflight.due_q) begin
        h_due_copy : assert (2'(u_engine.u_inflight.due_window_q.kind) == slot_kind[0]
                             && u_engine.u_inflight.due_window_q.lru == slot_lru[0]
                             && u_engine.u_inflight.due_window_q.tag == slot_tag[0]);
      end
      // the windows of a reset carry its LRU flag, which the engine keeps apart
      for (int d = 0; d < ScheduleDepth; d++) begin
        if (schedule_q[d].valid && schedule_q[d].kind != KIND_PLAIN) begin
          assert (schedule_q[d].lru == accepted_lru_q);
        end
      end
      h_reset_on : assert (reset_on_q == (u_engine.reset_active_q
                                          && u_engine.finish_timer_q == '0));
      if (reset_on_q) begin
        h_reset_state : assert (error_q == u_engine.error_q
                                && u_engine.reset_lru_q == accepted_lru_q
                                && u_engine.reset_tag_q.shelved == accepted_shelve_q
                                && 32'(rounds_q) == 32'(u_engine.attempts_q)
                                && 32'(rounds_q) <= 32'(retry_limit_i) + 1);
      end
      if (u_engine.herald_pending_q || u_engine.herald_point_q) begin
        h_herald : assert (reset_on_q && herald_enable_i && rounds_q != '0
                           && u_engine.u_inflight.count_q == '0
                           && !u_engine.win_req_o && u_engine.hold_q == '0
                           && !(u_engine.herald_pending_q && u_engine.herald_point_q)
                           && !u_engine.lead_pending_q);
      end

      // a shelved window waits out the lead with nothing else in flight to issue, the lane's
      // window with the flags of its measure and a herald's with its reset
      if (u_engine.lead_issue_q) begin
        h_lead_issue : assert (u_engine.lead_pending_q);
      end
      // the issue strobes are registered copies of the lead's and the herald point's
      h_issue_strobes : assert (u_engine.deferred_issue_q
                                == (u_engine.lead_issue_q && !u_engine.lead_herald_q)
                                && u_engine.lead_herald_issue_q
                                   == (u_engine.lead_issue_q && u_engine.lead_herald_q)
                                && u_engine.herald_plain_issue_q
                                   == (u_engine.herald_point_q && !u_engine.reset_tag_q.shelved)
                                && u_engine.herald_hold_q == cfg.herald_length - 1'b1);
      if (u_engine.lead_pending_q) begin
        h_lead : assert (accepted_shelve_q && !u_engine.win_req_o && !u_engine.meas_ready_q
                         && !u_engine.herald_pending_q && !u_engine.herald_point_q
                         && (u_engine.lead_issue_q || 32'(u_engine.lead_wait_q) + 2 <= lead_length));
      end
      if (deferred_pending) begin
        h_deferred : assert (32'(u_engine.deferred_length_q) >= MIN_WINDOW
                             && 32'(u_engine.deferred_length_q) <= MaxLength
                             && u_engine.deferred_window_q.kind
                                == (accepted_reset_q ? WINDOW_RESET : WINDOW_PLAIN)
                             && u_engine.deferred_window_q.lru == accepted_lru_q
                             && u_engine.deferred_window_q.tag.shelved
                             && !u_engine.deferred_window_q.tag.herald
                             && reset_on_q == accepted_reset_q
                             && (!accepted_reset_q || (u_engine.attempts_q == '0 && rounds_q == '0))
                             && 32'(u_engine.hold_q) == 32'(u_engine.deferred_length_q)
                                + (u_engine.lead_issue_q ? 0 : 32'(u_engine.lead_wait_q) + 1)
                             && 32'(u_engine.u_inflight.count_q) < Slots);
      end
      if (u_engine.lead_pending_q && u_engine.lead_herald_q) begin
        h_lead_herald : assert (reset_on_q && herald_enable_i && rounds_q != '0
                                && u_engine.u_inflight.count_q == '0 && u_engine.hold_q == '0);
      end
      if (u_engine.shelve_point_q != '0) begin
        h_shelve_point : assert (reset_on_q && herald_enable_i && accepted_shelve_q
                                 && rounds_q != '0);
      end
      if (u_engine.finish_timer_q != '0) begin
        h_finish : assert (u_engine.reset_active_q && decided_o
                           && u_engine.gave_up_q == gave_up_o
                           && (!exhausted_o || causes_o.exhausted));
      end
      h_causes : assert (u_engine.u_records.accumulated_q == causes_o);
      // every slot that waits for its report has its record in the queue, so busy covers it
      h_queue : assert (32'(u_engine.u_records.queue_count_q) <= QueueDepth
                        && 32'(u_engine.u_records.queue_write_q)
                           == (32'(u_engine.u_records.queue_read_q)
                               + 32'(u_engine.u_records.queue_count_q)) % QueueDepth
                        && queued_lru == 32'($countones(u_engine.u_records.slot_q)));
      // a lane with a single reset has nothing left once it is decided
      if (SINGLE_RESET) begin
        if (reset_on_q || u_engine.u_inflight.count_q != '0 || u_engine.win_req_o
            || u_engine.lead_pending_q || decided_o) begin
          h_single_accepted : assert (accepted_q);
        end
        h_single_window : assert (u_engine.u_inflight.count_q <= 1
                                  && (u_engine.u_inflight.count_q == '0 || slot_kind[0] != 2'd0));
        if (decided_o) begin
          h_single_done : assert (!reset_on_q && u_engine.u_inflight.count_q == '0
                                  && !u_engine.win_req_o && !u_engine.lead_pending_q
                                  && !u_engine.herald_pending_q && !u_engine.herald_point_q);
        end
        if (u_engine.arrive_o) begin
          h_single_arrive : assert (decided_o);
        end
      end
    end
  end
`endif

endmodule
