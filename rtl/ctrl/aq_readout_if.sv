// Readout channel interface: depletion triggers to the readout trigger ports.
//
// Every window requested with the DEPLETE flag waits in a short queue of its qubit until two cycles
// before its last word. It is then placed into a one-bit-per-cycle delay line at the position of
// the qubit's depletion delay, so it reaches the port register exactly that many cycles after the
// last word, and no trigger is ever merged or moved. We sample readout_ready_i in the port cycle
// and report a dropped trigger one cycle later. A flush empties the queue and the line.

`include "aq_assert.svh"

module aq_readout_if
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                                    clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL // the queue compares the low bits of the cycle count
    input  time_t                                                   now_i,
    // verilator lint_on UNUSEDSIGNAL
    // window requests of the engines, with their DEPLETE flag
    input  logic        [NUM_QUBITS-1:0]                            win_req_i,
    // verilator lint_off UNUSEDSIGNAL // only the length is needed here
    input  window_req_t [NUM_QUBITS-1:0]                            win_req_data_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [NUM_QUBITS-1:0]                            win_deplete_i,
    // settings, stable while a trigger of the qubit is pending
    input  logic        [NUM_QUBITS-1:0][DEPLETION_DELAY_WIDTH-1:0] delay_i,
    input  pulse_id_t   [NUM_QUBITS-1:0]                            pulse_i,
    input  logic        [NUM_QUBITS-1:0]                            flush_i,
    // ports
    output logic        [NUM_QUBITS-1:0]                            readout_valid_o,
    output pulse_id_t   [NUM_QUBITS-1:0]                            readout_pulse_o,
    input  logic        [NUM_QUBITS-1:0]                            readout_ready_i,
    output logic        [NUM_QUBITS-1:0]                            fault_o,
    output logic        [NUM_QUBITS-1:0]                            busy_o
);

  // A window requested in cycle c has its last word on the port in c + EndOffset + length. Its
  // queue entry is due InsertLead cycles earlier: the due flag is registered, and the insert stage
  // writes the line in the cycle before the last word, so a trigger placed at position d is on the
  // port d cycles after the last word.
  localparam int unsigned EndOffset = WINDOW_LEAD - 1;
  localparam int unsigned InsertLead = 2;
  localparam int unsigned DueOffset = EndOffset - InsertLead;
  localparam int unsigned DueWidth = 12;
  localparam int unsigned LineLength = DEPLETION_DELAY_MAX + 1;

  // Two queued windows are enough. Windows of one qubit never overlap, so the window after next is
  // requested at least length + MIN_WINDOW cycles after the first one, which has left the queue
  // length + DueOffset cycles after its request.
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned PointerWidth = $clog2(QueueDepth);

  typedef logic [DueWidth-1:0] due_t;
  typedef logic [DEPLETION_DELAY_WIDTH-1:0] delay_t;

  `AQ_STATIC_ASSERT(g_end_offset, WINDOW_LEAD >= 1 + InsertLead)
  `AQ_STATIC_ASSERT(g_queue_depth, DueOffset < MIN_WINDOW && QueueDepth == 2 ** PointerWidth)
  `AQ_STATIC_ASSERT(g_due_range, MAX_WINDOW + DueOffset < 2 ** DueWidth)
  `AQ_STATIC_ASSERT(g_line_length, LineLength == 2 ** DEPLETION_DELAY_WIDTH)

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_qubit

    // Queue of windows waiting for their end
    logic                    push;
    logic                    due;
    logic [  QueueDepth-1:0] entry_valid_q;
    due_t [  QueueDepth-1:0] entry_due_q;
    logic [PointerWidth-1:0] write_pointer_q;
    logic [PointerWidth-1:0] read_pointer_q;

    assign push = win_req_i[q] && win_deplete_i[q] && !flush_i[q];
    assign due = entry_valid_q[read_pointer_q]
        && entry_due_q[read_pointer_q] == now_i[DueWidth-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_valid_q   <= '0;
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
      end else if (flush_i[q]) begin
        entry_valid_q   <= '0;
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
      end else begin
        if (due) begin
          entry_valid_q[read_pointer_q] <= 1'b0;
          read_pointer_q <= read_pointer_q + 1'b1;
        end
        if (push) begin
          entry_valid_q[write_pointer_q] <= 1'b1;
          write_pointer_q <= write_pointer_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        entry_due_q[write_pointer_q] <= now_i[DueWidth-1:0]
            + due_t'(win_req_data_i[q].length) + due_t'(DueOffset);
      end
    end

    // Insert stage, the delay is read here
    logic   insert_q;
    delay_t insert_delay_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        insert_q <= 1'b0;
      end else begin
        insert_q <= due && !flush_i[q];
      end
    end

    always_ff @(posedge clk_i) begin
      if (due) begin
        insert_delay_q <= delay_i[q];
      end
    end

    // Delay line, position 0 drives the port
    logic [LineLength-1:0] line_q;
    logic [LineLength-1:0] line_shifted;
    logic [LineLength-1:0] line_insert;
    logic [LineLength-1:0] line_d;
    logic                  line_busy_q;

    assign line_shifted = line_q >> 1;
    assign line_insert = insert_q ? LineLength'(1) << insert_delay_q : '0;
    assign line_d = flush_i[q] ? '0 : line_shifted | line_insert;

    // The OR over the line is taken from the shifted bits and the insert flag rather than from
    // line_d, which keeps the position decoder out of the path to the busy flag.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q      <= '0;
        line_busy_q <= 1'b0;
      end else begin
        line_q      <= line_d;
        line_busy_q <= !flush_i[q] && (|line_shifted || insert_q);
      end
    end

    // Port
    pulse_id_t pulse_q;

    always_ff @(posedge clk_i) begin
      if (line_d[0]) begin
        pulse_q <= pulse_i[q];
      end
    end

    assign readout_valid_o[q] = line_q[0];
    assign readout_pulse_o[q] = pulse_q;

    // Fault report one cycle after the port cycle. A flush in the port cycle leaves the trigger on
    // the port but reports nothing.
    logic check_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_q    <= 1'b0;
        fault_o[q] <= 1'b0;
      end else begin
        check_q    <= line_q[0] && !flush_i[q];
        fault_o[q] <= line_q[0] && !flush_i[q] && !readout_ready_i[q];
      end
    end

    // Busy from the request through the fault report
    logic pending;

    assign pending   = |entry_valid_q || insert_q || line_busy_q;
    assign busy_o[q] = (win_req_i[q] && win_deplete_i[q]) || pending || check_q;

    // Assertions
    `AQ_ASSERT_KNOWN(a_request_known, {win_req_i[q], flush_i[q]}, clk_i, rst_ni)
    `AQ_ASSERT(a_deplete_known, win_req_i[q] |-> !$isunknown(win_deplete_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_length_known,
               win_req_i[q] && win_deplete_i[q] |-> !$isunknown(win_req_data_i[q].length), clk_i,
               rst_ni)
    `AQ_ASSERT(a_delay_known, due |-> !$isunknown(delay_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_pulse_known, line_d[0] |-> !$isunknown(pulse_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_ready_known, readout_valid_o[q] |-> !$isunknown(readout_ready_i[q]), clk_i, rst_ni)
    `AQ_ASSERT_KNOWN(a_valid_known, readout_valid_o[q], clk_i, rst_ni)
    `AQ_ASSERT_KNOWN(a_fault_known, fault_o[q], clk_i, rst_ni)
    `AQ_ASSERT_KNOWN(a_busy_known, busy_o[q], clk_i, rst_ni)

    `AQ_ASSERT(a_queue_room, push |-> !entry_valid_q[write_pointer_q], clk_i, rst_ni)
    `AQ_ASSERT(a_no_merge, insert_q && !flush_i[q] |-> !line_shifted[insert_delay_q], clk_i, rst_ni)
    `AQ_ASSERT(a_fault_after_port, fault_o[q] |-> $past(readout_valid_o[q] && !flush_i[q]), clk_i,
               rst_ni)
    `AQ_ASSERT(a_drop_reported,
               readout_valid_o[q] && !readout_ready_i[q] && !flush_i[q] |=> fault_o[q], clk_i,
               rst_ni)
    `AQ_ASSERT(a_taken_silent, readout_valid_o[q] && readout_ready_i[q] |=> !fault_o[q], clk_i,
               rst_ni)
    `AQ_ASSERT(a_busy_covers_port, readout_valid_o[q] |-> busy_o[q], clk_i, rst_ni)
    `AQ_ASSERT(a_busy_covers_report, readout_valid_o[q] && !flush_i[q] |=> busy_o[q], clk_i, rst_ni)
    `AQ_ASSERT(a_flush_idle, flush_i[q] |=> !busy_o[q] && !readout_valid_o[q] && !fault_o[q], clk_i,
               rst_ni)

    // The settings are copied only into a drained qubit
    `AQ_ASSERT(a_delay_stable, pending |-> $stable(delay_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_pulse_stable, pending |-> $stable(pulse_i[q]), clk_i, rst_ni)

    `AQ_COVER(c_taken, readout_valid_o[q] && readout_ready_i[q], clk_i, rst_ni)
    `AQ_COVER(c_dropped, readout_valid_o[q] && !readout_ready_i[q], clk_i, rst_ni)
    `AQ_COVER(c_delay_zero, insert_q && insert_delay_q == '0, clk_i, rst_ni)
    `AQ_COVER(c_delay_max, insert_q && insert_delay_q == delay_t'(DEPLETION_DELAY_MAX), clk_i,
              rst_ni)
    `AQ_COVER(c_queue_full, &entry_valid_q, clk_i, rst_ni)
    `AQ_COVER(c_flush_pending, flush_i[q] && pending, clk_i, rst_ni)
    `AQ_COVER(c_flush_queued, flush_i[q] && |entry_valid_q, clk_i, rst_ni)
    `AQ_COVER(c_flush_port, flush_i[q] && readout_valid_o[q], clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
    // Reference of the port cycles. Every flagged request expects its trigger in E + d, computed
    // on the whole cycle count, and the triggers must come in that order and at those cycles.
    localparam int unsigned ExpectDepth = 2 * DEPLETION_PENDING;
    localparam int unsigned ExpectWidth = $clog2(ExpectDepth);

    time_t [ExpectDepth-1:0] expect_q;
    logic  [ExpectWidth-1:0] expect_head_q;
    logic  [ExpectWidth-1:0] expect_tail_q;
    logic  [  ExpectWidth:0] expect_count_q;
    time_t                   expect_head;
    logic                    expect_push;
    logic                    expect_pop;

    assign expect_head = expect_q[expect_head_q];
    assign expect_push = push;
    assign expect_pop  = readout_valid_o[q] && expect_count_q != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expect_head_q  <= '0;
        expect_tail_q  <= '0;
        expect_count_q <= '0;
      end else if (flush_i[q]) begin
        expect_head_q  <= '0;
        expect_tail_q  <= '0;
        expect_count_q <= '0;
      end else begin
        expect_head_q <= expect_head_q + ExpectWidth'(expect_pop);
        expect_tail_q <= expect_tail_q + ExpectWidth'(expect_push);
        expect_count_q <= expect_count_q + (ExpectWidth + 1)'(expect_push)
            - (ExpectWidth + 1)'(expect_pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (expect_push) begin
        expect_q[expect_tail_q] <= now_i + time_t'(EndOffset) + time_t'(win_req_data_i[q].length)
            + time_t'(delay_i[q]);
      end
    end

    `AQ_ASSERT(a_trigger_expected,
               readout_valid_o[q] |-> expect_count_q != '0 && expect_head == now_i, clk_i, rst_ni)
    `AQ_ASSERT(a_trigger_not_missed,
               expect_count_q != '0 |-> expect_head > now_i
               || (expect_head == now_i && readout_valid_o[q]),
               clk_i, rst_ni)
    `AQ_ASSERT(a_pending_bound, 32'(expect_count_q) <= DEPLETION_PENDING + QueueDepth, clk_i,
               rst_ni)
    `AQ_ASSERT(a_busy_covers_expected, expect_count_q != '0 |-> busy_o[q], clk_i, rst_ni)
    `AQ_COVER(c_line_full, $countones(line_q) == DEPLETION_PENDING, clk_i, rst_ni)
`endif
  end

endmodule
