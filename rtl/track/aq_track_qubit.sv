// Boundary state of one tracked qubit: generation, pending set or alarm, applied set and epoch
//
// A completed set is kept when it was read with the current generation and no reload meets its
// completion. It waits as the pending set, or as a pending alarm, until the apply cycle two cycles
// after a shot start. A reload loads the host's coefficients, steps the generation and clears
// everything pending or active, and wins over an apply in the same cycle.

`include "aq_assert.svh"

module aq_track_qubit
  import aq_pkg::*;
(
    input  logic          clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic          enable_i,
    input  logic          reload_i,
    input  boundary_set_t host_set_i,
    input  logic          shot_start_i,
    // the boundary unit completes a set of this qubit
    input  logic          done_i,
    input  track_gen_t    done_generation_i,
    input  boundary_set_t done_set_i,
    input  track_alarm_t  done_alarm_i,
    output logic          running_o,
    output boundary_set_t coef_o,
    output track_epoch_t  epoch_o,
    output track_gen_t    generation_o,
    output logic          alarm_o,
    output track_alarm_t  kind_o,
    output logic          alarm_event_o
);

  `AQ_STATIC_ASSERT(g_apply_delay, TRACK_APPLY_DELAY >= 2)

  // Apply cycle, TRACK_APPLY_DELAY after the shot start
  logic [TRACK_APPLY_DELAY-1:0] start_q;
  logic                         apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[TRACK_APPLY_DELAY-2:0], shot_start_i};
    end
  end

  assign apply = start_q[TRACK_APPLY_DELAY-1];

  // State
  track_gen_t    generation_q;
  track_epoch_t  epoch_q;
  boundary_set_t coef_q;
  logic          pending_q;
  boundary_set_t pending_set_q;
  logic          pending_alarm_q;
  track_alarm_t  pending_kind_q;
  logic          alarm_q;
  track_alarm_t  kind_q;
  logic          event_q;

  track_gen_t    generation_d;
  track_epoch_t  epoch_d;
  boundary_set_t coef_d;
  logic          pending_d;
  boundary_set_t pending_set_d;
  logic          pending_alarm_d;
  track_alarm_t  pending_kind_d;
  logic          alarm_d;
  track_alarm_t  kind_d;
  logic          event_d;

  logic          keep;

  assign keep = done_i && done_generation_i == generation_q && !reload_i;

  always_comb begin
    generation_d    = generation_q;
    epoch_d         = epoch_q;
    coef_d          = coef_q;
    pending_d       = pending_q;
    pending_set_d   = pending_set_q;
    pending_alarm_d = pending_alarm_q;
    pending_kind_d  = pending_kind_q;
    alarm_d         = alarm_q;
    kind_d          = kind_q;
    event_d         = 1'b0;

    if (reload_i) begin
      generation_d    = generation_q + 1'b1;
      coef_d          = host_set_i;
      pending_d       = 1'b0;
      pending_alarm_d = 1'b0;
      alarm_d         = 1'b0;
      kind_d          = '0;
    end else begin
      // Apply what was pending before this cycle
      if (apply && pending_alarm_q) begin
        pending_d       = 1'b0;
        pending_alarm_d = 1'b0;
        alarm_d         = 1'b1;
        kind_d          = pending_kind_q;
        event_d         = 1'b1;
      end else if (apply && pending_q) begin
        pending_d = 1'b0;
        coef_d    = pending_set_q;
        epoch_d   = epoch_q + 1'b1;
      end

      // A completed set is pending from the next cycle
      if (keep && |done_alarm_i) begin
        pending_d       = 1'b0;
        pending_alarm_d = 1'b1;
        pending_kind_d  = done_alarm_i;
      end else if (keep) begin
        pending_d     = 1'b1;
        pending_set_d = done_set_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q    <= '0;
      epoch_q         <= '0;
      coef_q          <= '0;
      pending_q       <= 1'b0;
      pending_alarm_q <= 1'b0;
      alarm_q         <= 1'b0;
      kind_q          <= '0;
      event_q         <= 1'b0;
    end else begin
      generation_q    <= generation_d;
      epoch_q         <= epoch_d;
      coef_q          <= coef_d;
      pending_q       <= pending_d;
      pending_alarm_q <= pending_alarm_d;
      alarm_q         <= alarm_d;
      kind_q          <= kind_d;
      event_q         <= event_d;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_set_q  <= pending_set_d;
    pending_kind_q <= pending_kind_d;
  end

  assign running_o = enable_i && !pending_alarm_q && !alarm_q;
  assign coef_o = coef_q;
  assign epoch_o = epoch_q;
  assign generation_o = generation_q;
  assign alarm_o = alarm_q;
  assign kind_o = kind_q;
  assign alarm_event_o = event_q;

  // Assertions
  `AQ_ASSERT_KNOWN(a_inputs_known, {enable_i, reload_i, shot_start_i, done_i}, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_outputs_known, {running_o, coef_o, epoch_o, generation_o, alarm_o, kind_o,
                                     alarm_event_o}, clk_i, rst_ni)
  `AQ_ASSERT(a_reload_known, reload_i |-> !$isunknown(host_set_i), clk_i, rst_ni)
  // The discriminator's coefficients change only after a shot start's apply or a reload
  `AQ_ASSERT(a_coef_cycle, !$stable(coef_o) |-> $past(shot_start_i, TRACK_APPLY_DELAY + 1) || $past
                           (reload_i), clk_i, rst_ni)
  `AQ_ASSERT(a_epoch_cycle, !$stable(epoch_o) |-> $past(shot_start_i, TRACK_APPLY_DELAY + 1),
             clk_i, rst_ni)
  `AQ_ASSERT(a_event_cycle, alarm_event_o |-> alarm_o && $past(shot_start_i, TRACK_APPLY_DELAY + 1),
             clk_i, rst_ni)
  `AQ_ASSERT(a_kind_with_alarm, !alarm_o |-> kind_o == '0, clk_i, rst_ni)
  // No set is read while an alarm is pending or active, so none completes then
  `AQ_ASSERT(a_keep_running, keep |-> !pending_alarm_q && !alarm_q, clk_i, rst_ni)
  `AQ_ASSERT(a_one_pending, !(pending_q && pending_alarm_q), clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // Generation the pending set was read with
  track_gen_t pending_generation_q;

  always_ff @(posedge clk_i) begin
    if (keep) begin
      pending_generation_q <= done_generation_i;
    end
  end

  `AQ_ASSERT(
      a_apply_generation,
      apply && pending_q && !pending_alarm_q && !reload_i |-> pending_generation_q == generation_q,
      clk_i, rst_ni)
`endif

  `AQ_COVER(c_apply_set, apply && pending_q && !reload_i, clk_i, rst_ni)
  `AQ_COVER(c_apply_alarm, apply && pending_alarm_q && !reload_i, clk_i, rst_ni)
  `AQ_COVER(c_host_wins, apply && (pending_q || pending_alarm_q) && reload_i, clk_i, rst_ni)
  `AQ_COVER(c_done_dropped, done_i && !keep, clk_i, rst_ni)
  `AQ_COVER(c_epoch_wrap, epoch_q == '1 && epoch_d == '0, clk_i, rst_ni)

endmodule
