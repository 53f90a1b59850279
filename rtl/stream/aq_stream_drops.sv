// Drop counting and drop reporting
//
// Several queues can drop in one cycle, but the status port takes one drop per
// cycle. We count the drops of every cycle for the sequence counter at once,
// keep a per-qubit backlog of drops not yet reported, and report them one per
// cycle in round-robin order. A grant leaves the backlog one cycle later, from
// a register, so the pending flags count the grant of the last cycle apart.

`include "aq_assert.svh"

module aq_stream_drops
  import aq_pkg::*;
#(
    parameter  int unsigned NUM_QUBITS = 16,
    localparam int unsigned CountWidth = $clog2(NUM_QUBITS + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic      [NUM_QUBITS-1:0] drop_i,
    output logic      [CountWidth-1:0] count_o,
    output logic                       drop_o,
    output qubit_id_t                  drop_qubit_o
);

  // The backlog is as wide as the host's event counters, so it cannot wrap
  // before they do.
  localparam int unsigned BacklogWidth = COUNTER_WIDTH;

  typedef logic [BacklogWidth-1:0] backlog_t;

  backlog_t  [NUM_QUBITS-1:0] backlog_q;
  logic      [NUM_QUBITS-1:0] pending_q;
  logic      [NUM_QUBITS-1:0] pick;
  logic      [NUM_QUBITS-1:0] picked_q;
  logic      [CountWidth-1:0] count_d;
  qubit_id_t                  pick_qubit;

  // Drops of one cycle
  always_comb begin
    count_d = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      count_d += CountWidth'(drop_i[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_o <= '0;
    end else begin
      count_o <= count_d;
    end
  end

  // Backlog per qubit

  // The grant comes late in the cycle from the arbiter, and as a select it would
  // reach all 32 bits of every backlog. We register it and take it off the
  // backlog in the next cycle, so the backlog holds the drops not yet reported
  // plus the one granted in the last cycle (picked_q).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= '0;
    end else begin
      picked_q <= pick;
    end
  end

  // The backlog counts in two halves, so that no carry runs through more than
  // 16 bits. The high half steps on flags that are set a cycle ahead, when the
  // low half is all ones or all zeros.
  localparam int unsigned HalfWidth = BacklogWidth / 2;

  typedef logic [HalfWidth-1:0] half_t;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_backlog
    logic  more_than_one;
    logic  exactly_one;
    logic  up;
    logic  down;
    half_t low;
    half_t high;
    logic  low_ones_q;
    logic  low_zeros_q;

    assign low = backlog_q[q][HalfWidth-1:0];
    assign high = backlog_q[q][BacklogWidth-1:HalfWidth];
    assign up = drop_i[q] && !picked_q[q];
    assign down = !drop_i[q] && picked_q[q];

    // Drops left to report, once the last grant is taken off
    assign more_than_one = picked_q[q] ? backlog_q[q] > backlog_t'(2) : backlog_q[q] > backlog_t'(1);
    assign exactly_one = picked_q[q] ? backlog_q[q] == backlog_t'(2) : backlog_q[q] == backlog_t'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        backlog_q[q] <= '0;
        low_ones_q   <= 1'b0;
        low_zeros_q  <= 1'b1;
        pending_q[q] <= 1'b0;
      end else begin
        if (up) begin
          backlog_q[q][HalfWidth-1:0] <= low + 1'b1;
          low_ones_q <= low == half_t'('1 - 1);
          low_zeros_q <= low == '1;
        end else if (down) begin
          backlog_q[q][HalfWidth-1:0] <= low - 1'b1;
          low_ones_q <= low == '0;
          low_zeros_q <= low == half_t'(1);
        end
        if (up && low_ones_q) begin
          backlog_q[q][BacklogWidth-1:HalfWidth] <= high + 1'b1;
        end else if (down && low_zeros_q) begin
          backlog_q[q][BacklogWidth-1:HalfWidth] <= high - 1'b1;
        end
        pending_q[q] <= drop_i[q] || more_than_one || (exactly_one && !pick[q]);
      end
    end

    `AQ_ASSERT(a_pending_matches, pending_q[q] == (backlog_q[q] != backlog_t'(picked_q[q])), clk_i,
               rst_ni)
    `AQ_ASSERT(a_picked_counted, picked_q[q] |-> backlog_q[q] != '0, clk_i, rst_ni)
    `AQ_ASSERT(a_backlog_no_wrap, drop_i[q] |-> backlog_q[q] != '1, clk_i, rst_ni)
    `AQ_ASSERT(a_low_flags, low_ones_q == (low == '1) && low_zeros_q == (low == '0), clk_i, rst_ni)
  end

  // Report one drop per cycle
  aq_stream_arbiter #(
      .WIDTH(NUM_QUBITS)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(pending_q),
      .ready_i  (1'b1),
      .grant_o  (pick)
  );

  always_comb begin
    pick_qubit = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      pick_qubit |= pick[q] ? qubit_id_t'(q) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_o       <= 1'b0;
      drop_qubit_o <= '0;
    end else begin
      drop_o       <= |pick;
      drop_qubit_o <= pick_qubit;
    end
  end

  `AQ_STATIC_ASSERT(s_qubit_ids_fit, NUM_QUBITS <= 2 ** QUBIT_ID_WIDTH)

endmodule
