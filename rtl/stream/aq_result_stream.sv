// Result stream from the record descriptors of every qubit to the host ring
//
// Descriptors land in per-qubit staging queues, and an arbiter moves one record
// per cycle into the record FIFO, where the record takes its sequence number.
// An AXI4 write master drains the FIFO in bursts into a ring in host memory and
// reports the acknowledged byte count as head. Descriptors that find their
// queue full are dropped, counted in the sequence numbers and reported one per
// cycle on the drop port.

`include "aq_assert.svh"

module aq_result_stream
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                clk_i,
    // verilator lint_off SYNCASYNCNET // the assertions' disable iff reads the asynchronous reset
    input  logic                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  stream_cfg_t                         cfg_i,
    input  logic         [      NUM_QUBITS-1:0] record_valid_i,
    input  record_desc_t [      NUM_QUBITS-1:0] record_i,
    // drops, one per cycle at most, with the qubit of the record
    output logic                                drop_o,
    output qubit_id_t                           drop_qubit_o,
    output logic         [                31:0] head_o,
    output logic                                error_o,
    output logic                                tail_error_o,
    output logic                                busy_o,
    // AXI4 write master
    output logic                                m_axi_awvalid_o,
    input  logic                                m_axi_awready_i,
    output logic         [    AXI_ID_WIDTH-1:0] m_axi_awid_o,
    output logic         [  AXI_ADDR_WIDTH-1:0] m_axi_awaddr_o,
    output logic         [                 7:0] m_axi_awlen_o,
    output logic         [                 2:0] m_axi_awsize_o,
    output logic         [                 1:0] m_axi_awburst_o,
    output logic                                m_axi_wvalid_o,
    input  logic                                m_axi_wready_i,
    output logic         [  AXI_DATA_WIDTH-1:0] m_axi_wdata_o,
    output logic         [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb_o,
    output logic                                m_axi_wlast_o,
    input  logic                                m_axi_bvalid_i,
    output logic                                m_axi_bready_o,
    input  logic         [    AXI_ID_WIDTH-1:0] m_axi_bid_i,
    input  logic         [                 1:0] m_axi_bresp_i
);

  localparam int unsigned DropCountWidth = $clog2(NUM_QUBITS + 1);
  localparam int unsigned PointerWidth = $clog2(RECORD_FIFO_DEPTH) + 1;
  localparam int unsigned SecondWidth = RECORD_SECOND_WIDTH;

  logic                              grant;
  logic                              space;
  logic                              move_valid;
  record_desc_t                      move_record;
  logic         [    NUM_QUBITS-1:0] stage_drop;
  logic                              stage_pending;
  logic         [DropCountWidth-1:0] drop_count;

  logic                              restart;
  logic         [  PointerWidth-1:0] stored;
  logic                              out_valid;
  logic         [AXI_DATA_WIDTH-1:0] out_beat;
  logic         [   SecondWidth-1:0] out_second;
  logic                              out_pop;
  logic                              release_records;
  logic         [  PointerWidth-1:0] release_count;

  // Staging and arbitration
  aq_stream_stage #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_stage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_valid_i(record_valid_i),
      .record_i      (record_i),
      .space_i       (space),
      .grant_o       (grant),
      .move_valid_o  (move_valid),
      .move_record_o (move_record),
      .drop_o        (stage_drop),
      .pending_o     (stage_pending)
  );

  // Drops
  aq_stream_drops #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_drops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drop_i      (stage_drop),
      .count_o     (drop_count),
      .drop_o      (drop_o),
      .drop_qubit_o(drop_qubit_o)
  );

  // Record FIFO
  aq_stream_fifo #(
      .DROP_COUNT_WIDTH(DropCountWidth)
  ) u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .grant_i        (grant),
      .space_o        (space),
      .move_valid_i   (move_valid),
      .move_record_i  (move_record),
      .drop_count_i   (drop_count),
      .stored_o       (stored),
      .restart_i      (restart),
      .out_valid_o    (out_valid),
      .out_beat_o     (out_beat),
      .out_second_o   (out_second),
      .out_pop_i      (out_pop),
      .release_i      (release_records),
      .release_count_i(release_count)
  );

  // AXI writer
  aq_stream_writer u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .written_i      (move_valid),
      .pending_i      (stage_pending),
      .stored_i       (stored),
      .restart_o      (restart),
      .out_valid_i    (out_valid),
      .out_beat_i     (out_beat),
      .out_second_i   (out_second),
      .out_pop_o      (out_pop),
      .release_o      (release_records),
      .release_count_o(release_count),
      .head_o         (head_o),
      .error_o        (error_o),
      .tail_error_o   (tail_error_o),
      .busy_o         (busy_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // Descriptors from the engines
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_descriptor_check
    `AQ_ASSERT(a_qubit_field, record_valid_i[q] |-> record_i[q].qubit == qubit_id_t'(q), clk_i,
               rst_ni)

`ifdef AQ_ASSERTIONS_ON
    // A reset plays at most one lru pulse in each of its 2^RETRY_WIDTH rounds, and a plain
    // measure at most one
    logic lru_count_legal;

    always_comb begin
      case (record_i[q].kind)
        REC_RESET: lru_count_legal = 32'(record_i[q].lru_count) <= 2 ** RETRY_WIDTH;
        REC_MEASURE: lru_count_legal = record_i[q].lru_count <= LRU_COUNT_WIDTH'(1);
        default: lru_count_legal = record_i[q].lru_count == '0;
      endcase
    end

    `AQ_ASSERT(a_lru_count_legal, record_valid_i[q] |-> lru_count_legal, clk_i, rst_ni)
`endif
  end

  `AQ_STATIC_ASSERT(s_qubit_count, NUM_QUBITS >= 1 && NUM_QUBITS <= MAX_QUBITS)
  `AQ_ASSERT_KNOWN(a_drop_known, drop_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_status_known, {head_o, error_o, tail_error_o, busy_o}, clk_i, rst_ni)

endmodule
