// Down-converter of one qubit
//
// We first copy the aligned word into a register of our own, because the feedline's word fans out
// to all its channels and would leave the multipliers too little of the cycle. The eight 12 x 16
// products take a full stage between that copy and the NCO's output register. The next stage
// compresses the four products of I and of Q with the rounding constant into a sum and a carry
// word, and the last stage adds the two and keeps 18 bits. adc_if starts the NCO so that its LO of
// window word 0 arrives together with the copy of aligned word 0.

`include "aq_assert.svh"

module aq_ddc_channel
  import aq_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  adc_sample_t [SAMPLES_PER_WORD-1:0] aligned_i,
    input  window_tag_t                        tag_i,
    input  logic                               nco_start_i,
    input  logic        [     PHASE_WIDTH-1:0] nco_freq_i,
    input  logic        [     PHASE_WIDTH-1:0] nco_phase_i,
    input  logic                               flush_i,
    output ddc_sample_t                        sample_o,
    output window_tag_t                        tag_o
);

  // The input copy delays the word by one cycle, and the NCO start is that much later
  localparam int unsigned CopyDepth = 1;
  localparam int unsigned StartLag = NCO_DEPTH - CopyDepth;
  localparam int unsigned ProductWidth = ADC_WIDTH + LO_WIDTH;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned RoundShift = 11;
  localparam int signed RoundHalf = 2 ** (RoundShift - 1);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  `AQ_STATIC_ASSERT(g_depth_check, DDC_DEPTH == 4)
  `AQ_STATIC_ASSERT(g_shape_check, SAMPLES_PER_WORD == 4 && SumWidth - RoundShift == DDC_WIDTH + 1)

  // Three rows of full adders take five words to two with the same sum modulo 2**SumWidth
  function automatic logic [2*SumWidth-1:0] compress(product_t [SAMPLES_PER_WORD-1:0] products,
                                                     sum_t constant);
    sum_t sum;
    sum_t carry;
    sum_t addend;
    sum_t majority;

    sum   = sum_t'(products[0]);
    carry = sum_t'(products[1]);
    for (int k = 2; k <= SAMPLES_PER_WORD; k++) begin
      addend   = (k < SAMPLES_PER_WORD) ? sum_t'(products[k]) : constant;
      majority = (sum & carry) | (sum & addend) | (carry & addend);
      sum      = sum ^ carry ^ addend;
      carry    = majority << 1;
    end
    return {sum, carry};
  endfunction

  // Oscillator

  lo_t [SAMPLES_PER_WORD-1:0] lo_cos;
  lo_t [SAMPLES_PER_WORD-1:0] lo_sin;

  aq_nco u_nco (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (nco_start_i),
      .freq_i  (nco_freq_i),
      .phase_i (nco_phase_i),
      .lo_cos_o(lo_cos),
      .lo_sin_o(lo_sin)
  );

  // Tag delay

  window_tag_t [DDC_DEPTH-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (flush_i) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[DDC_DEPTH-2:0], tag_i};
    end
  end

  assign tag_o = tag_q[DDC_DEPTH-1];

  // Input copy

  // Every data stage loads only while its own tag is in a window, to save power between windows.
  //
  // Each product is the sum of the LO's upper byte and of its lower byte times the sample, and
  // each of these four byte products reads a copy of the word of its own. A digit select of the
  // sample then drives one byte of the LO instead of all 16 bits. The copies carry keep, because
  // synthesis would join the equal registers again.
  (* keep *)
  adc_sample_t [SAMPLES_PER_WORD-1:0] word_cos_upper_q;
  (* keep *)
  adc_sample_t [SAMPLES_PER_WORD-1:0] word_cos_lower_q;
  (* keep *)
  adc_sample_t [SAMPLES_PER_WORD-1:0] word_sin_upper_q;
  (* keep *)
  adc_sample_t [SAMPLES_PER_WORD-1:0] word_sin_lower_q;

  always_ff @(posedge clk_i) begin
    if (tag_i.in_window) begin
      word_cos_upper_q <= aligned_i;
      word_cos_lower_q <= aligned_i;
      word_sin_upper_q <= aligned_i;
      word_sin_lower_q <= aligned_i;
    end
  end

  // Mixer products

  localparam int unsigned ByteWidth = 8;

  function automatic product_t mix(adc_sample_t upper_word, adc_sample_t lower_word, lo_t lo);
    product_t upper;
    product_t lower;
    upper = product_t'($signed(lo[LO_WIDTH-1:ByteWidth]));
    lower = product_t'(lo[ByteWidth-1:0]);
    return ((product_t'(upper_word) * upper) <<< ByteWidth) + product_t'(lower_word) * lower;
  endfunction

  product_t [SAMPLES_PER_WORD-1:0] product_i_q;
  product_t [SAMPLES_PER_WORD-1:0] product_q_q;

  always_ff @(posedge clk_i) begin
    if (tag_q[0].in_window) begin
      for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
        product_i_q[k] <= mix(word_cos_upper_q[k], word_cos_lower_q[k], lo_cos[k]);
        product_q_q[k] <= mix(word_sin_upper_q[k], word_sin_lower_q[k], lo_sin[k]);
      end
    end
  end

  // Carry-save sum

  // The four products and the rounding constant are compressed to a sum and a carry word, so the
  // last stage holds a single carry chain. The Q sum s needs floor((1024 - s) / 2048), which equals
  // ~floor((s - 1025) / 2048), so its constant is -1025 and the last stage inverts.
  sum_t sum_i_q;
  sum_t carry_i_q;
  sum_t sum_q_q;
  sum_t carry_q_q;

  always_ff @(posedge clk_i) begin
    if (tag_q[1].in_window) begin
      {sum_i_q, carry_i_q} <= compress(product_i_q, sum_t'(RoundHalf));
      {sum_q_q, carry_q_q} <= compress(product_q_q, sum_t'(-RoundHalf - 1));
    end
  end

  // Final sum and rounding

  sum_t        total_i;
  sum_t        total_q;
  ddc_sample_t sample_q;

  assign total_i = sum_i_q + carry_i_q;
  assign total_q = sum_q_q + carry_q_q;

  // The rounded sums always fit DDC_WIDTH bits, so the casts drop only sign copies
  always_ff @(posedge clk_i) begin
    if (tag_q[2].in_window) begin
      sample_q.i <= DDC_WIDTH'(total_i >>> RoundShift);
      sample_q.q <= ~DDC_WIDTH'(total_q >>> RoundShift);
    end
  end

  assign sample_o = sample_q;

  // Assertions

  // verilator lint_off SYNCASYNCNET  // disable iff reads the async reset, only in the checkers
  `AQ_ASSERT_KNOWN(a_input_known, {flush_i, nco_start_i, tag_i.in_window}, clk_i, rst_ni)
  `AQ_ASSERT(a_aligned_known, tag_i.in_window |-> !$isunknown(aligned_i), clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_tag_known, tag_o, clk_i, rst_ni)
  `AQ_ASSERT(a_sample_known, tag_o.in_window |-> !$isunknown(sample_o), clk_i, rst_ni)
  `AQ_ASSERT(a_lo_aligned, tag_i.in_window && tag_i.first |-> $past(nco_start_i, StartLag), clk_i,
             rst_ni)
  `AQ_ASSERT(a_tag_delay, (!flush_i) [* DDC_DEPTH] |=> tag_o == $past(tag_i, DDC_DEPTH), clk_i,
             rst_ni)
  `AQ_ASSERT(a_flush_clears, flush_i |=> tag_q == '0, clk_i, rst_ni)
  `AQ_COVER(c_window_out, tag_o.in_window && tag_o.last, clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET

endmodule
