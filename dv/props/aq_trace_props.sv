// Trace unit checks: a shadow of every bin's counts and sums against the status and the host reads

module aq_trace_props
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS   = MAX_QUBITS,
    parameter int unsigned ENTRIES      = TRACE_ENTRIES,
    parameter int unsigned SAMPLE_WIDTH = DDC_WIDTH,
    parameter int unsigned SUM_WIDTH    = TRACE_SUM_WIDTH
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic          [NUM_QUBITS-1:0][2*SAMPLE_WIDTH-1:0] sample_i,
    input window_tag_t   [NUM_QUBITS-1:0]                     tag_i,
    input cause_t        [NUM_QUBITS-1:0]                     causes_i,
    input logic          [NUM_QUBITS-1:0]                     flush_i,
    input trace_cfg_t                                         cfg_i,
    input trace_status_t                                      status_o,
    input logic                                               host_req_i,
    input logic          [TRACE_ADDR_WIDTH-1:0]               host_addr_i,
    input logic          [SUM_WIDTH-1:0]                      host_rdata_o,
    input logic                                               host_error_o
);

  localparam int unsigned Bins = TRACE_BINS;
  localparam int unsigned QubitWidth = NUM_QUBITS > 1 ? $clog2(NUM_QUBITS) : 1;
  localparam int unsigned EntryWidth = ENTRIES > 1 ? $clog2(ENTRIES) : 1;

  typedef logic signed [SAMPLE_WIDTH-1:0] sample_t;
  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic [TRACE_COUNT_WIDTH-1:0] count_t;
  typedef logic [TRACE_EVENT_WIDTH-1:0] event_t;
  typedef logic [$clog2(TRACE_ADD_DEPTH + 1)-1:0] drain_t;

  function automatic event_t bump(input event_t value, input logic add);
    return add && value != '1 ? value + 1'b1 : value;
  endfunction

  // Tap: each qubit's sample, tag and causes one cycle later, and the qubit selected then. A
  // flush of the qubit stops what it loads, because those samples reach the tap after the flush
  // cycle.
  logic        [NUM_QUBITS-1:0][2*SAMPLE_WIDTH-1:0] tap_sample_q;
  window_tag_t [NUM_QUBITS-1:0]                     tap_tag_q;
  cause_t      [NUM_QUBITS-1:0]                     tap_causes_q;
  qubit_id_t                                        tap_qubit_q;

  always_ff @(posedge clk_i) begin
    tap_sample_q <= sample_i;
    tap_causes_q <= causes_i;
    tap_qubit_q  <= cfg_i.qubit;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      tap_tag_q[q] <= !rst_ni || flush_i[q] ? '0 : tag_i[q];
    end
  end

  // Run state as the status shows it from the next cycle
  logic                      arm_q;
  count_t      [Bins-1:0]    count_q;
  window_len_t [Bins-1:0]    length_q;
  logic        [Bins-1:0]    invalid_q;
  event_t      [Bins-1:0]    tainted_q;
  event_t      [Bins-1:0]    skipped_q;
  event_t      [Bins-1:0]    mismatch_q;

  // The window being added: its bin, qubit and length, the entry of its next sample, whether it is
  // the bin's first and whether a sample so far had a fault
  logic                      adding_q;
  logic                      add_bin_q;
  logic [QubitWidth-1:0]     add_qubit_q;
  window_len_t               add_length_q;
  window_len_t               add_entry_q;
  logic                      add_first_q;
  logic                      add_fault_q;
  drain_t                    drain_q;

  // Sums of every bin. The first window of a bin writes its entries and later ones add, so entries
  // at or past the bin's length keep old values that no read returns.
  sum_t                      sum_i_q [Bins][ENTRIES];
  sum_t                      sum_q_q [Bins][ENTRIES];

  // Capture test of the window whose first sample is at the tap
  logic                      arm_rise;
  count_t      [Bins-1:0]    count_now;
  window_len_t [Bins-1:0]    length_now;
  logic        [Bins-1:0]    invalid_now;
  event_t      [Bins-1:0]    tainted_now;
  event_t      [Bins-1:0]    skipped_now;
  event_t      [Bins-1:0]    mismatch_now;
  logic [QubitWidth-1:0]     selected;
  window_tag_t               test_tag;
  logic                      test_bin;
  logic                      candidate;
  logic                      skip;
  logic                      mismatch;
  logic                      capture;
  logic                      capture_stop;
  sample_t                   test_i;
  sample_t                   test_q;

  assign arm_rise = cfg_i.arm && !arm_q;
  assign selected = QubitWidth'(cfg_i.qubit);
  assign test_tag = 32'(cfg_i.qubit) < NUM_QUBITS && tap_qubit_q == cfg_i.qubit ? tap_tag_q[selected]
                                                                                 : '0;
  assign test_bin = test_tag.trace.bin;
  assign test_i = sample_t'(tap_sample_q[selected][SAMPLE_WIDTH-1:0]);
  assign test_q = sample_t'(tap_sample_q[selected][2*SAMPLE_WIDTH-1:SAMPLE_WIDTH]);

  always_comb begin
    for (int b = 0; b < Bins; b++) begin
      count_now[b]    = arm_rise ? '0 : count_q[b];
      length_now[b]   = arm_rise ? '0 : length_q[b];
      invalid_now[b]  = arm_rise ? '0 : invalid_q[b];
      tainted_now[b]  = arm_rise ? '0 : tainted_q[b];
      skipped_now[b]  = arm_rise ? '0 : skipped_q[b];
      mismatch_now[b] = arm_rise ? '0 : mismatch_q[b];
    end
  end

  assign candidate = test_tag.in_window && test_tag.first && test_tag.trace.capture && cfg_i.arm
      && (!test_bin || cfg_i.two_bins) && count_now[test_bin] < cfg_i.windows;
  assign skip = candidate && (tap_causes_q[selected] & cfg_i.skip_mask) != '0;
  assign mismatch = candidate && !skip && count_now[test_bin] != '0
      && length_now[test_bin] != test_tag.length;
  assign capture = candidate && !skip && !mismatch;
  assign capture_stop = capture && flush_i[selected];

  // Sample of the window being added
  window_tag_t add_tag;
  sample_t     add_i;
  sample_t     add_q;
  logic        add_last;
  logic        add_stop;
  logic        add_end;
  logic        add_fault;

  assign add_tag = tap_tag_q[add_qubit_q];
  assign add_i = sample_t'(tap_sample_q[add_qubit_q][SAMPLE_WIDTH-1:0]);
  assign add_q = sample_t'(tap_sample_q[add_qubit_q][2*SAMPLE_WIDTH-1:SAMPLE_WIDTH]);
  assign add_last = adding_q && add_entry_q == add_length_q - 1'b1;
  assign add_stop = adding_q && !add_last && flush_i[add_qubit_q];
  assign add_end = add_last || add_stop;
  assign add_fault = add_fault_q || add_tag.fault;

  // Status and done
  logic busy;
  logic done;

  assign busy = adding_q || drain_q != '0;
  assign done = cfg_i.arm && count_now[0] == cfg_i.windows
      && (!cfg_i.two_bins || count_now[1] == cfg_i.windows) && !busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      arm_q      <= 1'b0;
      count_q    <= '0;
      length_q   <= '0;
      invalid_q  <= '0;
      tainted_q  <= '0;
      skipped_q  <= '0;
      mismatch_q <= '0;
      adding_q   <= 1'b0;
      drain_q    <= '0;
    end else begin
      arm_q      <= cfg_i.arm;
      count_q    <= count_now;
      length_q   <= length_now;
      invalid_q  <= invalid_now;
      tainted_q  <= tainted_now;
      skipped_q  <= skipped_now;
      mismatch_q <= mismatch_now;

      // test
      skipped_q[test_bin]  <= bump(skipped_now[test_bin], skip);
      mismatch_q[test_bin] <= bump(mismatch_now[test_bin], mismatch);
      if (capture) begin
        count_q[test_bin] <= count_now[test_bin] + 1'b1;
        if (count_now[test_bin] == '0) begin
          length_q[test_bin] <= test_tag.length;
        end
      end

      // add
      if (add_last && add_fault) begin
        tainted_q[add_bin_q] <= bump(tainted_now[add_bin_q], 1'b1);
      end
      if (add_stop) begin
        invalid_q[add_bin_q] <= 1'b1;
      end
      if (capture_stop) begin
        invalid_q[test_bin] <= 1'b1;
      end

      // busy
      adding_q <= (adding_q && !add_end) || (capture && !capture_stop);
      if ((adding_q && add_end) || capture_stop) begin
        drain_q <= drain_t'(TRACE_ADD_DEPTH);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
    end

    if (capture) begin
      add_bin_q    <= test_bin;
      add_qubit_q  <= selected;
      add_length_q <= test_tag.length;
      add_entry_q  <= window_len_t'(1);
      add_first_q  <= count_now[test_bin] == '0;
      add_fault_q  <= test_tag.fault;
    end else if (adding_q) begin
      add_entry_q <= add_entry_q + 1'b1;
      add_fault_q <= add_fault;
    end
  end

  // Sums. The window being added and a window tested in its last sample's cycle may share a bin,
  // and then they write different entries.
  always_ff @(posedge clk_i) begin
    if (rst_ni && adding_q && 32'(add_entry_q) < ENTRIES) begin
      if (add_first_q) begin
        sum_i_q[add_bin_q][EntryWidth'(add_entry_q)] <= SUM_WIDTH'(add_i);
        sum_q_q[add_bin_q][EntryWidth'(add_entry_q)] <= SUM_WIDTH'(add_q);
      end else begin
        sum_i_q[add_bin_q][EntryWidth'(add_entry_q)] <=
            sum_i_q[add_bin_q][EntryWidth'(add_entry_q)] + SUM_WIDTH'(add_i);
        sum_q_q[add_bin_q][EntryWidth'(add_entry_q)] <=
            sum_q_q[add_bin_q][EntryWidth'(add_entry_q)] + SUM_WIDTH'(add_q);
      end
    end
    if (rst_ni && capture) begin
      if (count_now[test_bin] == '0) begin
        sum_i_q[test_bin][0] <= SUM_WIDTH'(test_i);
        sum_q_q[test_bin][0] <= SUM_WIDTH'(test_q);
      end else begin
        sum_i_q[test_bin][0] <= sum_i_q[test_bin][0] + SUM_WIDTH'(test_i);
        sum_q_q[test_bin][0] <= sum_q_q[test_bin][0] + SUM_WIDTH'(test_q);
      end
    end
  end

  // Host reads, decided in the cycle after the request and answered in the one after that
  logic                        read_q;
  logic [TRACE_ADDR_WIDTH-1:0] read_addr_q;
  logic                        read_bin;
  logic [TRACE_ENTRY_WIDTH-1:0] read_entry;
  logic                        read_accept;
  sum_t                        read_expected;
  logic                        answer_q;
  logic                        answer_accept_q;
  logic                        answer_checked_q;
  sum_t                        answer_expected_q;

  assign read_bin = read_addr_q[TRACE_ADDR_WIDTH-1];
  assign read_entry = read_addr_q[TRACE_ENTRY_WIDTH:1];
  assign read_accept = !(cfg_i.arm && !done) && !busy;

  always_comb begin
    read_expected = '0;
    if (count_now[read_bin] != '0 && 32'(read_entry) < 32'(length_now[read_bin])
        && 32'(read_entry) < ENTRIES) begin
      read_expected = read_addr_q[0] ? sum_q_q[read_bin][EntryWidth'(read_entry)]
                                     : sum_i_q[read_bin][EntryWidth'(read_entry)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      answer_q <= 1'b0;
    end else begin
      read_q   <= host_req_i;
      answer_q <= read_q;
    end
    read_addr_q       <= host_addr_i;
    answer_accept_q   <= read_accept && !invalid_q[read_bin];
    answer_checked_q  <= read_accept && !invalid_q[read_bin];
    answer_expected_q <= read_expected;
  end

  // Properties
  for (genvar b = 0; b < Bins; b++) begin : g_bin
    a_trace_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_o.bin[b].count == count_q[b])
      else $error("assertion %s failed", "a_trace_count");
    a_trace_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_o.bin[b].length == length_q[b])
      else $error("assertion %s failed", "a_trace_length");
    a_trace_invalid : assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_o.bin[b].invalid == invalid_q[b])
      else $error("assertion %s failed", "a_trace_invalid");
    a_trace_tainted : assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_o.bin[b].tainted == tainted_q[b])
      else $error("assertion %s failed", "a_trace_tainted");
    a_trace_skipped : assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_o.bin[b].skipped == skipped_q[b])
      else $error("assertion %s failed", "a_trace_skipped");
    a_trace_mismatch : assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_o.bin[b].mismatch == mismatch_q[b])
      else $error("assertion %s failed", "a_trace_mismatch");
  end

  a_trace_armed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.armed == cfg_i.arm)
    else $error("assertion %s failed", "a_trace_armed");
  a_trace_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.busy == busy)
    else $error("assertion %s failed", "a_trace_busy");
  a_trace_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_o.done == done)
    else $error("assertion %s failed", "a_trace_done");
  a_trace_read_refused : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !answer_q || host_error_o == !answer_accept_q)
    else $error("assertion %s failed", "a_trace_read_refused");
  a_trace_read_sum : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(answer_q && answer_checked_q) || host_rdata_o == answer_expected_q)
    else $error("assertion %s failed", "a_trace_read_sum");

endmodule
