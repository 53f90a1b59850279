// In-flight list of a reset engine: every window it requested, in order, with its due cycle.
//
// Results come back in order, so only the head is compared with the cycle count, one cycle ahead of
// its due cycle, and the pop strobe comes from a register. A pushed window is written into the list
// one cycle late from a register of its own, because the issue logic could not also drive the
// enables of every entry in its own cycle. No window is due that early, and the head is not
// compared while its entry still sits in that register.

`include "aq_assert.svh"

module aq_engine_inflight
  import aq_pkg::*;
(
    input  logic           clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  time_t          now_i,
    input  logic           clear_i,
    // window requests, never in a clear cycle
    input  logic           push_i,
    input  engine_window_t push_window_i,
    input  window_len_t    push_length_i,
    // head in its due cycle
    output logic           pop_o,
    output engine_window_t due_window_o,
    output time_t          due_timestamp_o,
    // oldest window whose result has not arrived before this cycle
    output logic           oldest_valid_o,
    output engine_window_t oldest_window_o,
    // occupancy
    output logic           empty_o,
    output logic           room_o
);

  // A window pushed in cycle c has its first word at c + StampDelay and its result due at
  // c + length + DueOffset + 1. The list keeps the due cycle minus one, so the due flag is registered.
  localparam int unsigned StampDelay = ENGINE_REQ_DEPTH + WINDOW_LEAD;
  localparam int unsigned DueOffset = ENGINE_REQ_DEPTH + WINDOW_LEAD + RESULT_LATENCY - 2;
  localparam int unsigned DueWidth = 12;
  localparam int unsigned WriteDelay = 1;

  localparam int unsigned PointerWidth = (MEAS_INFLIGHT > 1) ? $clog2(MEAS_INFLIGHT) : 1;
  localparam int unsigned CountWidth = $clog2(MEAS_INFLIGHT + 1);

  `AQ_STATIC_ASSERT(g_stamp_delay, StampDelay >= 2 && StampDelay < MIN_WINDOW + RESULT_LATENCY)
  `AQ_STATIC_ASSERT(g_due_range, MAX_WINDOW + DueOffset + 2 < 2 ** DueWidth)
  `AQ_STATIC_ASSERT(g_write_before_due, WriteDelay + 1 < MIN_WINDOW + DueOffset)

  typedef logic [DueWidth-1:0] due_t;

  typedef struct packed {
    engine_window_t window;
    due_t           due;
  } entry_t;

  function automatic logic [PointerWidth-1:0] next_pointer(logic [PointerWidth-1:0] pointer);
    return (32'(pointer) == MEAS_INFLIGHT - 1) ? '0 : pointer + 1'b1;
  endfunction

  // Pointers and count
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic [  CountWidth-1:0] count_next;
  logic                    due_q;
  logic                    pop;

  assign pop = due_q;
  assign count_next = clear_i ? '0 : count_q + CountWidth'(push_i) - CountWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      count_q <= count_next;
      if (clear_i) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
      end else begin
        if (push_i) write_pointer_q <= next_pointer(write_pointer_q);
        if (pop) read_pointer_q <= next_pointer(read_pointer_q);
      end
    end
  end

  // Write register in front of the list
  logic                      write_q;
  logic   [PointerWidth-1:0] write_slot_q;
  entry_t                    write_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= push_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      write_slot_q <= write_pointer_q;
      write_entry_q.window <= push_window_i;
      write_entry_q.due <= now_i[DueWidth-1:0] + DueWidth'(push_length_i) + DueWidth'(DueOffset);
    end
  end

  // List
  entry_t [MEAS_INFLIGHT-1:0] list_q;
  entry_t                     head;
  logic                       head_written;

  assign head = list_q[read_pointer_q];
  assign head_written = !(write_q && write_slot_q == read_pointer_q);

  always_ff @(posedge clk_i) begin
    if (write_q && !clear_i) begin
      list_q[write_slot_q] <= write_entry_q;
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
    end else if (clear_i) begin
      stamp_valid_q <= '0;
    end else begin
      stamp_valid_q <= {stamp_valid_q[StampDelay-2:0], push_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stamp_pointer_q <= {stamp_pointer_q[StampDelay-2:0], write_pointer_q};
    if (stamp_valid_q[StampDelay-1]) begin
      stamp_list_q[stamp_pointer_q[StampDelay-1]] <= now_i;
    end
  end

  // Due check. The head is copied in the cycle before its result, which keeps the list read off the
  // decision path.
  logic           due_next;
  engine_window_t due_window_q;
  time_t          due_timestamp_q;

  assign due_next = count_q != '0 && head_written && !pop && !clear_i
      && head.due == now_i[DueWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
    end else begin
      due_q <= due_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (due_next) begin
      due_window_q <= head.window;
      due_timestamp_q <= head_timestamp;
    end
  end

  // Oldest window, still the head in the cycle of its result. An entry pushed in the previous cycle
  // is still in the write register.
  assign oldest_valid_o = count_q != '0;
  assign oldest_window_o = head_written ? head.window : write_entry_q.window;

  assign pop_o = due_q;
  assign due_window_o = due_window_q;
  assign due_timestamp_o = due_timestamp_q;
  assign empty_o = count_q == '0;
  assign room_o = 32'(count_next) < MEAS_INFLIGHT;

  // Assertions
  `AQ_ASSERT(a_push_not_cleared, push_i |-> !clear_i, clk_i, rst_ni)
  `AQ_ASSERT(a_list_room, push_i |-> 32'(count_q) < MEAS_INFLIGHT || pop, clk_i, rst_ni)
  `AQ_ASSERT(a_write_early,
             write_q |-> write_entry_q.due - now_i[DueWidth-1:0] > due_t'(WriteDelay), clk_i,
             rst_ni)
  `AQ_ASSERT(a_write_newest, write_q |-> next_pointer(write_slot_q) == write_pointer_q, clk_i,
             rst_ni)
  `AQ_ASSERT_KNOWN(a_pop_known, pop_o, clk_i, rst_ni)

endmodule
