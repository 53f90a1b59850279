// Per-qubit staging queues and the arbiter in front of a FIFO
//
// Each qubit owns a two-entry queue that takes a descriptor in any cycle. A
// round-robin arbiter moves one record per cycle into a register in front of
// the FIFO while the FIFO has a free slot. A descriptor that finds its queue
// full is dropped, unless the arbiter empties a slot of that queue in the same
// cycle. The result stream queues record descriptors here and the decoder port
// its beats.

`include "aq_assert.svh"

module aq_stream_stage
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16,
    parameter type item_t = record_desc_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic         [NUM_QUBITS-1:0] record_valid_i,
    input  item_t        [NUM_QUBITS-1:0] record_i,
    input  logic                          space_i,
    output logic                          grant_o,
    output logic                          move_valid_o,
    output item_t                         move_record_o,
    output logic         [NUM_QUBITS-1:0] drop_o,
    output logic                          pending_o
);

  logic         [NUM_QUBITS-1:0] nonempty;
  logic         [NUM_QUBITS-1:0] grant;
  logic         [NUM_QUBITS-1:0] drop_d;
  item_t        [NUM_QUBITS-1:0] front;

  // Queues
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_queue
    item_t              slot_q      [2];
    logic         [1:0] count_q;
    logic               read_sel_q;
    logic               write_sel_q;
    logic               full;
    logic               push;
    logic               pop;

    assign full = count_q == 2'd2;
    assign pop = grant[q];
    assign push = record_valid_i[q] && (!full || pop);
    assign drop_d[q] = record_valid_i[q] && full && !pop;
    assign nonempty[q] = count_q != 2'd0;
    assign front[q] = slot_q[read_sel_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q     <= '0;
        read_sel_q  <= 1'b0;
        write_sel_q <= 1'b0;
      end else begin
        count_q <= count_q + 2'(push) - 2'(pop);
        if (push) begin
          write_sel_q <= !write_sel_q;
        end
        if (pop) begin
          read_sel_q <= !read_sel_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        slot_q[write_sel_q] <= record_i[q];
      end
    end

    `AQ_ASSERT(a_count_bound, count_q <= 2'd2, clk_i, rst_ni)
    `AQ_ASSERT(a_pop_nonempty, pop |-> count_q != 2'd0, clk_i, rst_ni)
    `AQ_ASSERT_KNOWN(a_valid_known, record_valid_i[q], clk_i, rst_ni)
  end

  // Arbiter
  aq_stream_arbiter #(
      .WIDTH(NUM_QUBITS)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(nonempty),
      .ready_i  (space_i),
      .grant_o  (grant)
  );

  // The arbiter grants whenever the FIFO has space and a queue holds a record. We take that from
  // the requests rather than from the one-hot grant, whose round-robin mask would sit on the path
  // into the FIFO's reservation count.
  assign grant_o = space_i && (|nonempty);

  // Move register
  item_t move_record_d;

  always_comb begin
    move_record_d = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      move_record_d |= grant[q] ? front[q] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_o <= 1'b0;
      drop_o       <= '0;
      pending_o    <= 1'b0;
    end else begin
      move_valid_o <= grant_o;
      drop_o       <= drop_d;
      pending_o    <= (|nonempty) || move_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_o) begin
      move_record_o <= move_record_d;
    end
  end

  `AQ_ASSERT(a_grant_any, grant_o == (|grant), clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_move_valid_known, move_valid_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_pending_known, pending_o, clk_i, rst_ni)

endmodule
