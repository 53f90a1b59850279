// Trace averaging: adds sample n of every captured window of the selected qubit into entry n of one
// of two bins of sums, for the host's mean traces.
//
// The selected qubit's down-converter output is registered at the tap, and a window of that qubit
// is tested at its first sample against the settings and the bin's counts of that cycle. A captured
// window's samples then go to the word pipeline one per clock, which reads, adds and writes the
// RAM a group of four entries at a time. The host reads the sums only while no window is being
// added and the run is done or disarmed, so the two never share the RAM.

`include "aq_assert.svh"

module aq_trace
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS   = MAX_QUBITS,
    parameter int unsigned ENTRIES      = TRACE_ENTRIES,
    parameter int unsigned SAMPLE_WIDTH = DDC_WIDTH,
    parameter int unsigned SUM_WIDTH    = TRACE_SUM_WIDTH
) (
    input  logic                                                     clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                                                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    // down-converter outputs of every qubit, with their tags, causes and flushes
    input  logic          [      NUM_QUBITS-1:0][2*SAMPLE_WIDTH-1:0] sample_i,
    input  window_tag_t   [      NUM_QUBITS-1:0]                     tag_i,
    input  cause_t        [      NUM_QUBITS-1:0]                     causes_i,
    input  logic          [      NUM_QUBITS-1:0]                     flush_i,
    // settings and status
    input  trace_cfg_t                                               cfg_i,
    output trace_status_t                                            status_o,
    // host window reads, answered two cycles after the request
    input  logic                                                     host_req_i,
    input  logic          [TRACE_ADDR_WIDTH-1:0]                     host_addr_i,
    output logic          [       SUM_WIDTH-1:0]                     host_rdata_o,
    output logic                                                     host_error_o
);

  localparam int unsigned EntryWidth = $clog2(ENTRIES);
  localparam int unsigned SlotWidth = $clog2(TRACE_WORD_ENTRIES);
  localparam int unsigned Words = TRACE_BINS * ENTRIES / TRACE_WORD_ENTRIES;
  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned WordWidth = TRACE_WORD_ENTRIES * 2 * SUM_WIDTH;
  localparam int unsigned BinWidth = $clog2(TRACE_BINS);
  localparam int unsigned TailWidth = $clog2(TRACE_ADD_DEPTH + 1);

  typedef logic [2*SAMPLE_WIDTH-1:0] sample_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [BinWidth-1:0] bin_t;

  // The part of a window tag the unit keeps at the tap
  typedef struct packed {
    logic        capture;
    bin_t        bin;
    window_len_t length;
    logic        first;
    logic        last;
    logic        fault;
  } tap_tag_t;

  `AQ_STATIC_ASSERT(s_qubit_count, NUM_QUBITS >= 1 && NUM_QUBITS <= MAX_QUBITS)
  `AQ_STATIC_ASSERT(s_entries, ENTRIES == 2 ** EntryWidth && ENTRIES >= 2 * TRACE_WORD_ENTRIES)
  `AQ_STATIC_ASSERT(s_entry_width, EntryWidth <= TRACE_ENTRY_WIDTH)
  `AQ_STATIC_ASSERT(s_bins, TRACE_BINS == 2 && $bits(tag_i[0].trace.bin) == BinWidth)
  `AQ_STATIC_ASSERT(s_widths, SUM_WIDTH > SAMPLE_WIDTH)

  function automatic logic [TRACE_EVENT_WIDTH-1:0] bump(logic [TRACE_EVENT_WIDTH-1:0] events);
    return (events == '1) ? events : events + 1'b1;
  endfunction

  // Tap: the selected qubit's sample, tag and causes, registered. A flush drops the sample of its
  // own cycle, whose tap cycle is past the halt. A window being added keeps its qubit to its end.
  logic      active_q;
  qubit_id_t keep_qubit_q;
  qubit_id_t select;
  logic      in_valid;
  tap_tag_t  in_tag;
  sample_t   in_sample;
  cause_t    in_causes;
  logic      tap_valid_q;
  qubit_id_t tap_qubit_q;
  tap_tag_t  tap_tag_q;
  sample_t   tap_sample_q;
  cause_t    tap_causes_q;

  assign select = active_q ? keep_qubit_q : cfg_i.qubit;

  always_comb begin
    in_valid  = 1'b0;
    in_tag    = '0;
    in_sample = '0;
    in_causes = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (select == qubit_id_t'(q)) begin
        in_valid = tag_i[q].in_window && !flush_i[q];
        in_tag = '{
            capture: tag_i[q].trace.capture,
            bin: tag_i[q].trace.bin,
            length: tag_i[q].length,
            first: tag_i[q].first,
            last: tag_i[q].last,
            fault: tag_i[q].fault
        };
        in_sample = sample_i[q];
        in_causes = causes_i[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
      tap_qubit_q <= '0;
    end else begin
      tap_valid_q <= in_valid;
      tap_qubit_q <= select;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      tap_tag_q    <= in_tag;
      tap_sample_q <= in_sample;
    end
    tap_causes_q <= in_causes;
  end

  // The tap's view of this cycle, and the flush of its qubit
  logic     tap_valid;
  tap_tag_t tap_tag;
  sample_t  tap_sample;
  cause_t   tap_causes;
  logic     flush;

  assign tap_valid  = tap_valid_q;
  assign tap_tag    = tap_tag_q;
  assign tap_sample = tap_sample_q;
  assign tap_causes = tap_causes_q;

  always_comb begin
    flush = 1'b0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (tap_qubit_q == qubit_id_t'(q)) begin
        flush = flush_i[q];
      end
    end
  end

  // Run state. An arm clears the counts in its own cycle, so a window tested then sees the new run.
  logic                               armed_q;
  logic                               arm_rise;
  trace_bin_status_t [TRACE_BINS-1:0] bin_q;
  trace_bin_status_t [TRACE_BINS-1:0] bin_d;
  logic                               busy;
  logic                               done;
  logic              [TRACE_BINS-1:0] bin_full;

  assign arm_rise = cfg_i.arm && !armed_q;

  always_comb begin
    for (int b = 0; b < TRACE_BINS; b++) begin
      bin_full[b] = (arm_rise ? cfg_i.windows == '0 : bin_q[b].count == cfg_i.windows) ||
          (b != 0 && !cfg_i.two_bins);
    end
  end

  assign done = cfg_i.arm && &bin_full && !busy;

  // Capture test at the first sample. Each bin's terms are formed from its own registers, and the
  // sample's bin picks them late, to keep the selected tag off the compares.
  logic                  start;
  logic                  candidate;
  logic                  skip;
  logic                  mismatch;
  logic                  capture;
  bin_t                  tap_bin;
  logic [TRACE_BINS-1:0] room;
  logic [TRACE_BINS-1:0] held;
  logic [TRACE_BINS-1:0] same_length;

  always_comb begin
    for (int b = 0; b < TRACE_BINS; b++) begin
      room[b] = (arm_rise ? cfg_i.windows != '0 : bin_q[b].count < cfg_i.windows) &&
          (b == 0 || cfg_i.two_bins);
      held[b] = !arm_rise && bin_q[b].count != '0;
      same_length[b] = bin_q[b].length == tap_tag.length;
    end
  end

  assign tap_bin = tap_tag.bin;
  assign start = tap_valid && tap_tag.first && !active_q && tap_qubit_q == cfg_i.qubit;
  assign candidate = start && tap_tag.capture && cfg_i.arm && room[tap_bin];
  assign skip = |(tap_causes & cfg_i.skip_mask);
  assign mismatch = held[tap_bin] && !same_length[tap_bin];
  assign capture = candidate && !skip && !mismatch;

  // Window being added
  bin_t                   keep_bin_q;
  logic                   fresh_q;
  entry_t                 entry_q;
  logic                   fault_q;
  logic   [TailWidth-1:0] tail_q;
  logic                   window_sample;
  logic                   window_end;
  bin_t                   window_bin;
  logic                   window_fresh;
  entry_t                 entry;
  logic                   fault_seen;

  assign window_sample = capture || (active_q && tap_valid);
  assign window_end = window_sample && (tap_tag.last || flush);
  assign window_bin = active_q ? keep_bin_q : tap_bin;
  assign window_fresh = active_q ? fresh_q : !held[tap_bin];
  assign entry = active_q ? entry_q : '0;
  assign fault_seen = (active_q && fault_q) || tap_tag.fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b0;
      active_q     <= 1'b0;
      keep_qubit_q <= '0;
      keep_bin_q   <= '0;
      fresh_q      <= 1'b0;
      entry_q      <= '0;
      fault_q      <= 1'b0;
      tail_q       <= '0;
    end else begin
      armed_q  <= cfg_i.arm;
      active_q <= window_sample && !window_end;
      if (capture) begin
        keep_qubit_q <= tap_qubit_q;
        keep_bin_q   <= tap_bin;
        fresh_q      <= window_fresh;
      end
      if (window_sample) begin
        entry_q <= entry + 1'b1;
        fault_q <= fault_seen;
      end
      if (window_end) begin
        tail_q <= TailWidth'(TRACE_ADD_DEPTH);
      end else if (tail_q != '0) begin
        tail_q <= tail_q - 1'b1;
      end
    end
  end

  assign busy = active_q || tail_q != '0;

  // Counts and flags. An arm cycle holds no window and sees empty bins, so only a skip or a capture
  // can count in it.
  always_comb begin
    for (int b = 0; b < TRACE_BINS; b++) begin
      bin_d[b] = arm_rise ? '0 : bin_q[b];
      if (candidate && skip && tap_bin == bin_t'(b)) begin
        bin_d[b].skipped = arm_rise ? TRACE_EVENT_WIDTH'(1) : bump(bin_q[b].skipped);
      end
      if (candidate && !skip && mismatch && tap_bin == bin_t'(b)) begin
        bin_d[b].mismatch = bump(bin_q[b].mismatch);
      end
      if (capture && tap_bin == bin_t'(b)) begin
        bin_d[b].count  = arm_rise ? TRACE_COUNT_WIDTH'(1) : bin_q[b].count + 1'b1;
        bin_d[b].length = tap_tag.length;
      end
      if (window_sample && tap_tag.last && fault_seen && window_bin == bin_t'(b)) begin
        bin_d[b].tainted = bump(bin_q[b].tainted);
      end
      if (window_sample && flush && !tap_tag.last && window_bin == bin_t'(b)) begin
        bin_d[b].invalid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_q <= '0;
    end else begin
      bin_q <= bin_d;
    end
  end

  always_comb begin
    status_o       = '0;
    status_o.armed = cfg_i.arm;
    status_o.busy  = busy;
    status_o.done  = done;
    status_o.bin   = bin_q;
  end

  // Samples to the word pipeline
  logic                        add_valid_q;
  sample_t                     add_sample_q;
  logic    [WordAddrWidth-1:0] add_word_q;
  logic    [    SlotWidth-1:0] add_slot_q;
  logic                        add_fresh_q;
  logic                        add_close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= window_sample;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_sample) begin
      add_sample_q <= tap_sample;
      add_word_q   <= {window_bin, entry[EntryWidth-1:SlotWidth]};
      add_slot_q   <= entry[SlotWidth-1:0];
      add_fresh_q  <= window_fresh;
      add_close_q  <= window_end || entry[SlotWidth-1:0] == '1;
    end
  end

  // Host reads, decided in the cycle after the request
  logic                         host_req_q;
  logic [ TRACE_ADDR_WIDTH-1:0] host_addr_q;
  logic                         host_idle;
  logic                         host_read;
  bin_t                         host_bin;
  logic [TRACE_ENTRY_WIDTH-1:0] host_entry;
  logic                         host_answer_q;
  logic                         host_error_q;
  logic                         host_zero_q;
  logic [          SlotWidth:0] host_lane_q;
  logic [        WordWidth-1:0] host_word;

  assign host_idle  = !(cfg_i.arm && !done) && !busy;
  assign host_read  = host_req_q && host_idle && !bin_q[host_bin].invalid;
  assign host_bin   = host_addr_q[TRACE_ADDR_WIDTH-1];
  assign host_entry = host_addr_q[TRACE_ENTRY_WIDTH:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_req_q    <= 1'b0;
      host_answer_q <= 1'b0;
      host_error_q  <= 1'b0;
    end else begin
      host_req_q    <= host_req_i;
      host_answer_q <= host_read;
      host_error_q  <= host_req_q && !host_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_req_i) begin
      host_addr_q <= host_addr_i;
    end
    if (host_read) begin
      host_zero_q <= WINDOW_LEN_WIDTH'(host_entry) >= bin_q[host_bin].length;
      host_lane_q <= {host_entry[SlotWidth-1:0], host_addr_q[0]};
    end
  end

  assign host_rdata_o = (host_answer_q && !host_zero_q) ?
      host_word[SUM_WIDTH*host_lane_q+:SUM_WIDTH] : '0;
  assign host_error_o = host_error_q;

  // Word pipeline and RAM
  logic pending;

  aq_trace_adder #(
      .WORDS       (Words),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .SUM_WIDTH   (SUM_WIDTH)
  ) u_adder (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(add_valid_q),
      .sample_i      (add_sample_q),
      .word_i        (add_word_q),
      .slot_i        (add_slot_q),
      .fresh_i       (add_fresh_q),
      .close_i       (add_close_q),
      .host_req_i    (host_read),
      .host_word_i   ({host_bin, host_entry[EntryWidth-1:SlotWidth]}),
      .host_rdata_o  (host_word),
      .pending_o     (pending)
  );

  // Tag fields the unit does not use
  logic unused_tag;

  always_comb begin
    unused_tag = 1'b0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      unused_tag ^= ^{tag_i[q].index, tag_i[q].tag};
    end
  end

  // Assertions

  `AQ_ASSERT_KNOWN(a_control_known, {flush_i, host_req_i, cfg_i.arm}, clk_i, rst_ni)
  `AQ_ASSERT(a_window_continues, active_q |-> tap_valid && !tap_tag.first, clk_i, rst_ni)
  `AQ_ASSERT(a_window_short, capture |-> tap_tag.length >= WINDOW_LEN_WIDTH'(MIN_WINDOW), clk_i,
             rst_ni)
  `AQ_ASSERT(a_window_long, capture |-> tap_tag.length <= WINDOW_LEN_WIDTH'(ENTRIES), clk_i, rst_ni)
  `AQ_ASSERT(a_entry_in_window, active_q |-> WINDOW_LEN_WIDTH'(entry_q) < bin_q[keep_bin_q].length,
             clk_i, rst_ni)
  `AQ_ASSERT(
      a_last_entry,
      window_sample && tap_tag.last |-> WINDOW_LEN_WIDTH'(entry) == bin_q[window_bin].length - 1'b1,
      clk_i, rst_ni)
  `AQ_ASSERT(a_arm_when_idle, arm_rise |-> !busy, clk_i, rst_ni)
  `AQ_ASSERT(a_qubit_held, active_q |-> cfg_i.qubit == keep_qubit_q && tap_qubit_q == keep_qubit_q,
             clk_i, rst_ni)
  `AQ_ASSERT(a_idle_when_not_busy, !busy |-> !pending && !add_valid_q, clk_i, rst_ni)
  `AQ_ASSERT(a_host_not_capture, host_read |-> !busy && !window_sample, clk_i, rst_ni)
  for (genvar b = 0; b < TRACE_BINS; b++) begin : g_bin_checks
    `AQ_ASSERT(a_count_bound, armed_q && cfg_i.arm |-> bin_q[b].count <= cfg_i.windows, clk_i,
               rst_ni)
    `AQ_ASSERT(a_length_set, bin_q[b].count != '0 |-> bin_q[b].length != '0, clk_i, rst_ni)
  end

  `AQ_COVER(c_capture, capture, clk_i, rst_ni)
  `AQ_COVER(c_back_to_back, capture && $past(window_end), clk_i, rst_ni)
  `AQ_COVER(c_stopped, window_sample && flush && !tap_tag.last, clk_i, rst_ni)
  `AQ_COVER(c_done, done && !$past(done), clk_i, rst_ni)
  `AQ_COVER(c_host_refused, host_req_q && !host_idle, clk_i, rst_ni)

endmodule
