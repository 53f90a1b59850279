// Weighted integrator of one qubit
//
// We read the kernel RAM from the early window tags, DDC_DEPTH cycles ahead of the samples, and
// delay each weight until its sample arrives. Each sample is multiplied by its complex weight in
// four 18 x 16 products, and the complex sum goes into a 48-bit accumulator. At the last sample we
// shift, round half up and saturate to 32-bit I and Q. The accumulator starts from the window's
// first product plus the rounding constant, so windows follow each other with no gap and the
// rounding needs no add of its own.

`include "aq_assert.svh"

module aq_integrator_channel
  import aq_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL  // the kernel read uses only in_window and index
    input  window_tag_t                           kernel_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input  ddc_sample_t                           sample_i,
    // verilator lint_off UNUSEDSIGNAL  // the trace flags and the length serve the trace unit
    input  window_tag_t                           tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [INTEG_SHIFT_WIDTH-1:0] shift_i,
    input  logic                                  flush_i,
    input  logic                                  host_req_i,
    input  logic                                  host_we_i,
    input  kernel_addr_t                          host_addr_i,
    input  kernel_word_t                          host_wdata_i,
    output kernel_word_t                          host_rdata_o,
    output logic                                  result_valid_o,
    output integ_result_t                         result_o
);

  localparam int unsigned ProductWidth = DDC_WIDTH + WEIGHT_WIDTH;
  localparam logic [INTEG_SHIFT_WIDTH-1:0] ShiftLimit = INTEG_SHIFT_WIDTH'(ACC_WIDTH - 1);
  // The shift runs in steps of eight in the shift stage and the rest in the saturate stage
  localparam int unsigned FineWidth = 3;
  localparam int unsigned CoarseSteps = ACC_WIDTH >> FineWidth;
  // Accumulator bits IQ_WIDTH - 1 to ACC_WIDTH - 2 that may differ from the sign
  localparam int unsigned LimitWidth = ACC_WIDTH - IQ_WIDTH;
  // The RAM read takes one of the DDC_DEPTH cycles of lead
  localparam int unsigned WeightDelay = DDC_DEPTH - 1;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [ACC_WIDTH-1:0] acc_t;
  typedef logic [FineWidth-1:0] fine_t;
  typedef logic [CoarseSteps-1:0] coarse_t;
  typedef logic [LimitWidth-1:0] limit_t;

  `AQ_STATIC_ASSERT(g_weight_delay_check, WeightDelay >= 2)
  `AQ_STATIC_ASSERT(g_mac_depth_check, INTEG_MAC_DEPTH == 3)
  `AQ_STATIC_ASSERT(g_round_depth_check, INTEG_ROUND_DEPTH == 2)
  `AQ_STATIC_ASSERT(g_acc_width_check, ACC_WIDTH >= ProductWidth + 1 + KERNEL_ADDR_WIDTH + 1)

  // Host port register

  // The host request is registered here, next to the RAM, because one shared write word would
  // otherwise drive the data pins of every kernel RAM in the bank. Host reads therefore return
  // two cycles after the request at the port.
  logic         host_req_q;
  logic         host_we_q;
  kernel_addr_t host_addr_q;
  kernel_word_t host_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_req_q <= 1'b0;
    end else begin
      host_req_q <= host_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_req_i) begin
      host_we_q    <= host_we_i;
      host_addr_q  <= host_addr_i;
      host_wdata_q <= host_wdata_i;
    end
  end

  // Kernel RAM, shared with the host

  logic         ram_req;
  logic         ram_we;
  kernel_addr_t ram_addr;
  kernel_word_t ram_rdata;

  assign ram_req  = host_req_q || kernel_tag_i.in_window;
  assign ram_we   = host_req_q && host_we_q;
  assign ram_addr = host_req_q ? host_addr_q : kernel_tag_i.index;

  aq_ram_1p #(
      .DEPTH(KERNEL_DEPTH),
      .WIDTH($bits(kernel_word_t))
  ) u_kernel_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(host_wdata_q),
      .rdata_o(ram_rdata)
  );

  assign host_rdata_o = ram_rdata;

  // Weight delay line

  logic                           weight_read_q;
  logic         [WeightDelay-1:0] weight_valid_q;
  kernel_word_t [WeightDelay-1:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_read_q  <= 1'b0;
      weight_valid_q <= '0;
    end else begin
      weight_read_q  <= kernel_tag_i.in_window && !host_req_q && !flush_i;
      weight_valid_q <= {weight_valid_q[WeightDelay-2:0], weight_read_q} & {WeightDelay{!flush_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (weight_read_q) begin
      weight_q[0] <= ram_rdata;
    end
    for (int k = 1; k < WeightDelay; k++) begin
      if (weight_valid_q[k-1]) begin
        weight_q[k] <= weight_q[k-1];
      end
    end
  end

  // Sample stage

  logic                                 in_valid_q;
  logic                                 in_first_q;
  logic                                 in_last_q;
  logic                                 in_fault_q;
  window_len_t                          in_length_q;
  meas_tag_t                            in_tag_q;
  logic         [INTEG_SHIFT_WIDTH-1:0] in_shift_q;

  // Each sample and weight is held twice, once for the products of like parts (ii, qq) and once for
  // the cross products (iq, qi), so that each register bit feeds a single multiplier. The copies
  // carry keep, because synthesis would join equal registers again.
  (* keep *)
  ddc_sample_t                          in_sample_q;
  (* keep *)
  kernel_word_t                         in_weight_q;
  (* keep *)
  ddc_sample_t                          in_cross_sample_q;
  (* keep *)
  kernel_word_t                         in_cross_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= tag_i.in_window && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_i.in_window) begin
      in_first_q <= tag_i.first;
      in_last_q <= tag_i.last;
      in_fault_q <= tag_i.fault;
      in_length_q <= window_len_t'(tag_i.index) + 1'b1;
      in_tag_q <= tag_i.tag;
      in_shift_q <= (shift_i > ShiftLimit) ? ShiftLimit : shift_i;
      in_sample_q <= sample_i;
      in_weight_q <= weight_q[WeightDelay-1];
      in_cross_sample_q <= sample_i;
      in_cross_weight_q <= weight_q[WeightDelay-1];
    end
  end

  // Complex multiply

  product_t product_ii;
  product_t product_qq;
  product_t product_iq;
  product_t product_qi;
  acc_t     round_constant;

  assign product_ii = in_sample_q.i * in_weight_q.i;
  assign product_qq = in_sample_q.q * in_weight_q.q;
  assign product_iq = in_cross_sample_q.i * in_cross_weight_q.q;
  assign product_qi = in_cross_sample_q.q * in_cross_weight_q.i;

  assign round_constant = (in_shift_q == '0) ? '0 : acc_t'(1) <<< (in_shift_q - 1'b1);

  logic                                prod_valid_q;
  logic                                prod_first_q;
  logic                                prod_last_q;
  logic                                prod_fault_q;
  window_len_t                         prod_length_q;
  meas_tag_t                           prod_tag_q;
  logic        [INTEG_SHIFT_WIDTH-1:0] prod_shift_q;
  product_t                            prod_ii_q;
  product_t                            prod_qq_q;
  product_t                            prod_iq_q;
  product_t                            prod_qi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= in_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      prod_first_q <= in_first_q;
      prod_last_q  <= in_last_q;
      prod_fault_q <= in_fault_q;
      prod_length_q <= in_length_q;
      prod_tag_q   <= in_tag_q;
      prod_shift_q <= in_shift_q;
      prod_ii_q    <= product_ii;
      prod_qq_q    <= product_qq;
      prod_iq_q    <= product_iq;
      prod_qi_q    <= product_qi;
    end
  end

  // Complex sum and accumulate

  // The complex sum and the accumulation are one three-operand add, so synthesis builds a
  // carry-save row and a single 48-bit carry chain instead of two adders in a row.
  logic        acc_take;
  logic        acc_restart;
  acc_t        acc_base_i_q;
  acc_t        acc_base_q_q;
  acc_t        acc_i_d;
  acc_t        acc_q_d;

  logic        acc_open_q;
  logic        acc_done_q;
  logic        acc_fault_q;
  window_len_t acc_length_q;
  meas_tag_t   acc_tag_q;
  coarse_t     acc_coarse_q;
  fine_t       acc_fine_q;
  limit_t      acc_limit_q;
  acc_t        acc_i_q;
  acc_t        acc_q_q;

  assign acc_take    = prod_valid_q && (prod_first_q || acc_open_q);
  assign acc_restart = in_valid_q && in_first_q;
  assign acc_i_d     = acc_base_i_q + acc_t'(prod_ii_q) - acc_t'(prod_qq_q);
  assign acc_q_d     = acc_base_q_q + acc_t'(prod_iq_q) + acc_t'(prod_qi_q);

  // The sum goes on from a base register that is loaded with the rounding constant one cycle
  // ahead of a window's first product. The choice then follows the adder instead of starting its
  // path, and acc_i_q and acc_q_q keep the last window's sum for the shift stage.
  always_ff @(posedge clk_i) begin
    if (acc_restart) begin
      acc_base_i_q <= round_constant;
      acc_base_q_q <= round_constant;
    end else if (acc_take) begin
      acc_base_i_q <= acc_i_d;
      acc_base_q_q <= acc_q_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_open_q <= 1'b0;
      acc_done_q <= 1'b0;
    end else if (flush_i) begin
      acc_open_q <= 1'b0;
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= acc_take && prod_last_q;
      if (acc_take) begin
        acc_open_q <= !prod_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_take) begin
      acc_i_q      <= acc_i_d;
      acc_q_q      <= acc_q_d;
      acc_fault_q  <= prod_fault_q || (acc_fault_q && !prod_first_q);
      acc_length_q <= prod_length_q;
      if (prod_first_q) begin
        acc_tag_q <= prod_tag_q;
        acc_coarse_q <= coarse_t'(1) << prod_shift_q[INTEG_SHIFT_WIDTH-1:FineWidth];
        acc_fine_q <= prod_shift_q[FineWidth-1:0];
        acc_limit_q <= limit_mask(prod_shift_q);
      end
    end
  end

  // Shift

  // The result saturates when a bit from IQ_WIDTH - 1 + s up to the sign differs from the sign.
  // We mark those bits when the window starts, so the shift stage tests them beside the shift.
  function automatic limit_t limit_mask(logic [INTEG_SHIFT_WIDTH-1:0] shift);
    limit_t mask;
    for (int b = 0; b < LimitWidth; b++) begin
      mask[b] = INTEG_SHIFT_WIDTH'(b) >= shift;
    end
    return mask;
  endfunction

  // The steps of eight are chosen by one-hot selects, which need no decoder behind their registers
  function automatic acc_t coarse_shift(acc_t value, coarse_t select);
    acc_t result;
    acc_t step;
    result = '0;
    for (int c = 0; c < CoarseSteps; c++) begin
      step = value >>> (c << FineWidth);
      result |= step & {ACC_WIDTH{select[c]}};
    end
    return result;
  endfunction

  function automatic logic overflow(acc_t value, limit_t mask);
    limit_t differ;
    differ = value[ACC_WIDTH-2:IQ_WIDTH-1] ^ {LimitWidth{value[ACC_WIDTH-1]}};
    return |(differ & mask);
  endfunction

  logic        shifted_valid_q;
  logic        shifted_fault_q;
  window_len_t shifted_length_q;
  meas_tag_t   shifted_tag_q;
  fine_t       shifted_fine_q;
  logic        shifted_over_i_q;
  logic        shifted_over_q_q;
  acc_t        shifted_i_q;
  acc_t        shifted_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_valid_q <= 1'b0;
    end else begin
      shifted_valid_q <= acc_done_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_done_q) begin
      shifted_fault_q  <= acc_fault_q;
      shifted_length_q <= acc_length_q;
      shifted_tag_q    <= acc_tag_q;
      shifted_fine_q   <= acc_fine_q;
      shifted_over_i_q <= overflow(acc_i_q, acc_limit_q);
      shifted_over_q_q <= overflow(acc_q_q, acc_limit_q);
      shifted_i_q      <= coarse_shift(acc_i_q, acc_coarse_q);
      shifted_q_q      <= coarse_shift(acc_q_q, acc_coarse_q);
    end
  end

  // Saturate

  function automatic iq_t saturate(acc_t value, fine_t shift, logic over);
    if (!over) begin
      return iq_t'(value >>> shift);
    end
    return value[ACC_WIDTH-1] ? {1'b1, {(IQ_WIDTH - 1) {1'b0}}} : {1'b0, {(IQ_WIDTH - 1) {1'b1}}};
  endfunction

  logic          result_valid_q;
  integ_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= shifted_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shifted_valid_q) begin
      result_q.i         <= saturate(shifted_i_q, shifted_fine_q, shifted_over_i_q);
      result_q.q         <= saturate(shifted_q_q, shifted_fine_q, shifted_over_q_q);
      result_q.adc_fault <= shifted_fault_q;
      result_q.length    <= shifted_length_q;
      result_q.tag       <= shifted_tag_q;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  // Assertions

  // verilator lint_off SYNCASYNCNET  // disable iff reads the async reset only in checkers
  `AQ_ASSERT_KNOWN(a_valid_known, {in_valid_q, prod_valid_q, acc_open_q, acc_done_q,
                                   shifted_valid_q, result_valid_q}, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_input_known, {host_req_i, host_req_q, flush_i, kernel_tag_i.in_window,
                                   tag_i.in_window}, clk_i, rst_ni)
  `AQ_ASSERT(a_result_known, result_valid_o |-> !$isunknown(result_o), clk_i, rst_ni)

  // Every sample finds its weight
  `AQ_ASSERT(a_weight_ready, tag_i.in_window |-> weight_valid_q[WeightDelay-1], clk_i, rst_ni)

  // One step of eight per window
  `AQ_ASSERT(a_coarse_onehot, acc_done_q |-> $onehot(acc_coarse_q), clk_i, rst_ni)

  // Window tags count up from zero
  `AQ_ASSERT(a_first_index, tag_i.in_window && tag_i.first |-> tag_i.index == '0, clk_i, rst_ni)

  // One window at a time, each with one tag
  `AQ_ASSERT(a_first_when_closed, prod_valid_q && prod_first_q |-> !acc_open_q, clk_i, rst_ni)
  `AQ_ASSERT(a_rest_when_open, prod_valid_q && !prod_first_q |-> acc_open_q, clk_i, rst_ni)
  `AQ_ASSERT(a_tag_steady, prod_valid_q && !prod_first_q && acc_open_q |-> prod_tag_q == acc_tag_q,
             clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // Host access only while no window is in flight
  logic kernel_busy;

  assign kernel_busy = kernel_tag_i.in_window || weight_read_q || (|weight_valid_q)
      || tag_i.in_window || in_valid_q || prod_valid_q || acc_open_q;

  `AQ_ASSERT(a_host_idle, host_req_i || host_req_q |-> !kernel_busy, clk_i, rst_ni)

  // Result exactly INTEG_DEPTH cycles after the last sample
  logic window_end;

  assign window_end = tag_i.in_window && tag_i.last;

  `AQ_ASSERT(a_result_latency,
             window_end && !flush_i ##1 !flush_i [* INTEG_DEPTH - 1] |=> result_valid_o, clk_i,
             rst_ni)
  `AQ_ASSERT(a_result_source, result_valid_o |-> $past(window_end, INTEG_DEPTH), clk_i, rst_ni)

  // The result's length counts the window's samples
  window_len_t end_length;

  assign end_length = window_len_t'(tag_i.index) + 1'b1;

  `AQ_ASSERT(a_result_length, result_valid_o |-> result_o.length == $past(end_length, INTEG_DEPTH),
             clk_i, rst_ni)

  // Early and late tags of a sample carry the same index, and indices follow each other
  kernel_addr_t [DDC_DEPTH-1:0] kernel_index_q;
  logic                         past_in_window_q;
  logic                         past_last_q;
  kernel_addr_t                 past_index_q;

  always_ff @(posedge clk_i) begin
    kernel_index_q   <= {kernel_index_q[DDC_DEPTH-2:0], kernel_tag_i.index};
    past_in_window_q <= tag_i.in_window;
    past_last_q      <= tag_i.last;
    past_index_q     <= tag_i.index;
  end

  `AQ_ASSERT(a_kernel_index, tag_i.in_window |-> kernel_index_q[DDC_DEPTH-1] == tag_i.index, clk_i,
             rst_ni)

  logic index_follows;

  assign index_follows = past_in_window_q && !past_last_q && tag_i.index == past_index_q + 1'b1;

  `AQ_ASSERT(a_next_index, tag_i.in_window && !tag_i.first |-> index_follows, clk_i, rst_ni)
`endif

  `AQ_COVER(c_back_to_back, acc_done_q && prod_valid_q && prod_first_q, clk_i, rst_ni)
  `AQ_COVER(c_flush_open, flush_i && acc_open_q, clk_i, rst_ni)
  `AQ_COVER(c_saturate_low, result_valid_q && result_q.i == {1'b1, {(IQ_WIDTH - 1) {1'b0}}}, clk_i,
            rst_ni)

  // verilator lint_on SYNCASYNCNET

endmodule
