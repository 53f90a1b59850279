// Trace averaging: every bin's sums, counts and status against a shadow, and the host's reads

module fv_trace
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS   = 2,
    parameter int unsigned ENTRIES      = 8,
    parameter int unsigned SAMPLE_WIDTH = 4,
    parameter int unsigned SUM_WIDTH    = 8
) (
    input logic                                       clk_i,
    input logic        [NUM_QUBITS-1:0][2*SAMPLE_WIDTH-1:0] sample_i,
    input window_tag_t [NUM_QUBITS-1:0]                     tag_i,
    input cause_t      [NUM_QUBITS-1:0]                     causes_i,
    input logic        [NUM_QUBITS-1:0]                     flush_i,
    // TRACE_CTRL writes in their execute cycle
    input logic                                             write_i,
    input trace_cfg_t                                       write_data_i,
    input logic                                             host_req_i,
    input logic        [TRACE_ADDR_WIDTH-1:0]               host_addr_i
);

  // Reset in the first cycle only
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // TRACE_CTRL as the register block keeps it
  localparam trace_cfg_t CfgReset = trace_cfg_t'(32'h0001_1A00);

  trace_cfg_t    cfg_q;
  trace_status_t status;
  logic          write_refused;
  logic          disarm;

  assign disarm = cfg_q.arm && !write_data_i.arm;
  assign write_refused = status.busy || (!disarm && (cfg_q.arm || write_data_i.windows == '0
      || 32'(write_data_i.windows) > TRACE_MAX_WINDOWS || 32'(write_data_i.qubit) >= NUM_QUBITS));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else if (write_i && !write_refused) begin
      if (disarm) begin
        cfg_q.arm <= 1'b0;
      end else begin
        cfg_q <= write_data_i;
      end
    end
  end

  // Unit under proof
  logic [SUM_WIDTH-1:0] host_rdata;
  logic                 host_error;

  aq_trace #(
      .NUM_QUBITS  (NUM_QUBITS),
      .ENTRIES     (ENTRIES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .SUM_WIDTH   (SUM_WIDTH)
  ) u_trace (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (sample_i),
      .tag_i       (tag_i),
      .causes_i    (causes_i),
      .flush_i     (flush_i),
      .cfg_i       (cfg_q),
      .status_o    (status),
      .host_req_i  (host_req_i),
      .host_addr_i (host_addr_i),
      .host_rdata_o(host_rdata),
      .host_error_o(host_error)
  );

  aq_trace_props #(
      .NUM_QUBITS  (NUM_QUBITS),
      .ENTRIES     (ENTRIES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .SUM_WIDTH   (SUM_WIDTH)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (sample_i),
      .tag_i       (tag_i),
      .causes_i    (causes_i),
      .flush_i     (flush_i),
      .cfg_i       (cfg_q),
      .status_o    (status),
      .host_req_i  (host_req_i),
      .host_addr_i (host_addr_i),
      .host_rdata_o(host_rdata),
      .host_error_o(host_error)
  );

  // Windows: one at a time per qubit, 4 to ENTRIES samples with first, last, index, length and
  // flags as the converter interface gives them, back to back or apart. A flush abandons the
  // window and clears the down-converter, so the next cycle carries no sample of that qubit.
  logic        [NUM_QUBITS-1:0] open_q;
  logic        [NUM_QUBITS-1:0] flushed_q;
  window_tag_t [NUM_QUBITS-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (!rst_ni || flush_i[q]) begin
        open_q[q] <= 1'b0;
      end else if (tag_i[q].in_window) begin
        open_q[q] <= !tag_i[q].last;
      end
      flushed_q[q] <= rst_ni && flush_i[q];
      tag_q[q] <= tag_i[q];
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (rst_ni) begin
        if (flushed_q[q]) begin
          assume (!tag_i[q].in_window);
        end else if (open_q[q]) begin
          assume (tag_i[q].in_window && !tag_i[q].first);
          assume (tag_i[q].index == tag_q[q].index + 1'b1);
          assume (tag_i[q].length == tag_q[q].length && tag_i[q].trace == tag_q[q].trace
              && tag_i[q].tag == tag_q[q].tag);
          assume (tag_i[q].last == (32'(tag_i[q].index) == 32'(tag_i[q].length) - 1));
        end else if (tag_i[q].in_window) begin
          assume (tag_i[q].first && !tag_i[q].last && tag_i[q].index == '0);
          assume (32'(tag_i[q].length) >= MIN_WINDOW && 32'(tag_i[q].length) <= ENTRIES);
          assume (!tag_i[q].tag.herald || !tag_i[q].trace.capture);
        end
      end
    end
  end

  // The bus takes one read and one write at a time. A read's cycle 2 comes at least 7 cycles after
  // the one before (RVALID in cycle 6, the next address one cycle after the handshake), and a
  // write's execute cycle at least 6 after the one before.
  localparam int unsigned ReadGap = 7;
  localparam int unsigned WriteGap = 6;

  logic [2:0] read_gap_q;
  logic [2:0] write_gap_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_gap_q  <= 3'(ReadGap);
      write_gap_q <= 3'(WriteGap);
    end else begin
      read_gap_q  <= host_req_i ? 3'd1 : read_gap_q == 3'(ReadGap) ? read_gap_q : read_gap_q + 1'b1;
      write_gap_q <= write_i ? 3'd1 : write_gap_q == 3'(WriteGap) ? write_gap_q : write_gap_q + 1'b1;
    end
  end

  always_comb begin
    assume (rst_ni || (!host_req_i && !write_i));
    assume (!host_req_i || 32'(read_gap_q) == ReadGap);
    assume (!write_i || 32'(write_gap_q) == WriteGap);
  end

  // RAM port. In the decision cycle of an accepted read of a stored entry the port's one access is
  // a read of that entry's word, and in every other cycle it is used only while the capture path
  // may use it, when the unit is armed and not done, or busy. So the two never meet.
  localparam int unsigned WordWidth = $clog2(TRACE_BINS * ENTRIES / TRACE_WORD_ENTRIES);

  logic                 ram_host;
  logic                 ram_host_stored;
  logic [WordWidth-1:0] ram_host_word;
  logic                 ram_capture;

  assign ram_host = u_props.read_q && u_props.read_accept && !u_props.invalid_q[u_props.read_bin];
  assign ram_host_stored = ram_host && u_props.count_now[u_props.read_bin] != '0
      && 32'(u_props.read_entry) < 32'(u_props.length_now[u_props.read_bin]);
  assign ram_host_word = WordWidth'(32'(u_props.read_bin) * ENTRIES / TRACE_WORD_ENTRIES
      + 32'(u_props.read_entry) / TRACE_WORD_ENTRIES);
  assign ram_capture = (cfg_q.arm && !u_props.done) || u_props.busy;

  // Covers, each seen through a later read of the sums that it touched: a read of a word that is
  // still being added and one of a word in the write buffer, both taking the newer copy, the
  // buffer holding a word, and both bins done. The first three name the adder's own registers.
  logic forward_sum;
  logic forward_buffer;
  logic buffer_held;
  logic both_done;
  logic [3:0] seen_q;
  logic [3:0] answer_seen_q;

  assign forward_sum = u_trace.u_adder.read_q
      && (u_trace.u_adder.forward_add || u_trace.u_adder.forward_sum);
  assign forward_buffer = u_trace.u_adder.read_q && !u_trace.u_adder.forward_add
      && !u_trace.u_adder.forward_sum && u_trace.u_adder.forward_buffer;
  assign buffer_held = u_trace.u_adder.buffer_valid_q;
  assign both_done = status.done && cfg_q.two_bins && status.bin[1].count != '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_q | {both_done, buffer_held, forward_buffer, forward_sum};
    end
    answer_seen_q <= seen_q;
  end

  always_comb begin
    if (rst_ni) begin
      if (u_props.answer_q && u_props.answer_checked_q && host_rdata != '0) begin
        c_forward_sum : cover (answer_seen_q[0]);
        c_forward_buffer : cover (answer_seen_q[1]);
        c_buffer_held : cover (answer_seen_q[2]);
        c_both_done : cover (answer_seen_q[3]);
      end
      c_refused : cover (u_props.answer_q && host_error && status.busy);
      c_skipped : cover (u_props.skip);
      c_mismatch : cover (u_props.mismatch);
      c_tainted : cover (status.bin[0].tainted != '0);
      c_invalid : cover (status.bin[0].invalid);
    end
  end

endmodule

// Checks at the trace unit's RAM port, bound into its wrapper
module fv_trace_ram #(
    parameter int unsigned ADDR_WIDTH = 2
) (
    input logic                  clk_i,
    input logic                  req_i,
    input logic                  we_i,
    input logic [ADDR_WIDTH-1:0] addr_i
);

  a_trace_ram_host : assert property (@(posedge clk_i) disable iff (!fv_trace.rst_ni)
      !fv_trace.ram_host_stored || (req_i && !we_i && 32'(addr_i) == 32'(fv_trace.ram_host_word)));
  a_trace_ram_owner : assert property (@(posedge clk_i) disable iff (!fv_trace.rst_ni)
      !req_i || fv_trace.ram_host || fv_trace.ram_capture);

endmodule

bind aq_ram_1p fv_trace_ram #(
    .ADDR_WIDTH(AddrWidth)
) u_trace_ram (
    .clk_i (clk_i),
    .req_i (req_i),
    .we_i  (we_i),
    .addr_i(addr_i)
);
