// In-flight list of a reset engine with the engine's window issue and cycle count, read at its pops
//
// The issue spacing is copied from the engine's ready and hold registers: a window is pushed only in
// a cycle after which the previous one has held off the next issue for its length, and only with
// room in the list. A herald window meets the same rule, because it is issued into an empty list
// long after the window before it. Lengths outside MIN_WINDOW to MAX_WINDOW are folded into that
// range, since the lane halts on such a measure and software must not program such a herald length.
// The count goes up by one in every cycle from reset, as the timebase's now_o. The engine reads the
// due window and its timestamp only with the pop, so the outputs carry them only then.

module aq_engine_inflight_issue
  import aq_pkg::*;
(
    input  logic           clk_i,
    // verilator lint_off SYNCASYNCNET // the list's assertions read the reset in disable iff
    input  logic           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic           clear_i,
    input  logic           request_i,
    input  engine_window_t window_i,
    input  window_len_t    length_i,
    output logic           push_o,
    output logic           pop_o,
    output engine_window_t due_window_o,
    output time_t          due_timestamp_o,
    output logic           empty_o,
    output logic           room_o
);

  // Cycle count
  time_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Issue spacing
  window_len_t length;
  window_len_t hold_q;
  logic        ready_q;
  logic        issue;

  always_comb begin
    if (length_i < window_len_t'(MIN_WINDOW)) begin
      length = window_len_t'(MIN_WINDOW);
    end else if (length_i > window_len_t'(MAX_WINDOW)) begin
      length = window_len_t'(MAX_WINDOW);
    end else begin
      length = length_i;
    end
  end

  assign issue  = request_i && ready_q;
  assign push_o = issue && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q  <= '0;
      ready_q <= 1'b0;
    end else begin
      if (clear_i) begin
        hold_q <= '0;
      end else if (issue) begin
        hold_q <= length - 1'b1;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      ready_q <= !clear_i && !issue && hold_q <= window_len_t'(1) && room_o;
    end
  end

  // List
  logic           pop;
  engine_window_t due_window;
  time_t          due_timestamp;

  aq_engine_inflight u_inflight (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_q),
      .clear_i        (clear_i),
      .push_i         (push_o),
      .push_window_i  (window_i),
      .push_length_i  (length),
      .pop_o          (pop),
      .due_window_o   (due_window),
      .due_timestamp_o(due_timestamp),
      .empty_o        (empty_o),
      .room_o         (room_o)
  );

  assign pop_o = pop;
  assign due_window_o = pop ? due_window : '0;
  assign due_timestamp_o = pop ? due_timestamp : '0;

endmodule
