// Converter input, word alignment and window tags
//
// Every feedline word is registered at the port, and the next stage builds the aligned word from it
// and the word before, following the feedline's rotation. Per qubit we hold at most one pending
// window request, count it down to its first word and then tag the aligned words of the window with
// index, first, last, fault, the measurement tag, the trace flags and the window length. The
// pending request also starts the qubit's NCO early enough for its LO to meet window word 0 at the
// down-converter's multipliers.

`include "aq_assert.svh"

module aq_adc_if
  import aq_pkg::*;
#(
    parameter int unsigned NUM_FEEDLINES = 2,
    parameter int unsigned QUBITS_PER_FEEDLINE = 8,
    localparam int unsigned NumQubits = NUM_FEEDLINES * QUBITS_PER_FEEDLINE
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  adc_word_t   [NUM_FEEDLINES-1:0]                       adc_word_i,
    input  logic        [NUM_FEEDLINES-1:0]                       adc_valid_i,
    input  logic        [NUM_FEEDLINES-1:0][  ROTATION_WIDTH-1:0] rotation_i,
    input  logic        [    NumQubits-1:0]                       win_req_i,
    input  window_req_t [    NumQubits-1:0]                       win_req_data_i,
    input  logic        [    NumQubits-1:0]                       flush_i,
    output adc_sample_t [NUM_FEEDLINES-1:0][SAMPLES_PER_WORD-1:0] aligned_o,
    output window_tag_t [    NumQubits-1:0]                       tag_o,
    output logic        [    NumQubits-1:0]                       nco_start_o,
    output logic        [    NumQubits-1:0]                       window_busy_o
);

  // The NCO is started two cycles before the window's first word is on the port. The
  // down-converter copies our aligned word into a register of its own ahead of its multipliers, so
  // the LO of word 0 must leave the NCO one cycle after aligned word 0 leaves us.
  localparam int unsigned DdcCopyDepth = 1;
  localparam int unsigned NcoLead = NCO_DEPTH - ADC_IF_DEPTH - DdcCopyDepth;
  localparam int unsigned DelayWidth = $clog2(WINDOW_LEAD);
  localparam int unsigned StartDelay = NcoLead + 1;
  localparam int unsigned StartLag = NcoLead + ADC_IF_DEPTH;

  localparam window_len_t MinLength = window_len_t'(MIN_WINDOW);
  localparam window_len_t MaxLength = window_len_t'(MAX_WINDOW);

  typedef logic [DelayWidth-1:0] delay_t;

  `AQ_STATIC_ASSERT(g_depth_check, ADC_IF_DEPTH == 2)
  `AQ_STATIC_ASSERT(g_lead_check, NCO_DEPTH > ADC_IF_DEPTH + DdcCopyDepth)
  `AQ_STATIC_ASSERT(g_delay_check, WINDOW_LEAD > StartDelay)
  `AQ_STATIC_ASSERT(g_feedline_check, NUM_FEEDLINES >= 1 && NUM_FEEDLINES <= MAX_FEEDLINES)
  `AQ_STATIC_ASSERT(g_qubit_check,
                    QUBITS_PER_FEEDLINE >= 1 && QUBITS_PER_FEEDLINE <= MAX_QUBITS_PER_FEEDLINE)
  `AQ_STATIC_ASSERT(g_window_check, MAX_WINDOW == KERNEL_DEPTH && MIN_WINDOW >= 1)

  // Port registers

  adc_word_t [NUM_FEEDLINES-1:0]                     word_q;
  adc_word_t [NUM_FEEDLINES-1:0]                     prev_q;
  logic      [NUM_FEEDLINES-1:0]                     valid_q;
  logic      [NUM_FEEDLINES-1:0]                     prev_valid_q;
  logic      [NUM_FEEDLINES-1:0][ROTATION_WIDTH-1:0] rotation_q;

  // The valid flags are reset, so the first word after reset counts its missing predecessor as
  // invalid and is flagged when the rotation is not 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      prev_valid_q <= '0;
    end else begin
      valid_q      <= adc_valid_i;
      prev_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q     <= adc_word_i;
    prev_q     <= word_q;
    rotation_q <= rotation_i;
  end

  // Alignment

  adc_sample_t [NUM_FEEDLINES-1:0][SAMPLES_PER_WORD-1:0] aligned;
  logic        [NUM_FEEDLINES-1:0]                       fault;

  for (genvar f = 0; f < NUM_FEEDLINES; f++) begin : g_feedline
    adc_sample_t [2*SAMPLES_PER_WORD-2:0] pair;
    logic        [2*SAMPLES_PER_WORD-2:0] pair_overrange;
    logic        [  SAMPLES_PER_WORD-1:0] used_overrange;

    // Rotation r delays the stream by r samples, and sample 0 of the previous word is never needed
    assign pair = {word_q[f].samples, prev_q[f].samples[SAMPLES_PER_WORD-1:1]};
    assign pair_overrange = {word_q[f].overrange, prev_q[f].overrange[SAMPLES_PER_WORD-1:1]};

    always_comb begin
      unique case (rotation_q[f])
        2'd1: begin
          aligned[f] = pair[5:2];
          used_overrange = pair_overrange[5:2];
        end
        2'd2: begin
          aligned[f] = pair[4:1];
          used_overrange = pair_overrange[4:1];
        end
        2'd3: begin
          aligned[f] = pair[3:0];
          used_overrange = pair_overrange[3:0];
        end
        default: begin
          aligned[f] = pair[6:3];
          used_overrange = pair_overrange[6:3];
        end
      endcase
    end

    assign fault[f] = |used_overrange || !valid_q[f] || (rotation_q[f] != '0 && !prev_valid_q[f]);
  end

  adc_sample_t [NUM_FEEDLINES-1:0][SAMPLES_PER_WORD-1:0] aligned_q;

  always_ff @(posedge clk_i) begin
    aligned_q <= aligned;
  end

  assign aligned_o = aligned_q;

  // Window control per qubit

  for (genvar q = 0; q < NumQubits; q++) begin : g_qubit
    localparam int unsigned Feedline = q / QUBITS_PER_FEEDLINE;

    logic         pend_valid_q;
    delay_t       pend_delay_q;
    kernel_addr_t pend_last_q;
    meas_tag_t    pend_tag_q;
    trace_tag_t   pend_trace_q;
    window_len_t  pend_length_q;
    logic         open_q;
    kernel_addr_t index_q;
    kernel_addr_t last_index_q;
    meas_tag_t    tag_q;
    trace_tag_t   trace_q;
    window_len_t  length_q;
    logic         start_q;
    window_tag_t  tag_out_q;
    logic         due;
    logic         last;
    window_tag_t  tag_now;

    // A pending request is due in the cycle its first word is on the port, and the window state
    // loaded then describes that word one cycle later, when it sits in the port register.
    assign due  = pend_valid_q && pend_delay_q == '0;
    assign last = index_q == last_index_q;

    always_comb begin
      tag_now = '0;
      if (open_q) begin
        tag_now.in_window = 1'b1;
        tag_now.first     = index_q == '0;
        tag_now.last      = last;
        tag_now.fault     = fault[Feedline];
        tag_now.index     = index_q;
        tag_now.tag       = tag_q;
        tag_now.trace     = trace_q;
        tag_now.length    = length_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_valid_q <= 1'b0;
        pend_delay_q <= '0;
        open_q       <= 1'b0;
        start_q      <= 1'b0;
        tag_out_q    <= '0;
      end else if (flush_i[q]) begin
        pend_valid_q <= 1'b0;
        open_q       <= 1'b0;
        start_q      <= 1'b0;
        tag_out_q    <= '0;
      end else begin
        if (win_req_i[q]) begin
          pend_valid_q <= 1'b1;
          pend_delay_q <= delay_t'(WINDOW_LEAD - 1);
        end else if (due) begin
          pend_valid_q <= 1'b0;
        end else if (pend_valid_q) begin
          pend_delay_q <= pend_delay_q - 1'b1;
        end
        open_q    <= due || (open_q && !last);
        start_q   <= pend_valid_q && pend_delay_q == delay_t'(StartDelay);
        tag_out_q <= tag_now;
      end
    end

    // A due request takes over even from a window that has not reached its last word. That only
    // happens after an overlapping request, which the assertions below catch.
    always_ff @(posedge clk_i) begin
      if (win_req_i[q]) begin
        pend_last_q   <= kernel_addr_t'(win_req_data_i[q].length - 1'b1);
        pend_tag_q    <= win_req_data_i[q].tag;
        pend_trace_q  <= win_req_data_i[q].trace;
        pend_length_q <= win_req_data_i[q].length;
      end
      if (due) begin
        index_q      <= '0;
        last_index_q <= pend_last_q;
        tag_q        <= pend_tag_q;
        trace_q      <= pend_trace_q;
        length_q     <= pend_length_q;
      end else if (open_q) begin
        index_q <= index_q + 1'b1;
      end
    end

    assign tag_o[q]         = tag_out_q;
    assign nco_start_o[q]   = start_q;
    assign window_busy_o[q] = pend_valid_q || open_q || tag_out_q.in_window;

    // Assertions

    // verilator lint_off SYNCASYNCNET  // disable iff reads the async reset, only in the checkers
    `AQ_ASSERT_KNOWN(a_request_known, {win_req_i[q], flush_i[q]}, clk_i, rst_ni)
    `AQ_ASSERT(a_request_data_known, win_req_i[q] |-> !$isunknown(win_req_data_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_request_length,
               win_req_i[q] |-> win_req_data_i[q].length inside {[MinLength : MaxLength]}, clk_i,
               rst_ni)
    // The new window's first word is WINDOW_LEAD cycles away, and any earlier window must have had
    // its last word on the port before it.
    `AQ_ASSERT(a_request_after_pending,
               win_req_i[q] && !flush_i[q] && pend_valid_q
               |-> 32'(pend_delay_q) + 32'(pend_last_q) < WINDOW_LEAD,
               clk_i, rst_ni)
    `AQ_ASSERT(a_request_after_open,
               win_req_i[q] && !flush_i[q] && open_q |-> 32'(last_index_q - index_q) <= WINDOW_LEAD,
               clk_i, rst_ni)
    `AQ_ASSERT(a_window_complete, due && open_q |-> last, clk_i, rst_ni)
    `AQ_ASSERT_KNOWN(a_tag_known, tag_o[q], clk_i, rst_ni)
    `AQ_ASSERT(a_first_index, tag_o[q].in_window && tag_o[q].first |-> tag_o[q].index == '0, clk_i,
               rst_ni)
    `AQ_ASSERT(a_last_length,
               tag_o[q].in_window && tag_o[q].last
               |-> 32'(tag_o[q].index) + 1 == 32'(tag_o[q].length), clk_i, rst_ni)
`ifdef AQ_ASSERTIONS_ON
    logic         more_before_q;
    kernel_addr_t index_before_q;
    meas_tag_t    meas_before_q;
    trace_tag_t   trace_before_q;
    window_len_t  length_before_q;

    always_ff @(posedge clk_i) begin
      more_before_q   <= tag_out_q.in_window && !tag_out_q.last;
      index_before_q  <= tag_out_q.index;
      meas_before_q   <= tag_out_q.tag;
      trace_before_q  <= tag_out_q.trace;
      length_before_q <= tag_out_q.length;
    end

    `AQ_ASSERT(a_index_step, tag_o[q].in_window && !tag_o[q].first |-> more_before_q, clk_i, rst_ni)
    `AQ_ASSERT(a_index_next,
               tag_o[q].in_window && !tag_o[q].first |-> tag_o[q].index == index_before_q + 1'b1,
               clk_i, rst_ni)
    `AQ_ASSERT(a_tag_steady,
               tag_o[q].in_window && !tag_o[q].first |-> tag_o[q].tag == meas_before_q, clk_i,
               rst_ni)
    `AQ_ASSERT(a_trace_steady,
               tag_o[q].in_window && !tag_o[q].first
               |-> tag_o[q].trace == trace_before_q && tag_o[q].length == length_before_q,
               clk_i, rst_ni)
`endif
    `AQ_ASSERT(a_start_before_first,
               tag_o[q].in_window && tag_o[q].first |-> $past(nco_start_o[q], StartLag), clk_i,
               rst_ni)
    `AQ_ASSERT(a_flush_clears, flush_i[q] |=> !window_busy_o[q] && !nco_start_o[q], clk_i, rst_ni)
    `AQ_COVER(c_back_to_back, due && open_q && last, clk_i, rst_ni)
    `AQ_COVER(c_shortest_window, tag_o[q].last && tag_o[q].index == kernel_addr_t'(MIN_WINDOW - 1),
              clk_i, rst_ni)
    // verilator lint_on SYNCASYNCNET
  end

  // Feedline assertions

  `AQ_ASSERT_KNOWN(a_valid_known, adc_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_rotation_known, rotation_i, clk_i, rst_ni)

endmodule
