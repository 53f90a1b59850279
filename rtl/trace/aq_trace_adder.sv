// Trace word pipeline: the samples of a group of four entries are collected while the group's word
// is read from the sums RAM, added to it lane by lane and written back. A write that meets a read
// waits in a one-word buffer. A read takes the newest copy of its word, which can be in the adder,
// in the sum waiting for the port or in the buffer before it is in the RAM. The first window of a
// bin adds to zero and never reads.

`include "aq_assert.svh"

module aq_trace_adder
  import aq_pkg::*;
#(
    parameter  int unsigned WORDS         = TRACE_BINS * TRACE_ENTRIES / TRACE_WORD_ENTRIES,
    parameter  int unsigned SAMPLE_WIDTH  = DDC_WIDTH,
    parameter  int unsigned SUM_WIDTH     = TRACE_SUM_WIDTH,
    localparam int unsigned WordAddrWidth = $clog2(WORDS),
    localparam int unsigned SlotWidth     = $clog2(TRACE_WORD_ENTRIES),
    localparam int unsigned WordWidth     = TRACE_WORD_ENTRIES * 2 * SUM_WIDTH
) (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // samples of captured windows, one per cycle, Q in the upper half
    input  logic                      sample_valid_i,
    input  logic [2*SAMPLE_WIDTH-1:0] sample_i,
    input  logic [ WordAddrWidth-1:0] word_i,
    input  logic [     SlotWidth-1:0] slot_i,
    input  logic                      fresh_i,
    input  logic                      close_i,
    // host reads, answered in the next cycle
    input  logic                      host_req_i,
    input  logic [ WordAddrWidth-1:0] host_word_i,
    output logic [     WordWidth-1:0] host_rdata_o,
    output logic                      pending_o
);

  localparam int unsigned Lanes = 2 * TRACE_WORD_ENTRIES;

  typedef logic [Lanes-1:0][SAMPLE_WIDTH-1:0] samples_t;
  typedef logic [Lanes-1:0][SUM_WIDTH-1:0] word_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;

  `AQ_STATIC_ASSERT(s_words, WORDS == 2 ** WordAddrWidth)
  `AQ_STATIC_ASSERT(s_widths, SUM_WIDTH > SAMPLE_WIDTH && $bits(word_t) == WordWidth)

  function automatic logic [SUM_WIDTH-1:0] widen(logic [SAMPLE_WIDTH-1:0] sample);
    return {{(SUM_WIDTH - SAMPLE_WIDTH) {sample[SAMPLE_WIDTH-1]}}, sample};
  endfunction

  // Port use
  logic read;
  logic write_buffer;
  logic write_sum;
  logic move;

  assign read = sample_valid_i && slot_i == '0 && !fresh_i;

  // Collect
  samples_t   collect_q;
  samples_t   collect_d;
  word_addr_t collect_word_q;
  logic       collect_fresh_q;

  always_comb begin
    collect_d = collect_q;
    if (slot_i == '0) begin
      collect_d = '0;
    end
    collect_d[2*slot_i]   = sample_i[SAMPLE_WIDTH-1:0];
    collect_d[2*slot_i+1] = sample_i[2*SAMPLE_WIDTH-1:SAMPLE_WIDTH];
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      collect_q <= collect_d;
    end
    if (sample_valid_i && slot_i == '0) begin
      collect_word_q  <= word_i;
      collect_fresh_q <= fresh_i;
    end
  end

  // Closed group
  logic       close_q;
  logic       add_q;
  samples_t   group_q;
  word_addr_t group_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
      add_q   <= 1'b0;
    end else begin
      close_q <= sample_valid_i && close_i;
      add_q   <= close_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_q) begin
      group_q      <= collect_q;
      group_word_q <= collect_word_q;
    end
  end

  // Add
  word_t old_q;
  word_t sum_d;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      sum_d[l] = old_q[l] + widen(group_q[l]);
    end
  end

  // Sum waiting for the port
  word_t      sum_q;
  word_addr_t sum_word_q;
  logic       sum_pending_q;
  logic       sum_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_pending_q <= 1'b0;
      sum_seen_q    <= 1'b0;
    end else begin
      sum_pending_q <= add_q || (sum_pending_q && !write_sum && !move);
      sum_seen_q    <= sum_seen_q || add_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_q) begin
      sum_q      <= sum_d;
      sum_word_q <= group_word_q;
    end
  end

  // Write buffer. It always drains before the sum behind it, so a word never passes an older copy
  // of itself.
  word_t      buffer_q;
  word_addr_t buffer_word_q;
  logic       buffer_valid_q;

  assign write_buffer = buffer_valid_q && !read && !host_req_i;
  assign write_sum = sum_pending_q && !buffer_valid_q && !read && !host_req_i;
  assign move = sum_pending_q && !write_sum && (!buffer_valid_q || write_buffer);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= 1'b0;
    end else begin
      buffer_valid_q <= move || (buffer_valid_q && !write_buffer);
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      buffer_q      <= sum_q;
      buffer_word_q <= sum_word_q;
    end
  end

  // RAM
  logic       ram_req;
  logic       ram_we;
  word_addr_t ram_addr;
  word_t      ram_wdata;
  word_t      ram_rdata;

  assign ram_req = read || host_req_i || write_buffer || write_sum;
  assign ram_we = write_buffer || write_sum;
  assign ram_wdata = write_buffer ? buffer_q : sum_q;

  always_comb begin
    if (read) begin
      ram_addr = word_i;
    end else if (host_req_i) begin
      ram_addr = host_word_i;
    end else if (write_buffer) begin
      ram_addr = buffer_word_q;
    end else begin
      ram_addr = sum_word_q;
    end
  end

  aq_ram_1p #(
      .DEPTH(WORDS),
      .WIDTH(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign host_rdata_o = ram_rdata;

  // Old word, newest copy first: the add of this cycle, the sum, the buffer, then the RAM. A write
  // in this cycle is not in the RAM's answer yet, and only the sum or the buffer can make it.
  logic       read_q;
  word_addr_t read_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_word_q <= word_i;
    end
  end

  // A fresh group adds to zero, which is loaded in the cycle it closes. No read of another group
  // lands then, because the next group's read answers one cycle later at the earliest.
  logic forward_add;
  logic forward_sum;
  logic forward_buffer;

  assign forward_add = add_q && group_word_q == read_word_q;
  assign forward_sum = sum_seen_q && sum_word_q == read_word_q;
  assign forward_buffer = buffer_valid_q && buffer_word_q == read_word_q;

  always_ff @(posedge clk_i) begin
    if (close_q && collect_fresh_q) begin
      old_q <= '0;
    end else if (read_q) begin
      if (forward_add) begin
        old_q <= sum_d;
      end else if (forward_sum) begin
        old_q <= sum_q;
      end else if (forward_buffer) begin
        old_q <= buffer_q;
      end else begin
        old_q <= ram_rdata;
      end
    end
  end

  assign pending_o = close_q || add_q || read_q || sum_pending_q || buffer_valid_q;

  // Assertions

  `AQ_ASSERT_KNOWN(a_control_known, {sample_valid_i, host_req_i}, clk_i, rst_ni)
  `AQ_ASSERT(a_sample_known, sample_valid_i |-> !$isunknown({slot_i, word_i, fresh_i, close_i}),
             clk_i, rst_ni)
  `AQ_ASSERT_ONEHOT0(a_one_access, {read, host_req_i, write_buffer, write_sum}, clk_i, rst_ni)
  `AQ_ASSERT(a_host_quiet, host_req_i |-> !pending_o && !sample_valid_i, clk_i, rst_ni)
  `AQ_ASSERT(a_buffer_room, add_q |-> !sum_pending_q || write_sum || move, clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // The add takes the word read for its own group, and a group is read or fresh throughout
  logic       group_fresh_q;
  word_addr_t old_word_q;
  logic       old_valid_q;
  logic       open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_valid_q <= 1'b0;
      open_q      <= 1'b0;
    end else begin
      if (read_q) begin
        old_valid_q <= 1'b1;
      end else if (add_q) begin
        old_valid_q <= 1'b0;
      end
      if (sample_valid_i) begin
        open_q <= !close_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      old_word_q <= read_word_q;
    end
    if (close_q) begin
      group_fresh_q <= collect_fresh_q;
    end
  end

  `AQ_ASSERT(a_add_has_word, add_q && !group_fresh_q |-> old_valid_q && old_word_q == group_word_q,
             clk_i, rst_ni)
  `AQ_ASSERT(a_fresh_zero_alone, close_q && collect_fresh_q |-> !read_q, clk_i, rst_ni)
  `AQ_ASSERT(a_group_order, sample_valid_i |-> (slot_i == '0) == !open_q, clk_i, rst_ni)
  `AQ_ASSERT(
      a_group_same_word,
      sample_valid_i && slot_i != '0 |-> word_i == collect_word_q && fresh_i == collect_fresh_q,
      clk_i, rst_ni)
`endif

  `AQ_COVER(c_buffer_used, move, clk_i, rst_ni)
  `AQ_COVER(c_forward_add, read_q && forward_add, clk_i, rst_ni)
  `AQ_COVER(c_forward_sum, read_q && !forward_add && forward_sum, clk_i, rst_ni)
  `AQ_COVER(c_forward_buffer, read_q && !forward_add && !forward_sum && forward_buffer, clk_i,
            rst_ni)

endmodule
