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

`ifndef FV_NO_HELPERS
  // Helper invariants for induction. They tie the unit's tap, window state and word pipeline to
  // the checker, and say that every defined shadow sum equals the newest copy of its word plus the
  // samples still on their way to the adder.
  localparam int unsigned Words = TRACE_BINS * ENTRIES / TRACE_WORD_ENTRIES;
  localparam int unsigned Lanes = 2 * TRACE_WORD_ENTRIES;
  localparam int unsigned EntryWidth = $clog2(ENTRIES);
  localparam int unsigned SlotWidth = $clog2(TRACE_WORD_ENTRIES);

  typedef logic [Lanes-1:0][SUM_WIDTH-1:0] word_t;

  function automatic logic [SUM_WIDTH-1:0] widen(input logic [SAMPLE_WIDTH-1:0] sample);
    return SUM_WIDTH'(signed'(sample));
  endfunction

  // Both taps loaded
  logic settled_q = 1'b0;

  always_ff @(posedge clk_i) begin
    settled_q <= rst_ni;
  end

  // Newest copy of every word. The sum register stays the newest copy of its word once written,
  // as the adder's forwarding takes it, and a_sum_written holds the written copy to it.
  word_t committed[Words];
  word_t newest[Words];
  word_t expected[Words];
  logic  collect_open;
  logic  collect_live;

  assign collect_open = u_trace.add_valid_q && u_trace.add_slot_q != '0;
  assign collect_live = collect_open || u_trace.u_adder.close_q;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      committed[w] = u_trace.u_adder.u_ram.g_flops.mem_q[w];
      if (u_trace.u_adder.buffer_valid_q && 32'(u_trace.u_adder.buffer_word_q) == w) begin
        committed[w] = u_trace.u_adder.buffer_q;
      end
      if (u_trace.u_adder.sum_seen_q && 32'(u_trace.u_adder.sum_word_q) == w) begin
        committed[w] = u_trace.u_adder.sum_q;
      end
      newest[w] = committed[w];
      if (u_trace.u_adder.add_q && 32'(u_trace.u_adder.group_word_q) == w) begin
        newest[w] = u_trace.u_adder.sum_d;
      end

      // group being collected, then the sample on its way to it
      expected[w] = newest[w];
      if (collect_live && 32'(u_trace.u_adder.collect_word_q) == w) begin
        for (int l = 0; l < Lanes; l++) begin
          expected[w][l] = (u_trace.u_adder.collect_fresh_q ? '0 : expected[w][l])
              + widen(u_trace.u_adder.collect_q[l]);
        end
      end
      if (u_trace.add_valid_q && 32'(u_trace.add_word_q) == w) begin
        for (int h = 0; h < 2; h++) begin
          if (u_trace.add_slot_q == '0 && u_trace.add_fresh_q) begin
            expected[w][2*u_trace.add_slot_q+h] = '0;
          end
          expected[w][2*u_trace.add_slot_q+h] += widen(
              u_trace.add_sample_q[h*SAMPLE_WIDTH+:SAMPLE_WIDTH]);
        end
      end
    end
  end

  // Entries that a read may return: those of a valid bin within its length, less the ones that
  // the bin's first window has not written yet
  logic [TRACE_BINS-1:0][ENTRIES-1:0] defined;

  always_comb begin
    for (int b = 0; b < TRACE_BINS; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        defined[b][e] = u_props.count_q[b] != '0 && !u_props.invalid_q[b]
            && 32'(e) < 32'(u_props.length_q[b])
            && !(u_props.adding_q && u_props.add_first_q && u_props.add_bin_q == b
                 && 32'(e) >= 32'(u_props.add_entry_q));
      end
    end
  end

  logic [EntryWidth-1:0] last_entry;
  window_tag_t           tap_tag;
  window_tag_t           add_tag;

  assign last_entry = EntryWidth'(u_props.add_entry_q - 1'b1);
  assign tap_tag = u_props.tap_tag_q[u_props.tap_qubit_q[0]];
  assign add_tag = tag_q[u_props.add_qubit_q];

  always_comb begin
    if (rst_ni && settled_q) begin
      // settings and bins
      a_qubit_range : assert (32'(cfg_q.qubit) < NUM_QUBITS);
      a_armed : assert (u_trace.armed_q == u_props.arm_q);
      for (int b = 0; b < TRACE_BINS; b++) begin
        assert (u_props.count_q[b] == '0 ? u_props.length_q[b] == '0
            : 32'(u_props.length_q[b]) >= MIN_WINDOW && 32'(u_props.length_q[b]) <= ENTRIES);
      end

      // tap
      a_tap_qubit : assert (u_trace.tap_qubit_q == u_props.tap_qubit_q
          && 32'(u_props.tap_qubit_q) < NUM_QUBITS);
      a_tap_valid : assert (u_trace.tap_valid_q == tap_tag.in_window);
      a_tap_causes : assert (u_trace.tap_causes_q == u_props.tap_causes_q[u_props.tap_qubit_q[0]]);
      if (u_trace.tap_valid_q) begin
        a_tap_sample : assert (u_trace.tap_sample_q
            == u_props.tap_sample_q[u_props.tap_qubit_q[0]]);
        a_tap_fields : assert (u_trace.tap_tag_q.capture == tap_tag.trace.capture
            && u_trace.tap_tag_q.bin == tap_tag.trace.bin
            && u_trace.tap_tag_q.length == tap_tag.length
            && u_trace.tap_tag_q.first == tap_tag.first && u_trace.tap_tag_q.last == tap_tag.last
            && u_trace.tap_tag_q.fault == tap_tag.fault);
      end

      // window being added
      a_active : assert (u_trace.active_q == u_props.adding_q);
      a_tail : assert (u_trace.tail_q == u_props.drain_q
          && 32'(u_props.drain_q) <= TRACE_ADD_DEPTH);
      if (u_props.adding_q) begin
        a_add_qubit : assert (u_props.add_qubit_q == cfg_q.qubit[0]
            && u_trace.keep_qubit_q == cfg_q.qubit && u_props.tap_qubit_q == cfg_q.qubit);
        a_add_window : assert (!flushed_q[u_props.add_qubit_q] && add_tag.in_window
            && !add_tag.first && 32'(add_tag.index) == 32'(u_props.add_entry_q)
            && add_tag.length == u_props.add_length_q && add_tag.trace.bin == u_props.add_bin_q);
        a_add_bin : assert (u_props.count_q[u_props.add_bin_q] != '0
            && u_props.length_q[u_props.add_bin_q] == u_props.add_length_q);
        a_add_state : assert (u_trace.keep_bin_q == u_props.add_bin_q
            && u_trace.fresh_q == u_props.add_first_q && u_trace.fault_q == u_props.add_fault_q
            && u_trace.entry_q == EntryWidth'(u_props.add_entry_q));
      end

      // samples to the word pipeline
      a_add_valid : assert (u_trace.add_valid_q
          == (u_props.adding_q || 32'(u_props.drain_q) == TRACE_ADD_DEPTH));
      if (u_trace.add_valid_q) begin
        a_add_word : assert (u_trace.add_word_q
            == {u_props.add_bin_q, last_entry[EntryWidth-1:SlotWidth]}
            && u_trace.add_slot_q == last_entry[SlotWidth-1:0]
            && u_trace.add_fresh_q == u_props.add_first_q
            && u_trace.add_close_q == (32'(u_props.drain_q) == TRACE_ADD_DEPTH
                                       || last_entry[SlotWidth-1:0] == '1));
      end

      // group being collected
      if (collect_open) begin
        a_collect_word : assert (u_trace.u_adder.collect_word_q == u_trace.add_word_q
            && u_trace.u_adder.collect_fresh_q == u_trace.add_fresh_q);
        for (int l = 0; l < Lanes; l++) begin
          if (l / 2 >= 32'(u_trace.add_slot_q)) begin
            assert (u_trace.u_adder.collect_q[l] == '0);
          end
        end
      end
      if (u_trace.u_adder.close_q) begin
        a_close_alone : assert (!collect_open);
      end

      // old word of the group
      if (u_trace.u_adder.read_q) begin
        a_read_group : assert (collect_live && !u_trace.u_adder.collect_fresh_q
            && u_trace.u_adder.read_word_q == u_trace.u_adder.collect_word_q);
        a_read_data : assert (u_trace.u_adder.u_ram.rdata_o
            == u_trace.u_adder.u_ram.g_flops.mem_q[u_trace.u_adder.read_word_q]);
      end else if (collect_live && !u_trace.u_adder.collect_fresh_q) begin
        a_old_word : assert (u_trace.u_adder.old_q == newest[u_trace.u_adder.collect_word_q]);
      end

      // sum and write buffer
      if (u_trace.u_adder.sum_seen_q && !u_trace.u_adder.sum_pending_q) begin
        a_sum_written : assert (u_trace.u_adder.sum_q == (u_trace.u_adder.buffer_valid_q
            && u_trace.u_adder.buffer_word_q == u_trace.u_adder.sum_word_q
            ? u_trace.u_adder.buffer_q
            : word_t'(u_trace.u_adder.u_ram.g_flops.mem_q[u_trace.u_adder.sum_word_q])));
      end
      // A full buffer with a sum behind it comes only from two groups that close back to back,
      // and drains in the next cycle
      if (u_trace.u_adder.buffer_valid_q && u_trace.u_adder.sum_pending_q) begin
        a_backlog : assert (!u_trace.u_adder.read && !u_trace.u_adder.add_q);
      end
      if (u_trace.u_adder.add_q) begin
        a_buffer_room : assert (!u_trace.u_adder.sum_pending_q || u_trace.u_adder.write_sum
            || u_trace.u_adder.move);
      end

      // pipeline empty after the last window
      if (!u_trace.active_q && 32'(u_trace.tail_q) < TRACE_ADD_DEPTH - 1) begin
        a_drained_close : assert (!u_trace.u_adder.close_q && !u_trace.u_adder.read_q);
      end
      if (!u_trace.active_q && 32'(u_trace.tail_q) < TRACE_ADD_DEPTH - 2) begin
        a_drained_add : assert (!u_trace.u_adder.add_q);
      end
      if (!u_trace.active_q && 32'(u_trace.tail_q) < TRACE_ADD_DEPTH - 3) begin
        a_drained_sum : assert (!u_trace.u_adder.sum_pending_q
            && !u_trace.u_adder.buffer_valid_q);
      end

      // host reads
      a_host_request : assert (u_trace.host_req_q == u_props.read_q);
      if (u_props.read_q) begin
        a_host_address : assert (u_trace.host_addr_q == u_props.read_addr_q);
      end
      a_host_answer : assert (u_trace.host_answer_q == (u_props.answer_q && u_props.answer_accept_q)
          && u_trace.host_error_q == (u_props.answer_q && !u_props.answer_accept_q)
          && u_props.answer_checked_q == u_props.answer_accept_q);
    end
  end

  // Windows at the inputs
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_input
    always_comb begin
      if (rst_ni && settled_q) begin
        a_open : assert (open_q[q] == (!flushed_q[q] && tag_q[q].in_window && !tag_q[q].last));
        a_tap_tag : assert (u_props.tap_tag_q[q] == (flushed_q[q] ? '0 : tag_q[q]));
        if (!flushed_q[q] && tag_q[q].in_window) begin
          a_tag_length : assert (32'(tag_q[q].length) >= MIN_WINDOW
              && 32'(tag_q[q].length) <= ENTRIES);
          a_tag_index : assert (32'(tag_q[q].index) < 32'(tag_q[q].length));
          a_tag_first : assert (tag_q[q].first == (tag_q[q].index == '0));
          a_tag_last : assert (tag_q[q].last
              == (32'(tag_q[q].index) == 32'(tag_q[q].length) - 1));
          a_tag_herald : assert (!tag_q[q].tag.herald || !tag_q[q].trace.capture);
        end
      end
    end
  end

  // Shadow sums
  for (genvar b = 0; b < TRACE_BINS; b++) begin : g_sum_bin
    for (genvar e = 0; e < ENTRIES; e++) begin : g_sum_entry
      localparam int unsigned Word = b * ENTRIES / TRACE_WORD_ENTRIES + e / TRACE_WORD_ENTRIES;
      localparam int unsigned Lane = 2 * (e % TRACE_WORD_ENTRIES);

      always_comb begin
        if (rst_ni && settled_q && defined[b][e]) begin
          a_sum_i : assert (u_props.sum_i_q[b][e] == expected[Word][Lane]);
          a_sum_q : assert (u_props.sum_q_q[b][e] == expected[Word][Lane+1]);
        end
      end
    end
  end
`endif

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
