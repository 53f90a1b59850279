// Trigger latency of resets, LRU slots and herald shelves through the feedback network and drive
// channel, and of depletion triggers through the readout channel

module fv_feedback_latency
  import aq_pkg::*;
#(
    // 0 keeps the covers, n > 0 turns the n-th cover into an assertion that it never holds
    parameter int unsigned REACH = 0
) (
    input logic                                  clk_i,
    // lane side
    input logic                                  meas_valid_i,
    input logic      [                      2:0] meas_length_i,
    input logic                                  meas_reset_i,
    input logic                                  meas_lru_i,
    input logic                                  meas_deplete_i,
    input logic                                  meas_shelve_i,
    input logic      [     MEAS_INDEX_WIDTH-1:0] meas_index_i,
    input logic                                  shot_start_i,
    input logic                                  shot_end_i,
    input logic      [                      3:0] shot_i,
    input logic                                  lane_late_i,
    input logic                                  lane_timeout_i,
    input logic                                  halt_i,
    input logic                                  restart_i,
    input logic                                  release_i,
    // abstract signal path
    input qstate_e                               result_state_i,
    input logic                                  result_adc_i,
    input logic                                  result_lost_i,
    // drive and readout ports
    input logic                                  drive_ready_i,
    input logic                                  readout_ready_i,
    // configuration, constant over the run
    input logic      [                      1:0] pulse_slot_i,
    input logic      [                      1:0] settle_i,
    input logic      [                      1:0] herald_extra_i,
    input logic      [                      1:0] retry_limit_i,
    input logic                                  herald_enable_i,
    input pulse_id_t                             pi_pulse_i,
    input pulse_id_t                             identity_pulse_i,
    input pulse_id_t                             lru_pulse_i,
    input pulse_id_t                             depletion_pulse_i,
    input logic      [DEPLETION_DELAY_WIDTH-1:0] depletion_delay_i,
    input pulse_id_t                             shelve_pulse_i,
    input pulse_id_t                             shelved_pi_pulse_i,
    input logic                                  shelve_long_i
);

  // Result at the feedback input this many cycles after the window's last word
  localparam int unsigned PathDelay = RESULT_LATENCY - FEEDBACK_DEPTH;
  // Window request to the last word is WINDOW_LEAD + length - 1
  localparam int unsigned MaxLength = 5;
  localparam int unsigned ScheduleDepth = WINDOW_LEAD + MaxLength - 1 + PathDelay;
  // Feedback input to the drive port
  localparam int unsigned PortDelay = FEEDBACK_LATENCY - PathDelay;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // The engine reads the low 12 bits of the cycle count only
  logic [11:0] now_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 12'd1;
    end
  end

  // Configuration
  qubit_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.pulse_slot = SLOT_WIDTH'(pulse_slot_i);
    cfg.settle = SLOT_WIDTH'(settle_i);
    cfg.herald_length = window_len_t'(MIN_WINDOW) + window_len_t'(herald_extra_i);
    cfg.retry_limit = RETRY_WIDTH'(retry_limit_i);
    cfg.herald_enable = herald_enable_i;
    cfg.pi_pulse = pi_pulse_i;
    cfg.identity_pulse = identity_pulse_i;
    cfg.lru_pulse = lru_pulse_i;
    cfg.depletion_pulse = depletion_pulse_i;
    cfg.depletion_delay = depletion_delay_i;
    cfg.shelve_pulse = shelve_pulse_i;
    cfg.shelved_pi_pulse = shelved_pi_pulse_i;
    cfg.shelve_lead = SHELVE_LEAD_WIDTH'(SHELVE_LEAD_MIN) + SHELVE_LEAD_WIDTH'(shelve_long_i);
  end

  qubit_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg;
  end

  // Units under proof
  meas_req_t       meas;
  logic            meas_ready;
  logic            busy;
  cause_t          lane_cause;
  logic            win_req;
  window_req_t     win_req_data;
  logic            win_deplete;
  logic            own_valid;
  result_t         own_result;
  logic            trig_valid;
  drive_req_t      trig;
  logic            trig_cancel;
  logic            drive_fault;
  logic            drive_played;
  logic            arrive;
  logic            record_valid;
  record_desc_t    record;
  counter_event_t  counter;
  cause_t          cause_event;
  logic            feed_valid;
  result_t         feed_result;
  logic            drive_valid;
  pulse_id_t       drive_pulse;
  logic            drive_phase_reset;
  logic            drive_busy;
  logic            capture_rsp_valid;
  capture_rsp_t    capture_rsp;
  logic            window_busy;
  logic            entry_valid;
  feedback_entry_t entry;
  logic            readout_valid;
  pulse_id_t       readout_pulse;
  logic            readout_fault;
  logic            readout_busy;

  always_comb begin
    meas = '0;
    meas.length = window_len_t'(MIN_WINDOW) + window_len_t'(meas_length_i);
    meas.mode = meas_reset_i ? MEAS_RESET : MEAS_PLAIN;
    meas.lru = meas_lru_i;
    meas.deplete = meas_deplete_i;
    meas.shelve = meas_shelve_i;
    meas.index = meas_index_i;
    lane_cause = '0;
    lane_cause.late = lane_late_i;
    lane_cause.timeout = lane_timeout_i;
  end

  aq_reset_engine #(
      .QUBIT(0)
  ) u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (time_t'(now_q)),
      .cfg_i          (cfg),
      .meas_valid_i   (meas_valid_i),
      .meas_i         (meas),
      .meas_ready_o   (meas_ready),
      .busy_o         (busy),
      .shot_start_i   (shot_start_i),
      .shot_i         (shot_t'(shot_i)),
      .shot_end_i     (shot_end_i),
      .lane_cause_i   (lane_cause),
      .win_req_o      (win_req),
      .win_req_data_o (win_req_data),
      .win_deplete_o  (win_deplete),
      .window_busy_i  (window_busy),
      .own_valid_i    (own_valid),
      .own_result_i   (own_result),
      .trig_valid_o   (trig_valid),
      .trig_o         (trig),
      .trig_cancel_o  (trig_cancel),
      .drive_fault_i  (drive_fault),
      .drive_played_i (drive_played),
      .readout_fault_i(readout_fault),
      .arrive_o       (arrive),
      .release_i      (release_i),
      .halt_i         (halt_i),
      .restart_i      (restart_i),
      .record_valid_o (record_valid),
      .record_o       (record),
      .counter_o      (counter),
      .cause_event_o  (cause_event),
      .causes_o       (),
      .dec_lane_o     (),
      .dec_herald_o   ()
  );

  aq_feedback #(
      .NUM_QUBITS(1)
  ) u_feedback (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .result_valid_i     (feed_valid),
      .result_i           (feed_result),
      .flush_i            (halt_i),
      .clear_i            (1'b0),
      .shot_i             (shot_t'(shot_i)),
      .own_valid_o        (own_valid),
      .own_result_o       (own_result),
      .capture_valid_i    (1'b0),
      .capture_i          ('0),
      .capture_rsp_valid_o(capture_rsp_valid),
      .capture_rsp_o      (capture_rsp),
      .entry_valid_o      (entry_valid),
      .entry_o            (entry)
  );

  aq_drive_if #(
      .NUM_QUBITS(1)
  ) u_drive (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .play_valid_i       (1'b0),
      .play_i             ('0),
      .ff_valid_i         (1'b0),
      .ff_i               ('0),
      .trig_valid_i       (trig_valid),
      .trig_i             (trig),
      .trig_cancel_i      (trig_cancel),
      .flush_i            (halt_i),
      .drive_valid_o      (drive_valid),
      .drive_pulse_o      (drive_pulse),
      .drive_phase_reset_o(drive_phase_reset),
      .drive_ready_i      (drive_ready_i),
      .fault_o            (drive_fault),
      .played_o           (drive_played),
      .busy_o             (drive_busy)
  );

  aq_readout_if #(
      .NUM_QUBITS(1)
  ) u_readout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (time_t'(now_q)),
      .win_req_i      (win_req),
      .win_req_data_i (win_req_data),
      .win_deplete_i  (win_deplete),
      .delay_i        (depletion_delay_i),
      .pulse_i        (depletion_pulse_i),
      .flush_i        (halt_i),
      .readout_valid_o(readout_valid),
      .readout_pulse_o(readout_pulse),
      .readout_ready_i(readout_ready_i),
      .fault_o        (readout_fault),
      .busy_o         (readout_busy)
  );

  // Lane and host behaviour
  logic      meas_wait_q;
  meas_req_t meas_q;
  logic      halted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meas_wait_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      meas_wait_q <= meas_valid_i && !meas_ready && !halt_i;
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
      assume (pi_pulse_i != identity_pulse_i && lru_pulse_i != pi_pulse_i
              && lru_pulse_i != identity_pulse_i);
      assume (shelved_pi_pulse_i != pi_pulse_i && shelved_pi_pulse_i != identity_pulse_i
              && shelved_pi_pulse_i != lru_pulse_i);
      assume (shelve_pulse_i != pi_pulse_i && shelve_pulse_i != identity_pulse_i
              && shelve_pulse_i != lru_pulse_i && shelve_pulse_i != shelved_pi_pulse_i);
      // shortest windows and slots, so a herald round's trigger lies within the proof's depth
      assume (pulse_slot_i == '0 && settle_i == '0 && herald_extra_i == '0);
      assume (retry_limit_i <= 2'd1);
      assume (meas_length_i == '0);
      // the shortest delays, where the insert stage meets the port, and the last line position
      assume (depletion_delay_i <= DEPLETION_DELAY_WIDTH'(3)
              || depletion_delay_i == DEPLETION_DELAY_WIDTH'(DEPLETION_DELAY_MAX));
      if (meas_wait_q) begin
        assume (meas_valid_i && meas == meas_q);
      end
      assume (!(shot_start_i || shot_end_i) || (!busy && !meas_valid_i));
      assume (!restart_i || halted_q);
      assume (!halted_q || !meas_valid_i);
    end else begin
      assume (!meas_valid_i && !halt_i && !restart_i);
    end
  end

  // Windows at the converter port and their results at the feedback input
  typedef enum logic [1:0] {
    KIND_PLAIN  = 2'd0,
    KIND_RESET  = 2'd1,
    KIND_HERALD = 2'd2
  } kind_e;

  typedef struct packed {
    logic valid;
    kind_e kind;
    logic lru;
    logic deplete;
    logic shelved;
    meas_tag_t tag;
  } scheduled_t;

  scheduled_t [        ScheduleDepth-1:0] schedule_q;
  logic                                   accepted_reset_q;
  logic                                   accepted_lru_q;
  logic                                   accepted_deplete_q;
  logic                                   accepted_shelve_q;
  kind_e                                  issue_kind;
  logic       [$clog2(ScheduleDepth)-1:0] insert_at;
  scheduled_t                             due;
  logic       [        ScheduleDepth-1:0] busy_line_q;

  assign issue_kind = win_req_data.tag.herald ? KIND_HERALD
                    : accepted_reset_q ? KIND_RESET : KIND_PLAIN;
  assign insert_at = $bits(
      insert_at
  )'(WINDOW_LEAD) + $bits(
      insert_at
  )'(win_req_data.length) - $bits(
      insert_at
  )'(1) + $bits(
      insert_at
  )'(PathDelay) - $bits(
      insert_at
  )'(1);
  assign due = schedule_q[0];
  assign window_busy = |busy_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i) begin
      schedule_q  <= '0;
      busy_line_q <= '0;
    end else begin
      for (int d = 0; d < ScheduleDepth; d++) begin
        schedule_q[d] <= (d + 1 < ScheduleDepth) ? schedule_q[d+1] : '0;
      end
      busy_line_q <= {1'b0, busy_line_q[ScheduleDepth-1:1]};
      if (win_req) begin
        schedule_q[insert_at].valid <= 1'b1;
        schedule_q[insert_at].kind <= issue_kind;
        schedule_q[insert_at].lru <= accepted_lru_q;
        schedule_q[insert_at].deplete <= win_deplete;
        schedule_q[insert_at].shelved <= accepted_shelve_q;
        schedule_q[insert_at].tag <= win_req_data.tag;
        busy_line_q <= '1;
      end
    end
    // a herald takes the flags of its reset, the last measure accepted
    if (!rst_ni) begin
      accepted_reset_q   <= 1'b0;
      accepted_lru_q     <= 1'b0;
      accepted_deplete_q <= 1'b0;
      accepted_shelve_q  <= 1'b0;
    end else if (meas_valid_i && meas_ready) begin
      accepted_reset_q   <= meas.mode == MEAS_RESET;
      accepted_lru_q     <= meas.lru;
      accepted_deplete_q <= meas.deplete;
      accepted_shelve_q  <= meas.shelve;
    end
  end

  always_comb begin
    feed_valid = due.valid && !result_lost_i;
    feed_result = '0;
    feed_result.state = result_state_i;
    feed_result.adc_fault = result_adc_i;
    feed_result.tag = due.tag;
  end

  // Decision model at the result's arrival at the engine. With the LRU flag a leakage result is
  // usable by a reset and plays the lru pulse, and a plain measure triggers whatever its result.
  // An excited result of a shelved window plays shelved_pi in place of pi.
  typedef enum logic [1:0] {
    PULSE_IDENTITY   = 2'd0,
    PULSE_PI         = 2'd1,
    PULSE_LRU        = 2'd2,
    PULSE_SHELVED_PI = 2'd3
  } pulse_e;

  logic   leaked;
  logic   usable;
  logic   deciding;
  logic   plain_slot;
  pulse_e pulse;

  assign leaked = feed_valid && result_state_i == STATE_LEAKAGE;
  assign usable = feed_valid && !result_adc_i && (result_state_i == STATE_GROUND
      || result_state_i == STATE_EXCITED || (leaked && due.lru));
  assign deciding = due.valid && due.kind != KIND_PLAIN;
  assign plain_slot = due.valid && due.kind == KIND_PLAIN && due.lru;
  assign pulse = leaked ? PULSE_LRU
               : !(deciding && result_state_i == STATE_EXCITED) ? PULSE_IDENTITY
               : due.shelved ? PULSE_SHELVED_PI : PULSE_PI;

  function automatic pulse_id_t pulse_id(pulse_e code);
    case (code)
      PULSE_PI: return pi_pulse_i;
      PULSE_LRU: return lru_pulse_i;
      PULSE_SHELVED_PI: return shelved_pi_pulse_i;
      default: return identity_pulse_i;
    endcase
  endfunction

  // A reset is clean while no shot error has been seen since its acceptance
  logic                      reset_on_q;
  logic                      clean_q;
  logic [               2:0] rounds_q;
  logic                      error_now;
  logic                      expect_fire;
  logic [FEEDBACK_DEPTH-1:0] result_fault_q;

  // a lost or faulty result is a shot error at its arrival, FEEDBACK_DEPTH after the input
  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i) begin
      result_fault_q <= '0;
    end else begin
      result_fault_q <= {
        due.valid && (result_lost_i || result_adc_i), result_fault_q[FEEDBACK_DEPTH-1:1]
      };
    end
  end

  assign error_now = lane_late_i || lane_timeout_i || drive_fault || readout_fault
      || result_fault_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i || restart_i) begin
      reset_on_q <= 1'b0;
      clean_q <= 1'b0;
      rounds_q <= '0;
    end else if (meas_valid_i && meas_ready && meas.mode == MEAS_RESET) begin
      reset_on_q <= 1'b1;
      clean_q <= !error_now;
      rounds_q <= '0;
    end else begin
      if (error_now) begin
        clean_q <= 1'b0;
      end
      if (deciding && expect_fire) begin
        rounds_q <= rounds_q + 3'd1;
      end
      if (deciding && !expect_fire) begin
        clean_q <= 1'b0;
      end
    end
  end

  // Results decide in their arrival cycle, FEEDBACK_DEPTH after the feedback input. The model decides
  // at the feedback input and checks the port PortDelay later, so errors in the arrival cycles are
  // excluded by the clean flag below.
  assign expect_fire = usable && (due.kind == KIND_RESET
      || ((result_state_i == STATE_EXCITED || leaked) && 32'(rounds_q) <= 32'(retry_limit_i)));

  // Rounds and plain slots on their way to the port. A plain slot is due whatever errors come.
  typedef struct packed {
    logic   valid;
    logic   plain;
    logic   usable;
    pulse_e pulse;
    logic   expect_fire;
    logic   shelved;
    logic   clean;
  } pending_t;

  pending_t [PortDelay-1:0] pending_q;
  logic     [PortDelay-1:0] dirty_q;
  pending_t                 at_port;

  assign at_port = pending_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      dirty_q   <= '0;
    end else begin
      for (int d = 0; d + 1 < PortDelay; d++) begin
        // a flush removes every trigger that is not yet in its port cycle
        pending_q[d] <= halt_i ? '0 : pending_q[d+1];
        dirty_q[d]   <= dirty_q[d+1] || error_now || halt_i || restart_i;
      end
      pending_q[PortDelay-1].valid <= (deciding || plain_slot) && !halt_i;
      pending_q[PortDelay-1].plain <= plain_slot;
      pending_q[PortDelay-1].usable <= usable || plain_slot;
      pending_q[PortDelay-1].pulse <= pulse;
      pending_q[PortDelay-1].expect_fire <= plain_slot || (expect_fire && clean_q && !error_now);
      pending_q[PortDelay-1].shelved <= due.shelved;
      pending_q[PortDelay-1].clean <= clean_q && !error_now;
      dirty_q[PortDelay-1] <= error_now || halt_i || restart_i;
    end
  end

  // Herald shelves. A round that fires with heralding on puts the shelve of its herald on the port
  // two cycles after its trigger (pulse slot and settle 0, taken as 1). A shot error found in any
  // cycle after the decision and before the shelve's port cycle withholds it, and a flush cancels it.
  localparam int unsigned ShelveDelay = PortDelay + 2;

  logic [ShelveDelay-1:0] shelve_q;
  logic [ShelveDelay-1:0] shelve_dirty_q;
  logic                   shelve_due;

  assign shelve_due = shelve_q[0] && !shelve_dirty_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shelve_q <= '0;
      shelve_dirty_q <= '0;
    end else begin
      for (int d = 0; d + 1 < ShelveDelay; d++) begin
        shelve_q[d] <= shelve_q[d+1] && !halt_i;
        shelve_dirty_q[d] <= shelve_dirty_q[d+1] || error_now;
      end
      shelve_q[ShelveDelay-1] <= deciding && expect_fire && clean_q && !error_now
          && herald_enable_i && due.shelved && !halt_i;
      shelve_dirty_q[ShelveDelay-1] <= 1'b0;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // a trigger at the port comes exactly FEEDBACK_LATENCY after a usable deciding window or the
      // window of a plain measure with the LRU flag
      if (drive_valid) begin
        a_trigger_timing : assert ((at_port.valid && at_port.usable) || shelve_due);
        a_trigger_branch : assert (drive_pulse
                                   == (shelve_due ? shelve_pulse_i : pulse_id(at_port.pulse)));
        a_trigger_phase : assert (!drive_phase_reset);
      end
      // a herald shelve is on the port in its cycle unless an error came first, and never with a
      // trigger
      if (shelve_due) begin
        a_shelve_sent : assert (drive_valid);
        a_shelve_alone : assert (!at_port.valid);
      end
      // every plain slot, and every clean round that decides to pulse, reaches the port then
      if (at_port.valid && at_port.expect_fire && (at_port.plain || !dirty_q[0])) begin
        a_trigger_sent : assert (drive_valid);
      end
    end
  end

  // Depletion triggers. Bit k of port_line_q is a trigger due on the readout port k cycles from
  // now, placed at the request in E + depletion_delay with E the window's last word. A flush in h
  // keeps the trigger of h and drops all later ones.
  localparam int unsigned PortLine = WINDOW_LEAD + MaxLength - 1 + DEPLETION_DELAY_MAX;

  logic [        PortLine-1:0] port_line_q;
  logic [$clog2(PortLine)-1:0] port_at;
  logic [        PortLine-1:0] port_line_later;
  logic                        flagged;
  logic                        report_q;

  assign flagged = win_req && win_deplete && !halt_i;
  assign port_at = $bits(port_at)'(WINDOW_LEAD) + $bits(port_at)'(win_req_data.length)
      - $bits(port_at)'(2) + $bits(port_at)'(depletion_delay_i);
  assign port_line_later = port_line_q >> port_at;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i) begin
      port_line_q <= '0;
    end else begin
      port_line_q <= port_line_q >> 1;
      if (flagged) begin
        port_line_q[port_at] <= 1'b1;
      end
    end
    report_q <= rst_ni && readout_valid && !readout_ready_i && !halt_i;
  end

  always_comb begin
    if (rst_ni) begin
      // every window of a measure with the flag asks for a trigger, heralds included
      if (win_req) begin
        a_deplete_flag : assert (win_deplete == accepted_deplete_q);
        a_shelved_tag : assert (win_req_data.tag.shelved == accepted_shelve_q);
      end
      // no two windows of the qubit share a port cycle, so the line holds every trigger
      if (flagged) begin
        a_depletion_distinct : assert (!port_line_later[1]);
      end
      a_depletion_port : assert (readout_valid == port_line_q[0]);
      if (readout_valid) begin
        a_depletion_pulse : assert (readout_pulse == depletion_pulse_i);
      end
      a_depletion_fault : assert (readout_fault == report_q);
    end
  end

`ifndef FV_NO_HELPERS
  // Helper invariants for induction. The engine's in-flight list holds exactly the windows that are
  // scheduled, requested or crossing the feedback network, a deciding window belongs to a reset that
  // is still open, and a clean reset has the engine's attempts equal to the model's rounds.
  localparam int unsigned Slots = MEAS_INFLIGHT;
  localparam int unsigned DueToResult = ENGINE_REQ_DEPTH + WINDOW_LEAD + RESULT_LATENCY - 1;

  // Windows that left the schedule d + 1 cycles ago, with their result at the feedback input
  typedef struct packed {
    logic valid;
    kind_e kind;
    logic lru;
    logic shelved;
    meas_tag_t tag;
    logic delivered;
    qstate_e state;
    logic adc_fault;
  } passed_t;

  passed_t [FEEDBACK_DEPTH-1:0] passed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i) begin
      passed_q <= '0;
    end else begin
      passed_q <= {passed_q[FEEDBACK_DEPTH-2:0],
                   passed_t'{due.valid, due.kind, due.lru, due.shelved, due.tag, feed_valid,
                             result_state_i, result_adc_i}};
    end
  end

  // The newest entry may still sit in the list's write register
  logic [11:0] offset    [Slots];
  logic [ 1:0] slot_kind [Slots];
  logic        slot_lru  [Slots];
  meas_tag_t   slot_tag  [Slots];
  logic [31:0] scheduled;
  logic        deciding_passed;
  logic [31:0] lead_length;
  logic        deferred_pending;

  assign lead_length = SHELVE_LEAD_MIN + 32'(shelve_long_i);
  assign deferred_pending = u_engine.lead_pending_q && !u_engine.lead_herald_q;

  always_comb begin
    scheduled = '0;
    for (int d = 0; d < ScheduleDepth; d++) begin
      scheduled += 32'(schedule_q[d].valid);
    end
    deciding_passed = 1'b0;
    for (int d = 0; d < FEEDBACK_DEPTH; d++) begin
      scheduled += 32'(passed_q[d].valid);
      deciding_passed |= passed_q[d].valid && passed_q[d].kind != KIND_PLAIN;
    end
    for (int j = 0; j < Slots; j++) begin
      int unsigned slot;
      slot = (32'(u_engine.u_inflight.read_pointer_q) + j) % Slots;
      if (u_engine.u_inflight.write_q && 32'(u_engine.u_inflight.write_slot_q) == slot) begin
        offset[j] = u_engine.u_inflight.write_entry_q.due + 12'd1 - now_q;
        slot_kind[j] = 2'(u_engine.u_inflight.write_entry_q.window.kind);
        slot_lru[j] = u_engine.u_inflight.write_entry_q.window.lru;
        slot_tag[j] = u_engine.u_inflight.write_entry_q.window.tag;
      end else begin
        offset[j] = u_engine.u_inflight.list_q[slot].due + 12'd1 - now_q;
        slot_kind[j] = 2'(u_engine.u_inflight.list_q[slot].window.kind);
        slot_lru[j] = u_engine.u_inflight.list_q[slot].window.lru;
        slot_tag[j] = u_engine.u_inflight.list_q[slot].window.tag;
      end
    end
  end

  // Trigger pipeline of the engine and the drive channel, by the model's pulse
  logic [2:0] engine_pulse_at_fire;

  assign engine_pulse_at_fire = 3'(u_engine.fire_pulse_q);

  // The engine's view of each shelve in the line: it fired the round if no error came up to its
  // decision, FEEDBACK_DEPTH after the model's, and it requested the shelve if none came before
  // the request's cycle
  localparam int unsigned FireIndex = ShelveDelay - FEEDBACK_DEPTH;
  localparam int unsigned RecordDelay = ENGINE_DEPTH + DRIVE_DEPTH + 2;

  logic [ShelveDelay-1:0] shelve_fired_q;
  logic                   shelve_sent_q;
  logic [ShelveDelay-1:0] shelve_engine;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shelve_fired_q <= '0;
      shelve_sent_q <= 1'b0;
    end else begin
      for (int d = 0; d + 1 < ShelveDelay; d++) begin
        shelve_fired_q[d] <= shelve_fired_q[d+1] && !(error_now && d + 1 >= FireIndex);
      end
      shelve_fired_q[ShelveDelay-1] <= 1'b1;
      shelve_sent_q <= shelve_q[DRIVE_DEPTH] && !shelve_dirty_q[DRIVE_DEPTH] && !halt_i;
    end
  end

  assign shelve_engine = shelve_q & shelve_fired_q;

  always_comb begin
    if (rst_ni) begin
      h_halted : assert (halted_q == u_engine.halted_q);
      if (halted_q) begin
        h_halted_quiet : assert (u_engine.u_inflight.count_q == '0 && !u_engine.win_req_o
                                 && !u_engine.u_inflight.write_q && !u_engine.reset_active_q
                                 && !u_engine.herald_pending_q && !u_engine.herald_point_q
                                 && !u_engine.lead_pending_q && !u_engine.lead_issue_q
                                 && u_engine.shelve_point_q == '0 && !u_engine.shelve_stage_q
                                 && shelve_q == '0);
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
          if (j + 1 == 32'(u_engine.u_inflight.count_q) && u_engine.win_req_o) begin
            assert (32'(offset[j]) == 32'(insert_at) + 1 + FEEDBACK_DEPTH
                    && slot_tag[j] == win_req_data.tag && slot_kind[j] == 2'(issue_kind)
                    && (issue_kind != KIND_PLAIN || slot_lru[j] == accepted_lru_q));
          end else if (32'(offset[j]) >= FEEDBACK_DEPTH) begin
            assert (32'(offset[j]) < ScheduleDepth + FEEDBACK_DEPTH
                    && schedule_q[offset[j]-FEEDBACK_DEPTH].valid
                    && schedule_q[offset[j]-FEEDBACK_DEPTH].tag == slot_tag[j]
                    && 2'(schedule_q[offset[j]-FEEDBACK_DEPTH].kind) == slot_kind[j]
                    && (slot_kind[j] != 2'd0
                        || schedule_q[offset[j]-FEEDBACK_DEPTH].lru == slot_lru[j]));
          end else begin
            assert (passed_q[FEEDBACK_DEPTH-1-offset[j]].valid
                    && passed_q[FEEDBACK_DEPTH-1-offset[j]].tag == slot_tag[j]
                    && 2'(passed_q[FEEDBACK_DEPTH-1-offset[j]].kind) == slot_kind[j]
                    && (slot_kind[j] != 2'd0
                        || passed_q[FEEDBACK_DEPTH-1-offset[j]].lru == slot_lru[j]));
          end
          if (j > 0) begin
            assert (32'(offset[j]) >= 32'(offset[j-1]) + MIN_WINDOW);
          end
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
          if (slot_kind[j] != 2'd0) begin
            assert (reset_on_q && u_engine.reset_active_q && u_engine.finish_timer_q == '0
                    && j + 1 == 32'(u_engine.u_inflight.count_q) && !deferred_pending
                    && (slot_kind[j] == 2'd1 || (slot_kind[j] == 2'd2 && herald_enable_i)));
            assert ((slot_kind[j] == 2'd1) == (u_engine.attempts_q == '0));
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

      // the windows of a reset carry its LRU and SHELVE flags, which the engine keeps apart, and
      // every window's tag carries its shelved flag
      for (int d = 0; d < ScheduleDepth; d++) begin
        if (schedule_q[d].valid && schedule_q[d].kind != KIND_PLAIN) begin
          assert (schedule_q[d].lru == accepted_lru_q && schedule_q[d].shelved == accepted_shelve_q);
        end
        if (schedule_q[d].valid) begin
          assert (schedule_q[d].tag.shelved == schedule_q[d].shelved);
        end
      end
      for (int d = 0; d < FEEDBACK_DEPTH; d++) begin
        if (passed_q[d].valid && passed_q[d].kind != KIND_PLAIN) begin
          assert (passed_q[d].lru == accepted_lru_q && passed_q[d].shelved == accepted_shelve_q);
        end
        if (passed_q[d].valid) begin
          assert (passed_q[d].tag.shelved == passed_q[d].shelved);
        end
      end

      // results crossing the network are those the model saw at its input
      for (int d = 0; d < FEEDBACK_DEPTH; d++) begin
        assert (u_feedback.stage_valid_q[d][0] == (passed_q[d].valid && passed_q[d].delivered));
        if (u_feedback.stage_valid_q[d][0]) begin
          assert (u_feedback.stage_result_q[d][0].tag == passed_q[d].tag
                  && u_feedback.stage_result_q[d][0].state == passed_q[d].state
                  && u_feedback.stage_result_q[d][0].adc_fault == passed_q[d].adc_fault);
        end
        assert (pending_q[PortDelay-1-d].valid
                == (passed_q[d].valid && (passed_q[d].kind != KIND_PLAIN || passed_q[d].lru)));
        assert (result_fault_q[FEEDBACK_DEPTH-1-d]
                == (passed_q[d].valid && (!passed_q[d].delivered || passed_q[d].adc_fault)));
        // until the engine decides a round, its attempts lag the model's rounds by the model's
        // decision, or the engine has seen the error that kept the model from firing
        if (pending_q[PortDelay-1-d].valid && !pending_q[PortDelay-1-d].plain
            && u_engine.reset_active_q && u_engine.finish_timer_q == '0) begin
          assert (u_engine.error_q
                  == (!pending_q[PortDelay-1-d].clean || dirty_q[PortDelay-1-d]));
          if (pending_q[PortDelay-1-d].clean) begin
            assert (32'(u_engine.attempts_q) + 32'(pending_q[PortDelay-1-d].expect_fire)
                    == 32'(rounds_q));
            assert (pending_q[PortDelay-1-d].expect_fire
                    == (pending_q[PortDelay-1-d].usable
                        && (passed_q[d].kind == KIND_RESET
                            || ((passed_q[d].state == STATE_EXCITED
                                 || (passed_q[d].state == STATE_LEAKAGE && passed_q[d].lru))
                                && 32'(u_engine.attempts_q) <= 32'(retry_limit_i)))));
          end
        end
        // a round that is still expected to fire has met no error since the model decided it
        if (pending_q[PortDelay-1-d].valid && !pending_q[PortDelay-1-d].plain
            && pending_q[PortDelay-1-d].expect_fire && !dirty_q[PortDelay-1-d]) begin
          assert (clean_q);
        end
        if (pending_q[PortDelay-1-d].valid && !pending_q[PortDelay-1-d].plain
            && pending_q[PortDelay-1-d].expect_fire) begin
          assert (passed_q[d].kind == KIND_RESET
                  || pending_q[PortDelay-1-d].pulse != PULSE_IDENTITY);
        end
        if (pending_q[PortDelay-1-d].valid) begin
          assert (pending_q[PortDelay-1-d].plain == (passed_q[d].kind == KIND_PLAIN)
                  && pending_q[PortDelay-1-d].shelved == passed_q[d].shelved);
          if (pending_q[PortDelay-1-d].plain) begin
            assert (pending_q[PortDelay-1-d].usable && pending_q[PortDelay-1-d].expect_fire);
          end else begin
            assert (pending_q[PortDelay-1-d].usable
                    == (passed_q[d].delivered && !passed_q[d].adc_fault
                        && (passed_q[d].state == STATE_GROUND || passed_q[d].state == STATE_EXCITED
                            || (passed_q[d].state == STATE_LEAKAGE && passed_q[d].lru))));
          end
          assert (pending_q[PortDelay-1-d].pulse
                  == (passed_q[d].delivered && passed_q[d].state == STATE_LEAKAGE ? PULSE_LRU
                      : !(!pending_q[PortDelay-1-d].plain && passed_q[d].state == STATE_EXCITED)
                      ? PULSE_IDENTITY : passed_q[d].shelved ? PULSE_SHELVED_PI : PULSE_PI));
        end
      end

      for (int d = 0; d < PortDelay; d++) begin
        if (pending_q[d].valid && pending_q[d].expect_fire) begin
          assert (pending_q[d].usable);
        end
        if (pending_q[d].valid && pending_q[d].plain) begin
          assert (pending_q[d].usable && pending_q[d].expect_fire);
        end
        if (pending_q[d].valid
            && (pending_q[d].pulse == PULSE_PI || pending_q[d].pulse == PULSE_SHELVED_PI)) begin
          assert (!pending_q[d].plain);
        end
      end

      // after the decision the trigger moves through the engine's two stages and the drive channel
      if (u_engine.fire_q) begin
        h_fire : assert (pending_q[PortDelay-FEEDBACK_DEPTH-1].valid
                         && pending_q[PortDelay-FEEDBACK_DEPTH-1].usable
                         && engine_pulse_at_fire == 3'(pending_q[PortDelay-FEEDBACK_DEPTH-1].pulse)
                         && u_engine.fire_slot_q == pending_q[PortDelay-FEEDBACK_DEPTH-1].plain);
      end
      if (pending_q[PortDelay-FEEDBACK_DEPTH-1].valid
          && pending_q[PortDelay-FEEDBACK_DEPTH-1].expect_fire
          && (pending_q[PortDelay-FEEDBACK_DEPTH-1].plain
              || !dirty_q[PortDelay-FEEDBACK_DEPTH-1])) begin
        h_fired : assert (u_engine.fire_q);
      end
      // and a round fires only where the model expected it, since a shelve follows every one
      if (u_engine.fire_q && !u_engine.fire_slot_q) begin
        h_fire_expected : assert (pending_q[PortDelay-FEEDBACK_DEPTH-1].expect_fire);
      end
      if (reset_on_q && u_engine.reset_active_q && u_engine.finish_timer_q == '0 && !clean_q
          && !deciding_passed) begin
        h_unclean : assert (u_engine.error_q);
      end
      if (trig_valid && !(shelve_q[DRIVE_DEPTH] && !shelve_dirty_q[DRIVE_DEPTH])) begin
        h_trigger : assert (pending_q[DRIVE_DEPTH].valid && pending_q[DRIVE_DEPTH].usable
                            && trig.pulse == pulse_id(pending_q[DRIVE_DEPTH].pulse)
                            && !trig.phase_reset
                            && u_engine.trig_pulse_q == 3'(pending_q[DRIVE_DEPTH].pulse));
      end
      if (pending_q[DRIVE_DEPTH].valid && pending_q[DRIVE_DEPTH].expect_fire
          && (pending_q[DRIVE_DEPTH].plain || !dirty_q[DRIVE_DEPTH])) begin
        h_triggered : assert (trig_valid);
      end
      for (int d = 0; d + 1 < DRIVE_DEPTH; d++) begin
        if (u_drive.stage_valid_q[d][0] && !(shelve_q[DRIVE_DEPTH-1-d] && shelve_sent_q)) begin
          assert (pending_q[DRIVE_DEPTH-1-d].valid && pending_q[DRIVE_DEPTH-1-d].usable
                  && !u_drive.stage_collision_q[d][0] && u_drive.stage_engine_q[d][0]
                  && u_drive.stage_request_q[d][0].pulse
                     == pulse_id(pending_q[DRIVE_DEPTH-1-d].pulse)
                  && !u_drive.stage_request_q[d][0].phase_reset);
        end
        if (pending_q[DRIVE_DEPTH-1-d].valid && pending_q[DRIVE_DEPTH-1-d].expect_fire
            && (pending_q[DRIVE_DEPTH-1-d].plain || !dirty_q[DRIVE_DEPTH-1-d])) begin
          assert (u_drive.stage_valid_q[d][0]);
        end
      end

      // the reset's decision state
      if (u_engine.herald_pending_q || u_engine.herald_point_q) begin
        h_herald : assert (reset_on_q && herald_enable_i && u_engine.attempts_q != '0
                           && u_engine.reset_active_q && u_engine.finish_timer_q == '0
                           && u_engine.u_inflight.count_q == '0 && !u_engine.win_req_o
                           && u_engine.hold_q == '0
                           && !(u_engine.herald_pending_q && u_engine.herald_point_q)
                           && !u_engine.lead_pending_q);
      end
      if (reset_on_q && clean_q && u_engine.reset_active_q && u_engine.finish_timer_q == '0) begin
        h_clean : assert (!u_engine.error_q
                          && 32'(u_engine.attempts_q) + 32'(deciding_passed) == 32'(rounds_q)
                          && 32'(rounds_q) <= 32'(retry_limit_i) + 1);
      end
      if (u_engine.reset_active_q) begin
        h_reset_on : assert (reset_on_q && 32'(u_engine.attempts_q) <= 32'(retry_limit_i) + 1
                             && u_engine.reset_lru_q == accepted_lru_q && accepted_reset_q
                             && u_engine.reset_tag_q.shelved == accepted_shelve_q);
      end
      if (u_engine.meas_ready_q) begin
        h_ready : assert (!u_engine.reset_active_q && !u_engine.halted_q && !u_engine.win_req_o
                          && !u_engine.lead_pending_q
                          && u_engine.hold_q == '0
                          && 32'(u_engine.u_inflight.count_q) < Slots);
      end
      if (u_engine.finish_timer_q != '0) begin
        h_finish : assert (u_engine.reset_active_q && u_engine.u_inflight.count_q == '0
                           && !u_engine.win_req_o && !u_engine.herald_pending_q
                           && !u_engine.herald_point_q && !u_engine.lead_pending_q
                           && u_engine.shelve_point_q == '0
                           && (shelve_q & shelve_fired_q) == '0);
      end

      // a shelved window waits out the lead with nothing else to issue, the lane's window with the
      // flags of its measure and a herald's with its reset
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
        h_deferred : assert (32'(u_engine.deferred_length_q) == MIN_WINDOW
                             && u_engine.deferred_window_q.kind
                                == (accepted_reset_q ? WINDOW_RESET : WINDOW_PLAIN)
                             && u_engine.deferred_window_q.lru == accepted_lru_q
                             && u_engine.deferred_window_q.tag.shelved
                             && !u_engine.deferred_window_q.tag.herald
                             && u_engine.deferred_deplete_q == accepted_deplete_q
                             && (!accepted_reset_q || (u_engine.attempts_q == '0 && rounds_q == '0))
                             && u_engine.reset_active_q == accepted_reset_q
                             && 32'(u_engine.hold_q) == 32'(u_engine.deferred_length_q)
                                + (u_engine.lead_issue_q ? 0 : 32'(u_engine.lead_wait_q) + 1)
                             && 32'(u_engine.u_inflight.count_q) < Slots
                             && shelve_q == '0);
      end

      // once the reset's first result has fired, only its herald windows are in flight
      if (u_engine.reset_active_q && u_engine.attempts_q != '0) begin
        h_after_first : assert (u_engine.u_inflight.count_q <= 1
                                && (u_engine.u_inflight.count_q == '0 || slot_kind[0] == 2'd2));
      end
      // with pulse slot and settle 0 the herald point follows the decision at once
      h_herald_next : assert (u_engine.pulse_slot_q == '0 && u_engine.settle_q == '0
                              && u_engine.herald_next_cycle_q && !u_engine.herald_pending_q);
      if (u_engine.lead_pending_q && u_engine.lead_herald_q) begin
        h_lead_herald : assert (reset_on_q && herald_enable_i && u_engine.attempts_q != '0
                                && u_engine.u_inflight.count_q == '0 && u_engine.hold_q == '0);
      end

      // decisions of resets are a round apart, so the next deciding window is still far off
      for (int e = 0; e < PortDelay; e++) begin
        if (pending_q[e].valid && !pending_q[e].plain) begin
          for (int p = 0; p < ScheduleDepth; p++) begin
            if (p < e + ScheduleDepth - PortDelay && schedule_q[p].valid) begin
              assert (schedule_q[p].kind == KIND_PLAIN);
            end
          end
          for (int f = 0; f < FEEDBACK_DEPTH; f++) begin
            if (passed_q[f].valid) begin
              assert (passed_q[f].kind == KIND_PLAIN || f + e + 1 == PortDelay);
            end
          end
        end
      end

      // each shelve in the line follows the engine's herald point, lead and shelve stages, and the
      // engine's error flag holds the errors that the line has seen since the decision
      h_shelve_single : assert ((shelve_q & (shelve_q - 1'b1)) == '0);
      for (int d = 0; d < ShelveDelay; d++) begin
        if (shelve_q[d]) begin
          if (d >= FireIndex) begin
            assert (shelve_fired_q[d] == !shelve_dirty_q[d]);
          end else if (!shelve_dirty_q[d]) begin
            assert (shelve_fired_q[d]);
          end
          // a round that the engine did not fire was its final decision, and the reset record
          // follows it
          if (d < FireIndex && d > 0 && !shelve_fired_q[d]) begin
            assert (u_engine.reset_active_q
                    && 32'(u_engine.finish_timer_q) + FireIndex == 32'(d) + RecordDelay);
          end
        end
        // Until the engine decides the round, and after it if the round fired, the reset is open
        // and nothing else decides or triggers. The window of the round crosses the network until
        // the engine decides, and after that only the herald window may be in flight, requested
        // after the lead. A round that did not fire ends the reset, and its shelve is withheld.
        if (shelve_q[d] && (shelve_fired_q[d] || d >= FireIndex)) begin
          assert (reset_on_q && accepted_shelve_q && herald_enable_i && rounds_q != '0
                  && u_engine.reset_tag_q.shelved && u_engine.reset_active_q
                  && u_engine.finish_timer_q == '0);
          if (d < FireIndex) begin
            assert (u_engine.error_q == shelve_dirty_q[d] && u_engine.attempts_q == rounds_q);
          end
          for (int e = 0; e < PortDelay; e++) begin
            if (e + 2 != d) begin
              assert (!pending_q[e].valid || pending_q[e].plain);
            end
          end
          for (int e = 0; e < FEEDBACK_DEPTH; e++) begin
            if (e + d != ShelveDelay - 1) begin
              assert (!passed_q[e].valid);
            end
          end
          for (int e = 0; e < ScheduleDepth - ShelveDelay; e++) begin
            assert (!schedule_q[e].valid);
          end
          if (d >= FireIndex) begin
            assert (u_engine.u_inflight.count_q == 1 && !u_engine.win_req_o);
          end else if (32'(d) + lead_length > FireIndex - 2) begin
            assert (u_engine.u_inflight.count_q == '0 && !u_engine.win_req_o);
          end else begin
            assert (u_engine.u_inflight.count_q == 1 && slot_kind[0] == 2'd2
                    && 32'(offset[0]) + FireIndex
                       == WINDOW_LEAD + MIN_WINDOW - 1 + RESULT_LATENCY + 32'(d) + lead_length + 2);
          end
        end
        // the shelve and the trigger of a round are placed together, two cycles apart
        if (d >= 2) begin
          assert (shelve_q[d] == (pending_q[d-2].valid && !pending_q[d-2].plain
                                  && pending_q[d-2].expect_fire && herald_enable_i
                                  && pending_q[d-2].shelved));
          if (shelve_q[d]) begin
            assert (dirty_q[d-2] == shelve_dirty_q[d]);
          end
        end
      end
      h_shelve_herald_point : assert ((u_engine.herald_point_q && u_engine.reset_tag_q.shelved)
                                      == shelve_engine[FireIndex-1]);
      h_shelve_point : assert (u_engine.shelve_point_q
                               == {shelve_engine[FireIndex-3], shelve_engine[FireIndex-2]});
      h_shelve_lead : assert ((u_engine.lead_pending_q && u_engine.lead_herald_q)
                              == (shelve_engine[FireIndex-2]
                                  || (lead_length == 2 && shelve_engine[FireIndex-3])));
      h_shelve_lead_issue : assert ((u_engine.lead_issue_q && u_engine.lead_herald_q)
                                    == shelve_engine[FireIndex-1-lead_length]);
      // 4 is the engine's code for a shelve in its pulse select
      h_shelve_request : assert ((shelve_q[DRIVE_DEPTH] && !shelve_dirty_q[DRIVE_DEPTH])
                                 == (trig_valid && u_engine.trig_pulse_q == 3'd4));
      if (shelve_q[DRIVE_DEPTH] && !shelve_dirty_q[DRIVE_DEPTH]) begin
        h_shelve_pulse : assert (trig.pulse == shelve_pulse_i && !trig.phase_reset
                                 && !pending_q[DRIVE_DEPTH].valid);
      end
      h_shelve_stage : assert (u_engine.shelve_stage_q == (shelve_q[DRIVE_DEPTH-1] && shelve_sent_q));
      if (shelve_q[DRIVE_DEPTH-1] && shelve_sent_q) begin
        h_shelve_channel : assert (u_drive.stage_valid_q[0][0] && u_drive.stage_engine_q[0][0]
                                   && !u_drive.stage_collision_q[0][0]
                                   && u_drive.stage_request_q[0][0].pulse == shelve_pulse_i
                                   && !u_drive.stage_request_q[0][0].phase_reset
                                   && !pending_q[DRIVE_DEPTH-1].valid);
      end
      if (shelve_sent_q) begin
        h_shelve_sent : assert (shelve_q[DRIVE_DEPTH-1]);
      end
    end
  end

  // A queue entry of the readout channel is due two cycles before its window's last word, and
  // its window sits in the schedule at the entry's distance plus QueueBase. The insert stage holds
  // the window whose last word comes next cycle. Beyond the delay the model's line holds the insert
  // stage and then the queue by distance.
  localparam int unsigned QueueBase = PathDelay + 2;
  localparam int unsigned QueueSlots = 2;
  localparam int unsigned Beyond = MaxLength + 2;

  logic [        11:0] queue_offset [QueueSlots];
  logic [QueueSlots-1:0] queued;
  logic [    Beyond-1:0] beyond;
  logic [  PortLine-1:0] expected_line;
  logic                  read_slot;

  always_comb begin
    read_slot = u_readout.g_qubit[0].read_pointer_q;
    beyond = '0;
    beyond[0] = u_readout.g_qubit[0].insert_q;
    for (int e = 0; e < QueueSlots; e++) begin
      queued[e] = u_readout.g_qubit[0].entry_valid_q[e];
      queue_offset[e] = u_readout.g_qubit[0].entry_due_q[e] - now_q;
      if (queued[e] && 32'(queue_offset[e]) <= MaxLength) begin
        beyond[32'(queue_offset[e])+1] = 1'b1;
      end
    end
    expected_line = PortLine'(u_readout.g_qubit[0].line_q)
        | (PortLine'(beyond) << (32'(depletion_delay_i) + 1));
  end

  always_comb begin
    if (rst_ni) begin
      h_line : assert (port_line_q == expected_line);
      h_line_range : assert ((u_readout.g_qubit[0].line_q >> depletion_delay_i) <= 1);
      if (u_readout.g_qubit[0].insert_q) begin
        h_insert_delay : assert (u_readout.g_qubit[0].insert_delay_q == depletion_delay_i);
      end
      h_insert : assert (u_readout.g_qubit[0].insert_q
                         == (schedule_q[QueueBase-1].valid && schedule_q[QueueBase-1].deplete));
      for (int e = 0; e < QueueSlots; e++) begin
        if (queued[e]) begin
          assert (32'(queue_offset[e]) <= MaxLength
                  && schedule_q[32'(queue_offset[e])+QueueBase].valid
                  && schedule_q[32'(queue_offset[e])+QueueBase].deplete);
        end
      end
      for (int d = QueueBase; d < ScheduleDepth; d++) begin
        if (schedule_q[d].valid && schedule_q[d].deplete) begin
          assert ((queued[0] && 32'(queue_offset[0]) + QueueBase == d)
                  || (queued[1] && 32'(queue_offset[1]) + QueueBase == d));
        end
      end
      // valid entries start at the read pointer and end before the write pointer
      if (queued[!read_slot]) begin
        h_queue_full : assert (queued[read_slot]
                               && u_readout.g_qubit[0].write_pointer_q == read_slot
                               && queue_offset[read_slot] < queue_offset[!read_slot]);
      end else if (queued[read_slot]) begin
        h_queue_one : assert (u_readout.g_qubit[0].write_pointer_q != read_slot);
      end else begin
        h_queue_empty : assert (u_readout.g_qubit[0].write_pointer_q == read_slot);
      end
      if (u_readout.g_qubit[0].line_q[0]) begin
        h_port_pulse : assert (u_readout.g_qubit[0].pulse_q == depletion_pulse_i);
      end
      // windows in flight carry the flag of their measure
      for (int d = 0; d < ScheduleDepth; d++) begin
        if (schedule_q[d].valid && schedule_q[d].kind != KIND_PLAIN) begin
          assert (schedule_q[d].deplete == accepted_deplete_q);
        end
      end
      if (u_engine.reset_active_q) begin
        h_reset_deplete : assert (u_engine.reset_deplete_q == accepted_deplete_q);
      end
    end
  end
`endif

  // Reach: the trigger of a herald round, a first round with the identity pulse, the lru pulse of a
  // herald round and both pulses of plain slots, and depletion triggers of a herald window, dropped
  // by a low ready, on the port in a halt's cycle and two at once in the line. For shelving the
  // shelved_pi pulse of a first and a herald round, the second herald's shelve, and a shelve whose
  // first error comes in the cycle before its request, in its request cycle or in the cycle before
  // its port cycle.
  //
  // A reach run sets REACH and lets abc's bmc3 find the first step in which the cover holds, one
  // cover at a time. smtbmc's cover mode needed over half an hour for the herald round covers once
  // the readout channel joined the harness.
`define FV_REACH(index, name, condition) \
  if (REACH == 0) begin \
    name : cover (condition); \
  end else if (REACH == index) begin \
    name``_reach : assert (!(condition)); \
  end

  always_comb begin
    if (rst_ni) begin
      `FV_REACH(1, c_depletion_herald, win_req && win_deplete && win_req_data.tag.herald)
      `FV_REACH(2, c_depletion_dropped, readout_valid && !readout_ready_i)
      `FV_REACH(3, c_depletion_flush_port, readout_valid && halt_i)
      `FV_REACH(4, c_depletion_two, (port_line_q & (port_line_q - 1'b1)) != '0)
      `FV_REACH(5, c_retry, drive_valid && rounds_q == 3'd2 && drive_pulse == pi_pulse_i)
      `FV_REACH(6, c_identity, drive_valid && !at_port.plain && drive_pulse == identity_pulse_i)
      `FV_REACH(7, c_lru_retry, drive_valid && rounds_q == 3'd2 && drive_pulse == lru_pulse_i)
      `FV_REACH(8, c_lru_plain, drive_valid && at_port.plain && drive_pulse == lru_pulse_i)
      `FV_REACH(9, c_lru_plain_identity,
                drive_valid && at_port.plain && drive_pulse == identity_pulse_i)
      `FV_REACH(10, c_shelved_pi, drive_valid && rounds_q == 3'd1 && drive_pulse == shelved_pi_pulse_i)
      `FV_REACH(11, c_shelved_retry,
                drive_valid && rounds_q == 3'd2 && drive_pulse == shelved_pi_pulse_i)
      `FV_REACH(12, c_herald_shelve, drive_valid && rounds_q == 3'd2 && drive_pulse == shelve_pulse_i)
      `FV_REACH(13, c_shelve_withheld, shelve_q[3] && !shelve_dirty_q[3] && error_now)
      `FV_REACH(14, c_shelve_cancelled, shelve_q[1] && !shelve_dirty_q[1] && error_now)
      `FV_REACH(15, c_shelve_request_error, shelve_q[2] && !shelve_dirty_q[2] && error_now)
    end
  end

`undef FV_REACH

endmodule
