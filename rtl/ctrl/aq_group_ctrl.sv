// Group controller: command fan-out, barriers, halts and the barrier watchdog of every qubit group.
//
// Every qubit belongs to one group, and a group runs, stops, halts and restarts as a unit. A barrier
// opens two cycles after the last member arrives, first registering the per-group decision and then the
// per-member release. A halt request or a watchdog trip halts the whole group in the next cycle and
// latches the first cause until the group is restarted. A restart of a running group first flushes it
// with a halt pulse that sets no status, and restarts the members one cycle later.

`include "aq_assert.svh"

module aq_group_ctrl
  import aq_pkg::*;
#(
    parameter  int unsigned NUM_QUBITS = 16,
    localparam int unsigned NumGroups  = NUM_QUBITS
) (
    input  logic                               clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  group_id_t   [NUM_QUBITS-1:0]       group_i,
    // per-group commands from the registers
    input  logic        [ NumGroups-1:0]       run_cmd_i,
    input  logic        [ NumGroups-1:0]       stop_cmd_i,
    input  logic        [ NumGroups-1:0]       restart_cmd_i,
    input  logic        [ NumGroups-1:0][23:0] watchdog_i,
    // members
    input  logic        [NUM_QUBITS-1:0]       lane_arrive_i,
    input  logic        [NUM_QUBITS-1:0]       engine_arrive_i,
    input  logic        [NUM_QUBITS-1:0]       lane_running_i,
    input  pc_t         [NUM_QUBITS-1:0]       lane_pc_i,
    input  logic        [NUM_QUBITS-1:0]       halt_req_i,
    input  halt_cause_e [NUM_QUBITS-1:0]       halt_cause_i,
    input  pc_t         [NUM_QUBITS-1:0]       halt_pc_i,
    // shot strobes held by lanes, and the strobes lost to every member of a holding group
    input  logic        [NUM_QUBITS-1:0]       strobe_held_i,
    output logic        [NUM_QUBITS-1:0]       strobe_lose_o,
    output logic        [NUM_QUBITS-1:0]       run_o,
    output logic        [NUM_QUBITS-1:0]       stop_o,
    output logic        [NUM_QUBITS-1:0]       restart_o,
    output logic        [NUM_QUBITS-1:0]       release_o,
    output logic        [NUM_QUBITS-1:0]       halt_o,
    // per-group status
    output logic        [ NumGroups-1:0]       halted_o,
    output halt_cause_e [ NumGroups-1:0]       halt_cause_o,
    output qubit_id_t   [ NumGroups-1:0]       halt_lane_o,
    output pc_t         [ NumGroups-1:0]       halt_pc_o
);

  localparam int unsigned WatchdogWidth = 24;

  typedef logic [WatchdogWidth-1:0] watchdog_t;
  typedef logic [NUM_QUBITS-1:0] member_mask_t;

  // Membership, registered from the group map
  logic [NumGroups-1:0][NUM_QUBITS-1:0] member_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        for (int q = 0; q < NUM_QUBITS; q++) begin
          member_q[g][q] <= 32'(group_i[q]) == g;
        end
      end
    end
  end

  // Member state
  logic [NUM_QUBITS-1:0] at_barrier;
  logic [NUM_QUBITS-1:0] arrived;

  // A lane also shows arrive_o while stopped or halted, which counts as arrived but not as waiting
  assign at_barrier = (lane_arrive_i & lane_running_i) | engine_arrive_i;
  assign arrived = lane_arrive_i | engine_arrive_i | ~lane_running_i;

  // Per-group decisions
  logic [NumGroups-1:0] all_arrived;
  logic [NumGroups-1:0] any_waiting;
  logic [NumGroups-1:0] stalled;
  logic [NumGroups-1:0] open_d;
  logic [NumGroups-1:0] open_q;
  logic [NumGroups-1:0] settle_q;
  logic [NumGroups-1:0] trip;
  logic [NumGroups-1:0] halt_request;
  logic [NumGroups-1:0] halt_event;
  logic [NumGroups-1:0] halted_q;
  logic [NumGroups-1:0] group_running;
  logic [NumGroups-1:0] restart_flush;
  logic [NumGroups-1:0] flush_event;
  logic [NumGroups-1:0] restart_pending_q;
  logic [NumGroups-1:0] quiet;

  // A group in its restart flush takes no halt request. The request comes from an act before the
  // flush, and the restart that follows would otherwise meet a second halt.
  assign quiet = halted_q | restart_pending_q;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    assign all_arrived[g] = &(arrived | ~member_q[g]);
    assign any_waiting[g] = |(at_barrier & member_q[g]);
    assign stalled[g] = any_waiting[g] && !all_arrived[g] && !quiet[g];
    assign halt_request[g] = |(halt_req_i & member_q[g]) && !restart_pending_q[g];
    assign halt_event[g] = halt_request[g] || trip[g];
    assign group_running[g] = |(lane_running_i & member_q[g]);
    assign restart_flush[g] = restart_cmd_i[g] && group_running[g] && !halted_q[g]
        && !halt_event[g];
    assign flush_event[g] = halt_event[g] || restart_flush[g];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= '0;
    end else begin
      restart_pending_q <= restart_flush;
    end
  end

  // Strobe ownership per group. A stopped or halted lane holds no strobe, and we mask its flag
  // anyway so that it can never take strobes from the running members.
  logic [NumGroups-1:0] group_holds;

  for (genvar g = 0; g < NumGroups; g++) begin : g_holds
    assign group_holds[g] = |(strobe_held_i & lane_running_i & member_q[g]);
  end

  always_comb begin
    strobe_lose_o = '0;
    for (int g = 0; g < NumGroups; g++) begin
      strobe_lose_o |= group_holds[g] ? member_q[g] : '0;
    end
  end

  // Members hold their arrival until they see the release, so a group that just opened is not
  // evaluated again until those arrivals have dropped.
  assign open_d = all_arrived & any_waiting & ~open_q & ~settle_q & ~quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      settle_q <= '0;
    end else begin
      open_q   <= open_d;
      settle_q <= open_q;
    end
  end

  // Member outputs, one cycle after their group event
  logic [NumGroups-1:0] release_group;

  // A watchdog trip can't meet an open barrier, so only a halt request or a restart flush has to
  // hold the release back
  assign release_group = open_q & ~quiet & ~halt_request & ~restart_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_o <= '0;
      stop_o <= '0;
      restart_o <= '0;
      release_o <= '0;
      halt_o <= '0;
    end else begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        run_o[q] <= 1'b0;
        stop_o[q] <= 1'b0;
        restart_o[q] <= 1'b0;
        release_o[q] <= 1'b0;
        halt_o[q] <= 1'b0;
        for (int g = 0; g < NumGroups; g++) begin
          if (member_q[g][q]) begin
            run_o[q] <= run_cmd_i[g];
            stop_o[q] <= stop_cmd_i[g];
            restart_o[q] <= (restart_cmd_i[g] && !flush_event[g]) || restart_pending_q[g];
            release_o[q] <= release_group[g];
            halt_o[q] <= flush_event[g];
          end
        end
      end
    end
  end

  // Watchdog. It looks at the barrier state of the previous cycle to keep the arrival logic out of
  // the halt path, and its count includes that cycle so it trips on the limit itself. The count steps
  // in two halves, the upper one on a carry flagged a cycle early, to keep the carry chain short.
  localparam int unsigned HalfWidth = WatchdogWidth / 2;

  typedef logic [HalfWidth-1:0] half_t;

  watchdog_t    [NumGroups-1:0] limit_q;
  logic         [NumGroups-1:0] watchdog_on_q;
  logic         [NumGroups-1:0] stalled_q;
  member_mask_t                 arrived_q;
  half_t        [NumGroups-1:0] wait_low_q;
  half_t        [NumGroups-1:0] wait_high_q;
  logic         [NumGroups-1:0] low_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_on_q <= '0;
      limit_q <= '0;
      stalled_q <= '0;
      arrived_q <= '0;
      wait_low_q <= {NumGroups{half_t'(1)}};
      wait_high_q <= '0;
      low_full_q <= '0;
    end else begin
      stalled_q <= stalled & ~flush_event;
      arrived_q <= arrived;
      for (int g = 0; g < NumGroups; g++) begin
        watchdog_on_q[g] <= watchdog_i[g] != '0;
        limit_q[g] <= watchdog_i[g];
        if (stalled_q[g]) begin
          wait_low_q[g]  <= wait_low_q[g] + 1'b1;
          wait_high_q[g] <= wait_high_q[g] + half_t'(low_full_q[g]);
          low_full_q[g]  <= wait_low_q[g] == {{(HalfWidth - 1) {1'b1}}, 1'b0};
        end else begin
          wait_low_q[g]  <= half_t'(1);
          wait_high_q[g] <= '0;
          low_full_q[g]  <= 1'b0;
        end
      end
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_trip
    logic at_limit;
    assign at_limit = {wait_high_q[g], wait_low_q[g]} == limit_q[g];
    assign trip[g]  = stalled_q[g] && !quiet[g] && watchdog_on_q[g] && at_limit;
  end

  // Halt source: the lowest requesting member, or for the watchdog the lowest member not arrived.
  // The status is latched one cycle after halted so that the selection has a cycle of its own.
  function automatic member_mask_t lowest_one(member_mask_t mask);
    member_mask_t below;
    below[0] = 1'b0;
    for (int q = 1; q < NUM_QUBITS; q++) begin
      below[q] = below[q-1] | mask[q-1];
    end
    return mask & ~below;
  endfunction

  member_mask_t [ NumGroups-1:0] selected_q;
  logic         [ NumGroups-1:0] latch_q;
  logic         [ NumGroups-1:0] by_request_q;
  pc_t          [NUM_QUBITS-1:0] lane_pc_q;
  pc_t          [NUM_QUBITS-1:0] pc_snapshot_q;
  halt_cause_e  [NUM_QUBITS-1:0] cause_snapshot_q;

  // Only the event that sets halted takes the latch. A halt event of a group already halted, even
  // in the cycle of a restart command, leaves the group halted and the restart dropped, so its
  // status stays that of the first halt.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= '0;
    end else begin
      latch_q <= halt_event & ~halted_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NumGroups; g++) begin
      selected_q[g] <= lowest_one(
          halt_request[g] ? (halt_req_i & member_q[g]) : (~arrived_q & member_q[g])
      );
      by_request_q[g] <= halt_request[g];
    end
    // A trip in cycle t names the members not arrived in t - 1, so their PC is taken from t - 1 too
    for (int q = 0; q < NUM_QUBITS; q++) begin
      lane_pc_q[q] <= lane_pc_i[q];
      pc_snapshot_q[q] <= halt_req_i[q] ? halt_pc_i[q] : lane_pc_q[q];
      cause_snapshot_q[q] <= halt_cause_i[q];
    end
  end

  halt_cause_e [NumGroups-1:0] event_cause;
  qubit_id_t   [NumGroups-1:0] event_lane;
  pc_t         [NumGroups-1:0] event_pc;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [2:0] cause_bits;
      cause_bits = '0;
      event_lane[g] = '0;
      event_pc[g] = '0;
      for (int q = 0; q < NUM_QUBITS; q++) begin
        if (selected_q[g][q]) begin
          event_lane[g] |= qubit_id_t'(q);
          event_pc[g] |= pc_snapshot_q[q];
          cause_bits |= cause_snapshot_q[q];
        end
      end
      event_cause[g] = by_request_q[g] ? halt_cause_e'(cause_bits) : HALT_WATCHDOG;
    end
  end

  // Status, the first halt wins until restart. The cause of a halt in h is latched in h, a cycle
  // after halted, so a restart in h must win over that latch. Otherwise the cause of the halt that
  // the restart clears would outlive it.
  logic [NumGroups-1:0] status_clear;

  assign status_clear = restart_cmd_i & ~halt_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= '0;
      halt_cause_o <= {NumGroups{HALT_NONE}};
      halt_lane_o <= '0;
      halt_pc_o <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        if (halt_event[g]) begin
          halted_q[g] <= 1'b1;
        end else if (restart_cmd_i[g]) begin
          halted_q[g] <= 1'b0;
        end
        if (status_clear[g]) begin
          halt_cause_o[g] <= HALT_NONE;
          halt_lane_o[g] <= '0;
          halt_pc_o[g] <= '0;
        end else if (latch_q[g]) begin
          halt_cause_o[g] <= event_cause[g];
          halt_lane_o[g] <= event_lane[g];
          halt_pc_o[g] <= event_pc[g];
        end
      end
    end
  end

  assign halted_o = halted_q;

  // Assertions
  `AQ_ASSERT_KNOWN(a_release_known, release_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_halt_known, halt_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_arrive_known, at_barrier, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_halt_req_known, halt_req_i, clk_i, rst_ni)
  `AQ_ASSERT(a_release_not_halted, (release_o & halt_o) == '0, clk_i, rst_ni)

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_member_assert
    `AQ_ASSERT(a_group_in_range, 32'(group_i[q]) < NumGroups, clk_i, rst_ni)
    `AQ_ASSERT(a_release_single, release_o[q] |=> !release_o[q], clk_i, rst_ni)
    `AQ_ASSERT(a_release_was_arrived, release_o[q] |-> $past(arrived[q], 2), clk_i, rst_ni)
    `AQ_ASSERT(a_arrival_dropped, release_o[q] |=> !at_barrier[q] || halt_o[q], clk_i, rst_ni)
  end

  // No member is released before every member of its group has arrived, and a group in which all
  // have arrived and one waits releases all of them BARRIER_LATENCY later unless it is flushed. With
  // the arrival time each engine asserts, this bounds the completion of a group.
  for (genvar g = 0; g < NumGroups; g++) begin : g_group_assert
`ifdef AQ_ASSERTIONS_ON
    logic ready;
    logic ready_q;
    logic member_halted;
    logic member_halted_q;
    logic whole_release;

    assign ready = all_arrived[g] && any_waiting[g] && !quiet[g];
    assign member_halted = |(halt_o & member_q[g]);
    assign whole_release = (release_o & member_q[g]) == member_q[g];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
        member_halted_q <= 1'b0;
      end else begin
        ready_q <= ready;
        member_halted_q <= member_halted;
      end
    end

    `AQ_ASSERT(a_release_all_arrived, |(release_o & member_q[g]) |-> $past(all_arrived[g], 2),
               clk_i, rst_ni)
    `AQ_ASSERT(a_release_whole_group, |(release_o & member_q[g]) |-> whole_release, clk_i, rst_ni)
    `AQ_ASSERT(
        a_release_timely,
        ready && !ready_q ##BARRIER_LATENCY !member_halted_q |-> whole_release || member_halted,
        clk_i, rst_ni)
    `AQ_ASSERT(a_restart_flush_order,
               restart_flush[g] |=> member_halted && !halted_q[g] ##1 (restart_o & member_q[g]) ==
                   member_q[g] && !member_halted,
               clk_i, rst_ni)
`endif
    `AQ_ASSERT(a_trip_not_open, trip[g] |-> !open_q[g], clk_i, rst_ni)
    `AQ_ASSERT(
        a_status_only_halted,
        !halted_q[g] |-> halt_cause_o[g] == HALT_NONE && halt_lane_o[g] == '0 && halt_pc_o[g] == '0,
        clk_i, rst_ni)
    // Once latched, the status of a group that stays halted does not change
    `AQ_ASSERT(a_status_kept,
               halted_q[g] && $past(halted_q[g]) && $past(halted_q[g], 2) |->
                   $stable(halt_cause_o[g]) && $stable(halt_lane_o[g]) && $stable(halt_pc_o[g]),
               clk_i, rst_ni)
    `AQ_ASSERT(a_status_set, halted_q[g] && $past(halted_q[g]) |-> halt_cause_o[g] != HALT_NONE,
               clk_i, rst_ni)

    // A restart reaches only a group that it releases, and a group leaves halted only by one. The
    // pulses follow the membership of the cycle before, which the group map may have changed since.
    `AQ_ASSERT(a_restart_not_halted, |(restart_o & $past(member_q[g])) |-> !halted_q[g], clk_i,
               rst_ni)
    `AQ_ASSERT(a_unhalt_restarts,
               $fell(halted_q[g]) |-> (restart_o & $past(member_q[g])) == $past(member_q[g]),
               clk_i, rst_ni)
    `AQ_COVER(c_restart_flush, restart_flush[g], clk_i, rst_ni)
    `AQ_COVER(c_release, open_q[g] && !halted_q[g], clk_i, rst_ni)
    `AQ_COVER(c_watchdog, trip[g], clk_i, rst_ni)
    `AQ_COVER(c_halt, halt_request[g], clk_i, rst_ni)
  end

endmodule
