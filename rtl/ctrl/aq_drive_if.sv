// Drive channel interface: lane and engine triggers to the drive ports.
//
// Each channel passes its requests through DRIVE_DEPTH register stages to the port, where the
// channel samples drive_ready_i in the port cycle. A lane play first waits FEEDFORWARD_DEPTH
// cycles, so that it leaves at the same distance from its act as a feedforward trigger. A request
// that meets a low ready is dropped rather than held, because a late pulse would corrupt the
// qubit's timeline, and fault_o reports it one cycle later. When a lane trigger and an engine
// trigger meet, the engine's goes out and the lane's is reported as a fault. played_o tells the
// engine that its trigger was taken. An engine can still cancel its trigger in the last stage
// before the port.

`include "aq_assert.svh"

module aq_drive_if
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                        clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    // lane plays one cycle after the act, and feedforward triggers FEEDFORWARD_DEPTH later, both
    // at the port PLAY_LATENCY after the lane's act cycle
    input  logic       [NUM_QUBITS-1:0] play_valid_i,
    input  drive_req_t [NUM_QUBITS-1:0] play_i,
    input  logic       [NUM_QUBITS-1:0] ff_valid_i,
    input  drive_req_t [NUM_QUBITS-1:0] ff_i,
    // triggers from the engines
    input  logic       [NUM_QUBITS-1:0] trig_valid_i,
    input  drive_req_t [NUM_QUBITS-1:0] trig_i,
    // drops the engine trigger that would reach the port in the next cycle
    input  logic       [NUM_QUBITS-1:0] trig_cancel_i,
    input  logic       [NUM_QUBITS-1:0] flush_i,
    // ports, DRIVE_DEPTH after a request
    output logic       [NUM_QUBITS-1:0] drive_valid_o,
    output pulse_id_t  [NUM_QUBITS-1:0] drive_pulse_o,
    output logic       [NUM_QUBITS-1:0] drive_phase_reset_o,
    input  logic       [NUM_QUBITS-1:0] drive_ready_i,
    output logic       [NUM_QUBITS-1:0] fault_o,
    output logic       [NUM_QUBITS-1:0] played_o,
    output logic       [NUM_QUBITS-1:0] busy_o
);

  localparam int unsigned PortStage = DRIVE_DEPTH - 1;
  localparam int unsigned CancelStage = DRIVE_DEPTH - 2;
  localparam int unsigned DelayStage = FEEDFORWARD_DEPTH - 1;
  localparam int unsigned PlayStages = FEEDFORWARD_DEPTH + DRIVE_DEPTH;

  `AQ_STATIC_ASSERT(g_depth, DRIVE_DEPTH >= 2)
  `AQ_STATIC_ASSERT(g_delay, FEEDFORWARD_DEPTH >= 1)
  `AQ_STATIC_ASSERT(g_play_latency,
                    PLAY_LATENCY == LANE_ISSUE_DEPTH + FEEDFORWARD_DEPTH + DRIVE_DEPTH)

  // Play delay
  logic       [FEEDFORWARD_DEPTH-1:0][NUM_QUBITS-1:0] delay_valid_q;
  drive_req_t [FEEDFORWARD_DEPTH-1:0][NUM_QUBITS-1:0] delay_request_q;
  logic       [       NUM_QUBITS-1:0]                 delay_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q[0] <= play_valid_i & ~flush_i;
      for (int s = 1; s < FEEDFORWARD_DEPTH; s++) begin
        delay_valid_q[s] <= delay_valid_q[s-1] & ~flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (play_valid_i[q]) begin
        delay_request_q[0][q] <= play_i[q];
      end
      for (int s = 1; s < FEEDFORWARD_DEPTH; s++) begin
        if (delay_valid_q[s-1][q]) begin
          delay_request_q[s][q] <= delay_request_q[s-1][q];
        end
      end
    end
  end

  always_comb begin
    delay_busy = play_valid_i;
    for (int s = 0; s < FEEDFORWARD_DEPTH; s++) begin
      delay_busy |= delay_valid_q[s];
    end
  end

  // Request select, the engine wins a meeting
  logic       [NUM_QUBITS-1:0] lane_valid;
  logic       [NUM_QUBITS-1:0] request_valid;
  logic       [NUM_QUBITS-1:0] collision;
  drive_req_t [NUM_QUBITS-1:0] request;

  assign lane_valid = delay_valid_q[DelayStage] | ff_valid_i;
  assign request_valid = lane_valid | trig_valid_i;
  assign collision = lane_valid & trig_valid_i;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_select
    always_comb begin
      if (trig_valid_i[q]) begin
        request[q] = trig_i[q];
      end else if (ff_valid_i[q]) begin
        request[q] = ff_i[q];
      end else begin
        request[q] = delay_request_q[DelayStage][q];
      end
    end
  end

  // Request stages, the last one drives the port. A cancelled engine trigger leaves its stage
  // empty, but a lane trigger that it displaced stays marked, so its drop is still reported.
  logic       [DRIVE_DEPTH-1:0][NUM_QUBITS-1:0] stage_valid_q;
  logic       [DRIVE_DEPTH-1:0][NUM_QUBITS-1:0] stage_engine_q;
  logic       [DRIVE_DEPTH-1:0][NUM_QUBITS-1:0] stage_collision_q;
  drive_req_t [DRIVE_DEPTH-1:0][NUM_QUBITS-1:0] stage_request_q;
  logic       [NUM_QUBITS-1:0]                  cancel;
  logic       [DRIVE_DEPTH-1:1][NUM_QUBITS-1:0] stage_keep;

  assign cancel = trig_cancel_i & stage_engine_q[CancelStage];

  always_comb begin
    for (int s = 1; s < DRIVE_DEPTH; s++) begin
      stage_keep[s] = ~flush_i;
    end
    stage_keep[PortStage] = ~flush_i & ~cancel;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_engine_q <= '0;
      stage_collision_q <= '0;
    end else begin
      stage_valid_q[0] <= request_valid & ~flush_i;
      stage_engine_q[0] <= trig_valid_i & ~flush_i;
      stage_collision_q[0] <= collision & ~flush_i;
      for (int s = 1; s < DRIVE_DEPTH; s++) begin
        stage_valid_q[s] <= stage_valid_q[s-1] & stage_keep[s];
        stage_engine_q[s] <= stage_engine_q[s-1] & stage_keep[s];
        stage_collision_q[s] <= stage_collision_q[s-1] & ~flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (request_valid[q]) begin
        stage_request_q[0][q] <= request[q];
      end
      for (int s = 1; s < DRIVE_DEPTH; s++) begin
        if (stage_valid_q[s-1][q]) begin
          stage_request_q[s][q] <= stage_request_q[s-1][q];
        end
      end
    end
  end

  // Ports
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_port
    assign drive_valid_o[q] = stage_valid_q[PortStage][q];
    assign drive_pulse_o[q] = stage_request_q[PortStage][q].pulse;
    assign drive_phase_reset_o[q] = stage_request_q[PortStage][q].phase_reset;
  end

  // Fault and played reports one cycle after the port cycle. A flush in the port cycle leaves the
  // trigger on the port but reports nothing.
  logic [NUM_QUBITS-1:0] check_q;
  logic [NUM_QUBITS-1:0] engine_taken;

  assign engine_taken = drive_valid_o & ~flush_i & drive_ready_i & stage_engine_q[PortStage];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q  <= '0;
      fault_o  <= '0;
      played_o <= '0;
    end else begin
      check_q  <= (drive_valid_o | stage_collision_q[PortStage]) & ~flush_i;
      fault_o  <= ~flush_i & ((drive_valid_o & ~drive_ready_i) | stage_collision_q[PortStage]);
      played_o <= engine_taken;
    end
  end

  // Busy from the request cycle through the fault cycle, a play from its arrival
  always_comb begin
    busy_o = delay_busy | request_valid | check_q;
    for (int s = 0; s < DRIVE_DEPTH; s++) begin
      busy_o |= stage_valid_q[s] | stage_collision_q[s];
    end
  end

  // Assertions
  `AQ_ASSERT_KNOWN(a_drive_valid_known, drive_valid_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_fault_known, fault_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_played_known, played_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_play_valid_known, play_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_ff_valid_known, ff_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_trig_valid_known, trig_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_trig_cancel_known, trig_cancel_i, clk_i, rst_ni)

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_assert
    `AQ_ASSERT(
        a_port_depth,
        request_valid[q] && !flush_i[q] ##1 (!flush_i[q] && !trig_cancel_i[q]) [* DRIVE_DEPTH - 1]
        |=> drive_valid_o[q],
        clk_i, rst_ni)
    `AQ_ASSERT(a_lane_port_depth,
               lane_valid[q] && !trig_valid_i[q] && !flush_i[q] ##1 !flush_i[q] [* DRIVE_DEPTH - 1]
               |=> drive_valid_o[q],
               clk_i, rst_ni)
    `AQ_ASSERT(
        a_play_port_depth,
        play_valid_i[q] && !flush_i[q] ##1 (!flush_i[q] && !trig_cancel_i[q]) [* PlayStages - 1]
        |=> drive_valid_o[q],
        clk_i, rst_ni)
    // One act per cycle and lane, and every lane trigger has the same latency
    `AQ_ASSERT(a_lane_triggers_apart, !(delay_valid_q[DelayStage][q] && ff_valid_i[q]), clk_i,
               rst_ni)
    `AQ_ASSERT(a_busy_covers_delay, delay_valid_q[DelayStage][q] |-> busy_o[q], clk_i, rst_ni)
    `AQ_ASSERT(a_ready_known, drive_valid_o[q] |-> !$isunknown(drive_ready_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_payload_known, drive_valid_o[q] |-> !$isunknown(stage_request_q[PortStage][q]),
               clk_i, rst_ni)
    `AQ_ASSERT(a_fault_has_cause,
               fault_o[q] |-> $past(drive_valid_o[q] || stage_collision_q[PortStage][q]), clk_i,
               rst_ni)
    `AQ_ASSERT(a_busy_covers_fault, fault_o[q] |-> busy_o[q], clk_i, rst_ni)
    `AQ_ASSERT(a_drop_reported, drive_valid_o[q] && !drive_ready_i[q] && !flush_i[q] |=> fault_o[q],
               clk_i, rst_ni)
    `AQ_ASSERT(a_played_after_trigger, played_o[q] |-> $past(trig_valid_i[q], DRIVE_DEPTH + 1),
               clk_i, rst_ni)
    `AQ_ASSERT(a_trigger_reported,
               trig_valid_i[q] && !flush_i[q] ##1 (!flush_i[q] && !trig_cancel_i[q]) [* DRIVE_DEPTH]
               |=> played_o[q] || fault_o[q],
               clk_i, rst_ni)
    // A cancelled trigger never reaches the port and is never reported as played
    `AQ_ASSERT(a_cancel_engine, trig_cancel_i[q] |-> stage_engine_q[CancelStage][q], clk_i, rst_ni)
    `AQ_ASSERT(a_cancel_dropped, cancel[q] |=> !drive_valid_o[q] ##1 !played_o[q], clk_i, rst_ni)
    `AQ_COVER(c_cancel, cancel[q] && !flush_i[q], clk_i, rst_ni)
    `AQ_COVER(c_cancel_collision, cancel[q] && stage_collision_q[CancelStage][q], clk_i, rst_ni)
    `AQ_COVER(c_taken, drive_valid_o[q] && drive_ready_i[q], clk_i, rst_ni)
    `AQ_COVER(c_dropped, drive_valid_o[q] && !drive_ready_i[q], clk_i, rst_ni)
    `AQ_COVER(c_ff_collision, ff_valid_i[q] && trig_valid_i[q], clk_i, rst_ni)
    `AQ_COVER(c_play_flushed, flush_i[q] && delay_valid_q[DelayStage][q], clk_i, rst_ni)

    // A lane trigger that meets an engine trigger is dropped with one fault report, and the
    // engine's trigger goes to the port
    `AQ_ASSERT(a_collision_engine_port,
               collision[q] && !flush_i[q] ##1 (!flush_i[q] && !trig_cancel_i[q]) [* DRIVE_DEPTH - 1]
               |=> drive_valid_o[q] && stage_engine_q[PortStage][q]
               && drive_pulse_o[q] == $past(
                   trig_i[q].pulse, DRIVE_DEPTH
               ),
               clk_i, rst_ni)
    `AQ_ASSERT(a_collision_fault, stage_collision_q[PortStage][q] && !flush_i[q] |=> fault_o[q],
               clk_i, rst_ni)
    `AQ_COVER(c_collision_ready,
              drive_valid_o[q] && stage_collision_q[PortStage][q] && drive_ready_i[q], clk_i,
              rst_ni)
    `AQ_COVER(c_collision_not_ready,
              drive_valid_o[q] && stage_collision_q[PortStage][q] && !drive_ready_i[q], clk_i,
              rst_ni)
  end

endmodule
