// Shot state of a sequencer lane

`include "aq_assert.svh"

// We decide which shot strobes the lane takes, holds or loses, and keep what a take starts anew:
// the shot number, the count of cycles since T0, the measure index and the measure base of every
// source. The count is also reloaded when T0 moves for a run, a release or a jump to a target that
// is not later than the jump. A held strobe has a count of its own from the cycle it came, so
// taking it later still puts T0 at its arrival.

module aq_seq_shot
  import aq_pkg::*;
(
    input  logic                                                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on this reset
    input  logic                                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                      shot_strobe_i,
    input  shot_t                                                     shot_number_i,
    // strobe ownership shared by the group
    output logic                                                      strobe_held_o,
    input  logic                                                      strobe_lose_i,
    // lane state and commands
    input  logic                                                      stopped_i,
    input  logic                                                      inactive_i,
    input  logic                                                      waiting_i,
    input  logic                                                      run_i,
    input  logic                                                      start_i,
    input  logic                                                      restart_i,
    input  logic                                                      clear_i,
    input  logic                                                      stop_request_i,
    input  logic                                                      stop_now_i,
    // T0 moves of the lane, before halt and restart
    input  logic                                                      released_i,
    input  logic                                                      retime_i,
    input  timestamp_t                                                retime_ts_i,
    // measures, ADVANCE and FEEDFORWARD in the act cycle
    input  logic                                                      measure_i,
    input  logic       [        MAX_QUBITS-1:0]                       advance_i,
    input  logic       [  MEAS_INDEX_WIDTH-1:0]                       step_i,
    input  qubit_id_t                                                 branch_source_i,
    input  logic       [BRANCH_INDEX_WIDTH-1:0]                       branch_index_i,
    // strobe taken and shot
    output logic                                                      take_o,
    output shot_t                                                     take_shot_o,
    output shot_t                                                     shot_o,
    output logic                                                      lost_o,
    // offset of the next cycle from T0
    output logic       [     TIMESTAMP_WIDTH:0]                       offset_o,
    // measure index and the measure of a branch
    output logic       [  MEAS_INDEX_WIDTH-1:0]                       meas_index_o,
    output logic       [  MEAS_INDEX_WIDTH-1:0]                       capture_index_o,
    // every base plus the step
    output logic       [        MAX_QUBITS-1:0][MEAS_INDEX_WIDTH-1:0] step_index_o
);

  localparam int unsigned OffsetWidth = TIMESTAMP_WIDTH + 1;
  localparam int unsigned OffsetLow = 12;
  localparam int unsigned NumSources = 2 ** QUBIT_ID_WIDTH;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [OffsetLow-1:0] offset_low_t;
  typedef logic [MEAS_INDEX_WIDTH-1:0] meas_index_t;

  // Offsets stop at 2^24, past every timestamp
  function automatic offset_t advance(offset_t offset);
    return offset[OffsetWidth-1] ? offset : offset + 1'b1;
  endfunction

  // Index sums stop at MEAS_INDEX_NONE, which never matches
  function automatic meas_index_t index_sum(meas_index_t base, meas_index_t step);
    logic [MEAS_INDEX_WIDTH:0] sum;
    sum = {1'b0, base} + {1'b0, step};
    return sum[MEAS_INDEX_WIDTH] ? MEAS_INDEX_NONE : sum[MEAS_INDEX_WIDTH-1:0];
  endfunction

  // Strobes
  logic held_valid_q;
  shot_t held_shot_q;
  logic lost_q;
  shot_t shot_q;
  logic strobe_seen;
  logic strobe_lost;
  logic strobe_hold;
  logic take;

  // Time since T0
  offset_t next_offset_q;
  offset_t next_offset_d;
  offset_t held_offset_q;
  logic offset_carry_q;
  logic offset_carry_d;

  // Measure index and the measure base of every source
  logic count_clear;
  meas_index_t meas_index_q;
  meas_index_t [NumSources-1:0] base_q;
  meas_index_t [NumSources-1:0] step_sum;
  logic [NumSources-1:0] saturated;
  meas_index_t branch_base;

  `AQ_STATIC_ASSERT(one_base_per_qubit, NumSources == MAX_QUBITS)

  // Strobes
  // A strobe is lost while any member of the group holds one, including the cycle the holder
  // takes it, so all members lose the same strobes and stay on the same shot. Our own held flag
  // is part of the group's, and we test it here as well.
  assign strobe_seen = shot_strobe_i && !inactive_i;
  assign strobe_lost = strobe_seen && (strobe_lose_i || held_valid_q);
  assign take = waiting_i && !stop_request_i && !clear_i
      && (held_valid_q || (shot_strobe_i && !strobe_lose_i));
  assign strobe_hold = strobe_seen && !strobe_lost && !take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      lost_q <= 1'b0;
    end else if (clear_i || stop_now_i || stopped_i) begin
      held_valid_q <= 1'b0;
      lost_q <= 1'b0;
    end else begin
      held_valid_q <= strobe_hold || (held_valid_q && !take);
      lost_q <= strobe_lost || (lost_q && !take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (strobe_hold) begin
      held_shot_q <= shot_number_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shot_q <= '0;
    end else if (restart_i || start_i) begin
      shot_q <= '0;
    end else if (take) begin
      shot_q <= take_shot_o;
    end
  end

  // Offset of the next cycle from T0
  // A run, strobe or release in cycle c sets T0 = c, so the next cycle is at offset 2, and a held
  // strobe keeps its own count from the cycle it came. A jump target that is not later than its
  // jump reloads the count as it leaves the queue, which is REFETCH_GAP - 2 cycles after the jump,
  // so the target's own timestamp falls exactly REFETCH_GAP after the jump.
  //
  // The count is built without the halt and restart inputs. Either one stops the lane, and the
  // count is loaded again before it is next read, so its value after a clear does not matter.
  // The upper half steps on a carry flag that is set a cycle ahead, from the loaded value or when
  // the lower half reaches all ones but one.
  always_comb begin
    next_offset_d  = next_offset_q;
    offset_carry_d = 1'b0;
    if (!next_offset_q[OffsetWidth-1]) begin
      offset_carry_d = next_offset_q[OffsetLow-1:0] == offset_low_t'('1 - 1);
      next_offset_d[OffsetLow-1:0] = next_offset_q[OffsetLow-1:0] + 1'b1;
      if (offset_carry_q) begin
        next_offset_d[OffsetWidth-1:OffsetLow] = next_offset_q[OffsetWidth-1:OffsetLow] + 1'b1;
      end
    end
    if (waiting_i && !stop_request_i && held_valid_q) begin
      next_offset_d  = held_offset_q;
      offset_carry_d = held_offset_q[OffsetLow-1:0] == '1;
    end else if ((stopped_i && run_i)
                 || (waiting_i && !stop_request_i && shot_strobe_i && !strobe_lose_i)
                 || released_i) begin
      next_offset_d  = offset_t'(2);
      offset_carry_d = 1'b0;
    end else if (retime_i) begin
      next_offset_d  = offset_t'(retime_ts_i);
      offset_carry_d = retime_ts_i[OffsetLow-1:0] == '1;
    end
  end

  `AQ_ASSERT(a_offset_carry, offset_carry_q == (next_offset_q[OffsetLow-1:0] == '1), clk_i, rst_ni)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_offset_q  <= '0;
      offset_carry_q <= 1'b0;
      held_offset_q  <= '0;
    end else begin
      next_offset_q  <= next_offset_d;
      offset_carry_q <= offset_carry_d;
      held_offset_q  <= strobe_hold ? offset_t'(3) : advance(held_offset_q);
    end
  end

  // Measure index and measure bases
  // The base select and the adds read only the head register and the bases, so the capture and
  // lookup indices settle in the act cycle like the other request fields. An ADVANCE in cycle A is
  // seen by a BRANCH or FEEDFORWARD in A + 1.
  assign count_clear = clear_i || start_i || take;
  assign branch_base = base_q[branch_source_i];

  for (genvar b = 0; b < NumSources; b++) begin : g_step
    assign step_sum[b]  = index_sum(base_q[b], step_i);
    assign saturated[b] = step_sum[b] == MEAS_INDEX_NONE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_index_q <= '0;
      base_q <= '0;
    end else if (count_clear) begin
      meas_index_q <= '0;
      base_q <= '0;
    end else begin
      if (measure_i && meas_index_q != MEAS_INDEX_NONE) begin
        meas_index_q <= meas_index_q + 1'b1;
      end
      for (int b = 0; b < NumSources; b++) begin
        if (advance_i[b]) begin
          base_q[b] <= step_sum[b];
        end
      end
    end
  end

  // Outputs
  assign strobe_held_o = held_valid_q;
  assign take_o = take;
  assign take_shot_o = held_valid_q ? held_shot_q : shot_number_i;
  assign shot_o = shot_q;
  assign lost_o = lost_q;
  assign offset_o = next_offset_q;
  assign meas_index_o = meas_index_q;
  assign capture_index_o = index_sum(branch_base, meas_index_t'(branch_index_i));
  assign step_index_o = step_sum;

  // Checks
  `AQ_ASSERT(held_loses_group, held_valid_q |-> strobe_lose_i, clk_i, rst_ni)
  `AQ_ASSERT(lost_not_taken, strobe_lose_i && shot_strobe_i |-> !take || held_valid_q, clk_i,
             rst_ni)
  `AQ_ASSERT(lost_not_held, strobe_lose_i && shot_strobe_i && !held_valid_q |=> !held_valid_q,
             clk_i, rst_ni)

  `AQ_ASSERT(index_stops, meas_index_q == MEAS_INDEX_NONE && !count_clear |=> $stable(meas_index_q),
             clk_i, rst_ni)

  for (genvar b = 0; b < NumSources; b++) begin : g_base_check
    `AQ_ASSERT(base_grows, !count_clear |=> base_q[b] >= $past(base_q[b]), clk_i, rst_ni)
  end

  `AQ_COVER(strobe_dropped, strobe_lost, clk_i, rst_ni)
  `AQ_COVER(held_strobe_taken, take && held_valid_q, clk_i, rst_ni)
  `AQ_COVER(group_strobe_lost, strobe_seen && strobe_lose_i && !held_valid_q, clk_i, rst_ni)
  `AQ_COVER(base_saturated, (advance_i & saturated) != '0, clk_i, rst_ni)
  `AQ_COVER(bases_stepped_together, !$onehot0(advance_i), clk_i, rst_ni)

endmodule
