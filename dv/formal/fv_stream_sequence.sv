// Sequence numbers in the ring, result stream with an abstract AXI memory

module fv_stream_sequence
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 2
) (
    input logic                  clk_i,
    input logic [NUM_QUBITS-1:0] record_valid_i,
    input logic                  enable_i,
    input logic                  full_mode_i,
    input logic                  awready_i,
    input logic                  wready_i,
    input logic                  bvalid_i,
    input logic                  bfail_i
);

  localparam int unsigned MaxBursts = STREAM_MAX_BURSTS;
  localparam int unsigned BurstIndexWidth = $clog2(MaxBursts);
  localparam int unsigned BeatBytes = AXI_DATA_WIDTH / 8;
  // The counter moves by at most NUM_QUBITS + 1 per cycle, so within the proof depth the low bits
  // of every number and count are exact. The gap check also needs the drop budget below 2^SeqBits,
  // which long traces exceed (256 drops while records wait), so it only holds bounded.
  localparam int unsigned SeqBits = 8;

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [BurstIndexWidth-1:0] burst_index_t;

  // Reset in the first cycle only
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // Descriptors carry only their qubit, every other field is 0
  record_desc_t [NUM_QUBITS-1:0] record;

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      record[q] = '0;
      record[q].qubit = qubit_id_t'(q);
    end
  end

  // Ring of 4 KB at address 0, and software keeps tail at 0
  stream_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = enable_i;
    cfg.full_mode = full_mode_i;
    cfg.ring_size_log2 = RING_SIZE_WIDTH'(12);
  end

  logic                             awvalid;
  logic      [    AXI_ID_WIDTH-1:0] awid;
  logic      [  AXI_ADDR_WIDTH-1:0] awaddr;
  logic      [                 7:0] awlen;
  logic      [                 2:0] awsize;
  logic      [                 1:0] awburst;
  logic                             wvalid;
  logic      [  AXI_DATA_WIDTH-1:0] wdata;
  logic      [AXI_DATA_WIDTH/8-1:0] wstrb;
  logic                             wlast;
  logic                             bready;
  logic                             drop;
  qubit_id_t                        drop_qubit;
  logic      [                31:0] head;
  logic                             error;
  logic                             tail_error;
  logic                             busy;
  logic                             bvalid;

  aq_result_stream #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .record_valid_i (record_valid_i),
      .record_i       (record),
      .drop_o         (drop),
      .drop_qubit_o   (drop_qubit),
      .head_o         (head),
      .error_o        (error),
      .tail_error_o   (tail_error),
      .busy_o         (busy),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready_i),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  (bfail_i ? 2'b10 : 2'b00)
  );

  // Memory side: a response only for a burst whose address and last beat were taken
  logic aw_done;
  logic w_done;
  logic b_done;
  logic [4:0] aw_count_q;
  logic [4:0] w_count_q;
  logic [4:0] b_count_q;
  logic [4:0] owed;

  assign aw_done = awvalid && awready_i;
  assign w_done = wvalid && wready_i && wlast;
  assign b_done = bvalid;
  assign owed = (aw_count_q < w_count_q ? aw_count_q : w_count_q) - b_count_q;
  assign bvalid = bvalid_i && owed != '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + 5'(aw_done);
      w_count_q  <= w_count_q + 5'(w_done);
      b_count_q  <= b_count_q + 5'(b_done);
    end
  end

  // The mode is a setting that software does not change here
  logic full_mode_q;

  always_ff @(posedge clk_i) begin
    full_mode_q <= full_mode_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (full_mode_i == full_mode_q);
    end
  end

  // Drops refused by the staging queues
  seq_t drops_q;
  seq_t drops_now;

  always_comb begin
    drops_now = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      drops_now += seq_t'(u_stream.u_stage.drop_o[q]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drops_q <= '0;
    end else begin
      drops_q <= drops_q + drops_now;
    end
  end

  // Run start
  logic start;

  assign start = u_stream.u_writer.restart_o;

  // Chain of records in write-data order, rewound at a start to the last record in the ring
  logic                second_half_q;
  logic                record_beat;
  seq_t                beat_seq;
  seq_t                delta;
  logic                chain_any_q;
  seq_t                chain_seq_q;
  seq_t                chain_gap_q;
  logic                ring_any_q;
  seq_t                ring_seq_q;
  seq_t                ring_gap_q;
  logic                failed_q;
  logic         [31:0] head_model_q;
  seq_t                burst_seq_q   [MaxBursts];
  seq_t                burst_gap_q   [MaxBursts];
  logic                burst_any_q   [MaxBursts];
  logic         [ 7:0] burst_len_q   [MaxBursts];
  burst_index_t        w_index;
  burst_index_t        b_index;
  burst_index_t        aw_index;

  assign record_beat = wvalid && wready_i && !(full_mode_q && second_half_q);
  assign beat_seq = wdata[SeqBits-1:0];
  assign delta = beat_seq - chain_seq_q;
  assign w_index = w_count_q[BurstIndexWidth-1:0];
  assign b_index = b_count_q[BurstIndexWidth-1:0];
  assign aw_index = aw_count_q[BurstIndexWidth-1:0];

  // The stream registers a response at the port and acts on it one cycle later, so the model takes
  // each response a cycle after b_done, with the burst it belongs to
  logic b_taken_q;
  logic b_fail_q;
  logic taken_any_q;
  seq_t taken_seq_q;
  seq_t taken_gap_q;
  logic [7:0] taken_len_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_taken_q <= 1'b0;
    end else begin
      b_taken_q <= b_done;
    end
    b_fail_q <= bfail_i;
    if (b_done) begin
      taken_any_q <= burst_any_q[b_index];
      taken_seq_q <= burst_seq_q[b_index];
      taken_gap_q <= burst_gap_q[b_index];
      taken_len_q <= burst_len_q[b_index];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      second_half_q <= 1'b0;
      chain_any_q   <= 1'b0;
      chain_seq_q   <= '0;
      chain_gap_q   <= '0;
      ring_any_q    <= 1'b0;
      ring_seq_q    <= '0;
      ring_gap_q    <= '0;
      failed_q      <= 1'b0;
      head_model_q  <= '0;
    end else begin
      if (wvalid && wready_i && full_mode_q) begin
        second_half_q <= !second_half_q;
      end

      if (start) begin
        chain_any_q <= ring_any_q;
        chain_seq_q <= ring_seq_q;
        chain_gap_q <= ring_gap_q;
      end else if (record_beat) begin
        chain_any_q <= 1'b1;
        chain_seq_q <= beat_seq;
        chain_gap_q <= chain_any_q ? chain_gap_q + delta - seq_t'(1) : beat_seq;
      end

      if (start) begin
        failed_q <= 1'b0;
        head_model_q <= '0;
      end else if (b_taken_q && b_fail_q) begin
        failed_q <= 1'b1;
      end else if (b_taken_q && !failed_q) begin
        ring_any_q   <= taken_any_q;
        ring_seq_q   <= taken_seq_q;
        ring_gap_q   <= taken_gap_q;
        head_model_q <= head_model_q + (32'(taken_len_q) + 32'd1) * BeatBytes;
      end
    end
  end

  // The chain after the last beat of each burst, for the ring when its response is OKAY
  always_ff @(posedge clk_i) begin
    if (aw_done) begin
      burst_len_q[aw_index] <= awlen;
    end
    if (w_done) begin
      burst_any_q[w_index] <= chain_any_q || record_beat;
      burst_seq_q[w_index] <= record_beat ? beat_seq : chain_seq_q;
      burst_gap_q[w_index] <= !record_beat ? chain_gap_q
                            : chain_any_q ? chain_gap_q + delta - seq_t'(1) : beat_seq;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // every record follows the one before it, with gaps only for drops
      if (record_beat && chain_any_q) begin
        a_seq_step : assert (delta != '0 && delta <= drops_q - chain_gap_q + seq_t'(1));
      end
      if (record_beat && !chain_any_q) begin
        a_seq_first : assert (beat_seq <= drops_q);
      end
      // head counts the bursts acknowledged before the first failure of the run
      a_head : assert (head == head_model_q);
      a_error : assert (!failed_q || error || start);
    end
  end

  // Reach: a failure with two bursts outstanding, then a resend that is acknowledged
  logic failed_with_two_q;
  logic resent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      failed_with_two_q <= 1'b0;
      resent_q <= 1'b0;
    end else begin
      if (b_done && bfail_i && !failed_q && (aw_count_q - b_count_q) >= 5'd2) begin
        failed_with_two_q <= 1'b1;
      end
      if (failed_with_two_q && start) begin
        resent_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_resend_okay : cover (resent_q && b_done && !bfail_i && !failed_q);
    end
  end

endmodule
