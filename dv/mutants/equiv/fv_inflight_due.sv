// Due copy of the in-flight list against the copy that a fault of its load makes, at every pop
//
// The harness keeps the fault's version of due_window_q and due_timestamp_q beside the list, loaded
// from the same head under the fault's condition. The fault changes nothing else, and the engine reads
// the due copy only with the pop, so the fault is invisible when both agree at every pop. With
// CONTROL the copy follows row M56 instead, which the tests catch, and the same check must fail.

module fv_inflight_due
  import aq_pkg::*;
(
    input logic           clk_i,
    input logic           clear_i,
    input logic           request_i,
    input engine_window_t window_i,
    input window_len_t    length_i
);

  localparam int unsigned Slots = MEAS_INFLIGHT;
  localparam int unsigned DueOffset = ENGINE_REQ_DEPTH + WINDOW_LEAD + RESULT_LATENCY - 2;
  localparam int unsigned StampDelay = ENGINE_REQ_DEPTH + WINDOW_LEAD;
  localparam int unsigned MaxOffset = MAX_WINDOW + DueOffset + 1;
  localparam int unsigned PointerWidth = $clog2(Slots);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  logic           push;
  logic           pop;
  engine_window_t due_window;
  time_t          due_timestamp;
  logic           empty;
  logic           room;

  aq_engine_inflight_issue u_context (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .request_i      (request_i),
      .window_i       (window_i),
      .length_i       (length_i),
      .push_o         (push),
      .pop_o          (pop),
      .due_window_o   (due_window),
      .due_timestamp_o(due_timestamp),
      .empty_o        (empty),
      .room_o         (room)
  );

  // The fault's due copy
  engine_window_t fault_window_q;
  time_t          fault_timestamp_q;

  always_ff @(posedge clk_i) begin
`ifdef CONTROL
    if (u_context.u_inflight.due_next) begin
      fault_window_q <= '0;
      fault_timestamp_q <= u_context.u_inflight.head_timestamp;
    end
`else
    if (!(u_context.u_inflight.due_next)) begin
      fault_window_q <= u_context.u_inflight.head.window;
      fault_timestamp_q <= u_context.u_inflight.head_timestamp;
    end
`endif
  end

  // Property
  always_comb begin
    if (rst_ni && pop) begin
      a_due_window : assert (fault_window_q == u_context.u_inflight.due_window_q);
      a_due_timestamp : assert (fault_timestamp_q == u_context.u_inflight.due_timestamp_q);
    end
  end

`ifndef CONTROL
  // Helper invariants for induction. The list holds its windows in order, each due at least
  // MIN_WINDOW after the one before, and the newest one holds off the next issue for its length. A
  // window due in the next cycle has been in the list, with its timestamp, for longer than one
  // cycle, so the head does not change in the cycle before its pop. Offsets count the cycles to the
  // pop in 12 bits, as the list compares its due cycles.
  typedef logic [PointerWidth:0] place_t;
  typedef logic [15:0] span_t;

  function automatic place_t wrap(place_t place);
    return (place >= place_t'(Slots)) ? place - place_t'(Slots) : place;
  endfunction

  logic   [11:0] offset      [Slots];
  logic   [11:0] now_low;
  place_t        count;
  place_t        read_pointer;
  place_t        write_pointer;
  place_t        write_slot;

  assign now_low = u_context.now_q[11:0];
  assign count = place_t'(u_context.u_inflight.count_q);
  assign read_pointer = place_t'(u_context.u_inflight.read_pointer_q);
  assign write_pointer = place_t'(u_context.u_inflight.write_pointer_q);
  assign write_slot = place_t'(u_context.u_inflight.write_slot_q);

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      place_t slot;
      slot = wrap(read_pointer + place_t'(j));
      if (u_context.u_inflight.write_q && write_slot == slot) begin
        offset[j] = u_context.u_inflight.write_entry_q.due + 12'd1 - now_low;
      end else begin
        offset[j] = u_context.u_inflight.list_q[slot[PointerWidth-1:0]].due + 12'd1 - now_low;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_count : assert (count <= place_t'(Slots) && write_pointer == wrap(read_pointer + count));
      if (u_context.u_inflight.write_q) begin
        h_write : assert (count != '0 && write_pointer == wrap(write_slot + 1'b1));
      end
      if (u_context.ready_q) begin
        h_ready : assert (u_context.hold_q == '0 && count < place_t'(Slots));
      end
      if (count == '0) begin
        h_idle : assert (!u_context.u_inflight.due_q && u_context.hold_q == '0);
      end else begin
        h_head_due : assert (u_context.u_inflight.due_q == (offset[0] == '0));
      end
      for (int j = 0; j < Slots; j++) begin
        if (place_t'(j) < count) begin
          assert (span_t'(offset[j]) <= span_t'(MaxOffset));
          if (j > 0) begin
            assert (span_t'(offset[j]) >= span_t'(offset[j-1]) + span_t'(MIN_WINDOW));
          end
          if (place_t'(j + 1) == count) begin
            if (u_context.hold_q != '0) begin
              assert (span_t'(offset[j]) == span_t'(u_context.hold_q) + span_t'(DueOffset + 1));
            end else begin
              assert (span_t'(offset[j]) <= span_t'(DueOffset + 1));
            end
            if (u_context.u_inflight.write_q) begin
              assert (span_t'(offset[j]) >= span_t'(MIN_WINDOW + DueOffset));
            end
          end
        end
      end
      // a timestamp is written StampDelay cycles after its push, long before the window is due
      for (int k = 0; k < StampDelay; k++) begin
        if (u_context.u_inflight.stamp_valid_q[k]) begin
          place_t position;
          position = wrap(place_t'(u_context.u_inflight.stamp_pointer_q[k]) + place_t'(Slots)
                          - read_pointer);
          assert (position < count);
          for (int j = 0; j < Slots; j++) begin
            if (place_t'(j) == position) begin
              assert (span_t'(offset[j]) + span_t'(k + 1) >= span_t'(MIN_WINDOW + DueOffset));
            end
          end
        end
      end
      if (u_context.u_inflight.due_next) begin
        h_head_kept : assert (fault_window_q == u_context.u_inflight.head.window
                              && fault_timestamp_q == u_context.u_inflight.head_timestamp);
      end
    end
  end
`endif

endmodule
