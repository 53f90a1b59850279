// Causes and records of a reset engine.
//
// We keep the causes of the current shot and build every record of the qubit, at most one per
// cycle. A plain measure's record goes out the cycle after its result, but one with the LRU flag
// waits for the drive channel's report on its slot trigger. Records keep the order of their
// windows, so a plain record that falls due while an LRU record still waits joins it in a short
// queue and follows it in the next cycle.

`include "aq_assert.svh"

module aq_engine_records
  import aq_pkg::*;
#(
    parameter int unsigned QUBIT = 0
) (
    input  logic         clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  time_t        now_i,
    input  shot_t        shot_i,
    input  logic         halted_i,
    input  logic         halt_now_i,
    input  logic         restart_i,
    input  logic         clear_i,
    input  logic         shot_start_i,
    input  logic         shot_end_i,
    // causes found in this cycle, events with exhausted
    input  cause_t       errors_i,
    input  cause_t       events_i,
    // reset record, the reset fields only
    input  logic         reset_record_i,
    // verilator lint_off UNUSEDSIGNAL // kind, qubit, shot, causes and discard are filled in here
    input  record_desc_t reset_record_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         reset_gave_up_i,
    // plain measure at its result, with timestamp, state, I and Q
    input  logic         measure_done_i,
    input  logic         measure_lru_i,
    // verilator lint_off UNUSEDSIGNAL // the other fields are filled in here
    input  record_desc_t measure_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         slot_lru_taken_i,
    // outputs
    output logic         record_valid_o,
    output record_desc_t record_o,
    output logic         discard_event_o,
    output cause_t       cause_event_o,
    output cause_t       causes_o,
    output logic         pending_o
);

  // A plain LRU measure's record is built in the cycle of its trigger's drive report, SlotDelay
  // cycles after its result
  localparam int unsigned SlotDelay = ENGINE_DEPTH + DRIVE_DEPTH + 1;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueuePointerWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned MaxLruCount = 8;

  `AQ_STATIC_ASSERT(g_slot_delay, SlotDelay + 1 < 2 * MIN_WINDOW)
  `AQ_STATIC_ASSERT(g_queue_depth, QueueDepth == 2 ** QueuePointerWidth)
  `AQ_STATIC_ASSERT(g_lru_count_width, MaxLruCount < 2 ** LRU_COUNT_WIDTH)

  // Cause accumulator. It is also cleared at the end of a shot, after the shot error record has taken
  // what was left, because a run starts the lane without a shot start.
  cause_t       accumulated_q;
  cause_t       reported_q;
  cause_t       causes_now;
  cause_t       unreported;
  logic         record_valid_d;
  record_desc_t record_d;

  // Exhausted is found at a herald result, and no record can appear in that cycle, so it goes into
  // the accumulator without passing through the record select
  assign causes_now = accumulated_q | errors_i;
  assign unreported = causes_now & ~reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulated_q <= '0;
      reported_q <= '0;
    end else if (clear_i) begin
      accumulated_q <= '0;
      reported_q <= '0;
    end else if (shot_start_i && !halted_i) begin
      accumulated_q <= events_i;
      reported_q <= '0;
    end else if (shot_end_i && !halted_i) begin
      accumulated_q <= '0;
      reported_q <= '0;
    end else begin
      accumulated_q <= causes_now | events_i;
      if (record_valid_d) reported_q <= reported_q | record_d.causes;
    end
  end

  // Measure records waiting for their slot's report, or behind one that does
  typedef struct packed {
    time_t   timestamp;
    qstate_e state;
    iq_t     i;
    iq_t     q;
    logic    shelved;
  } measure_t;

  measure_t [       QueueDepth-1:0] queue_q;
  logic     [       QueueDepth-1:0] queue_lru_q;
  logic     [QueuePointerWidth-1:0] queue_write_q;
  logic     [QueuePointerWidth-1:0] queue_read_q;
  logic     [  QueueCountWidth-1:0] queue_count_q;
  logic     [        SlotDelay-1:0] slot_q;
  measure_t                         incoming;
  measure_t                         head;
  logic                             head_lru;
  logic                             queue_push;
  logic                             queue_take;
  logic                             measure_now;
  logic                             slot_due;
  logic                             deferred_due;

  assign incoming = '{
          timestamp: measure_desc_i.timestamp,
          state: measure_desc_i.state,
          i: measure_desc_i.i,
          q: measure_desc_i.q,
          shelved: measure_desc_i.shelved
      };
  assign head = queue_q[queue_read_q];
  assign head_lru = queue_lru_q[queue_read_q];
  assign queue_push = measure_done_i && (measure_lru_i || queue_count_q != '0);
  assign measure_now = measure_done_i && !measure_lru_i && queue_count_q == '0;
  assign slot_due = slot_q[SlotDelay-1];
  assign deferred_due = queue_count_q != '0 && !head_lru;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_count_q <= '0;
      slot_q <= '0;
    end else if (clear_i) begin
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_count_q <= '0;
      slot_q <= '0;
    end else begin
      slot_q <= {slot_q[SlotDelay-2:0], measure_done_i && measure_lru_i};
      if (queue_push) queue_write_q <= queue_write_q + 1'b1;
      if (queue_take) queue_read_q <= queue_read_q + 1'b1;
      queue_count_q <= queue_count_q + QueueCountWidth'(queue_push) - QueueCountWidth'(queue_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= incoming;
      queue_lru_q[queue_write_q] <= measure_lru_i;
    end
  end

  // Record select, at most one per cycle
  logic     shot_error_record;
  measure_t measure;

  assign shot_error_record = shot_end_i && !halted_i && unreported != '0;
  assign measure = (slot_due || deferred_due) ? head : incoming;

  always_comb begin
    record_valid_d = 1'b0;
    record_d = '0;
    record_d.qubit = qubit_id_t'(QUBIT);
    record_d.shot = shot_i;
    record_d.state = STATE_GROUND;
    record_d.herald_state = STATE_GROUND;
    queue_take = 1'b0;
    if (halt_now_i) begin
      record_valid_d = 1'b1;
      record_d.kind = REC_HALT;
      record_d.timestamp = now_i;
      record_d.causes = unreported;
      record_d.causes.halt = 1'b1;
      record_d.discard = 1'b1;
    end else if (restart_i) begin
      record_valid_d = 1'b0;
    end else if (reset_record_i) begin
      record_valid_d = 1'b1;
      record_d.kind = REC_RESET;
      record_d.timestamp = reset_record_desc_i.timestamp;
      record_d.state = reset_record_desc_i.state;
      record_d.i = reset_record_desc_i.i;
      record_d.q = reset_record_desc_i.q;
      record_d.herald_state = reset_record_desc_i.herald_state;
      record_d.attempts = reset_record_desc_i.attempts;
      record_d.leakage_seen = reset_record_desc_i.leakage_seen;
      record_d.heralded = reset_record_desc_i.heralded;
      record_d.lru_count = reset_record_desc_i.lru_count;
      record_d.shelved = reset_record_desc_i.shelved;
      record_d.causes = causes_now;
      record_d.discard = reset_gave_up_i || causes_now != '0;
    end else if (slot_due || deferred_due || measure_now) begin
      record_valid_d = 1'b1;
      queue_take = slot_due || deferred_due;
      record_d.kind = REC_MEASURE;
      record_d.timestamp = measure.timestamp;
      record_d.state = measure.state;
      record_d.i = measure.i;
      record_d.q = measure.q;
      record_d.lru_count = LRU_COUNT_WIDTH'(slot_due && slot_lru_taken_i);
      record_d.shelved = measure.shelved;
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

  // Discard counter and sticky causes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_event_o <= 1'b0;
      cause_event_o   <= '0;
    end else begin
      discard_event_o <= record_valid_d && record_d.discard;
      cause_event_o <= events_i;
      cause_event_o.halt <= halt_now_i;
    end
  end

  assign pending_o = queue_count_q != '0;
  assign causes_o  = accumulated_q;

  // Assertions
  `AQ_ASSERT(a_record_sources_exclusive, $onehot0({reset_record_i, slot_due, deferred_due,
                                                   measure_now, shot_error_record}), clk_i, rst_ni)
  `AQ_ASSERT(a_exhausted_no_record, events_i.exhausted |-> !record_valid_d, clk_i, rst_ni)
  `AQ_ASSERT(a_queue_room, queue_push && !clear_i |-> 32'(queue_count_q) < QueueDepth || queue_take,
             clk_i, rst_ni)
  `AQ_ASSERT(a_slot_at_head, slot_due |-> queue_count_q != '0 && head_lru, clk_i, rst_ni)
  `AQ_ASSERT(a_deferred_follows_slot, deferred_due |-> $past(slot_due), clk_i, rst_ni)
  `AQ_ASSERT(a_lru_taken_in_slot, slot_lru_taken_i |-> slot_due, clk_i, rst_ni)
  `AQ_ASSERT(a_pending_covers_slots, slot_q != '0 |-> pending_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_record_valid_known, record_valid_o, clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // At most one deferred record
  logic [QueueDepth-1:0] deferred_held;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_deferred
    assign deferred_held[e] = !queue_lru_q[e]
        && (32'(queue_count_q) == QueueDepth
            || (queue_count_q != '0 && 32'(queue_read_q) == e));
  end

  `AQ_ASSERT(a_deferred_single, queue_push && !measure_lru_i && !clear_i |-> deferred_held == '0,
             clk_i, rst_ni)

  // An LRU count of 0 or 1 for a plain measure and 0 to 8 for a reset
  logic lru_count_ok;

  assign lru_count_ok = 32'(record_o.lru_count) <= MaxLruCount
      && (record_o.kind == REC_RESET || 32'(record_o.lru_count) <= 1);

  `AQ_ASSERT(a_lru_count_max, record_valid_o |-> lru_count_ok, clk_i, rst_ni)

  // Records of one engine keep the order of their windows
  time_t last_timestamp_q;
  logic  window_record_seen_q;
  logic  window_record;

  assign window_record = record_valid_o
      && (record_o.kind == REC_MEASURE || record_o.kind == REC_RESET);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_timestamp_q <= '0;
      window_record_seen_q <= 1'b0;
    end else if (window_record) begin
      last_timestamp_q <= record_o.timestamp;
      window_record_seen_q <= 1'b1;
    end
  end

  `AQ_ASSERT(a_record_order,
             window_record && window_record_seen_q |-> record_o.timestamp > last_timestamp_q,
             clk_i, rst_ni)
`endif

  `AQ_COVER(c_deferred, deferred_due, clk_i, rst_ni)
  `AQ_COVER(c_deferred_same_cycle, measure_done_i && !measure_lru_i && slot_due, clk_i, rst_ni)
  `AQ_COVER(c_slot_count_zero, slot_due && !slot_lru_taken_i, clk_i, rst_ni)

endmodule
