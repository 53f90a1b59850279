// State discriminator of one qubit
//
// Each boundary tests a*I + b*Q >= c * 2^t exactly. We split I and Q into four bytes, the top one
// signed, so the 24 products are 16 x 8 and all of them run in parallel in one stage. The next
// stage forms the upper and lower partial sums less the matching part of the threshold, and the
// stage after it needs only the sign of upper + (lower >> 16) for the vote. The three votes then
// pick the physical class, and the same stage reports a shelved window through the shelve map.

`include "aq_assert.svh"

module aq_discriminator_channel
  import aq_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      result_valid_i,
    input  integ_result_t                             result_i,
    input  coef_t         [       NUM_BOUNDARIES-1:0] coef_a_i,
    input  coef_t         [       NUM_BOUNDARIES-1:0] coef_b_i,
    input  coef_t         [       NUM_BOUNDARIES-1:0] coef_c_i,
    input  logic          [THRESHOLD_SHIFT_WIDTH-1:0] shift_i,
    input  qstate_e       [   2**$bits(qstate_e)-1:0] shelve_map_i,
    input  logic                                      flush_i,
    output logic                                      result_valid_o,
    output result_t                                   result_o
);

  localparam int unsigned HalfWidth = IQ_WIDTH / 2;
  localparam int unsigned ProductWidth = COEF_WIDTH + HalfWidth;
  localparam int unsigned ChunkWidth = 8;
  localparam int unsigned NumChunks = IQ_WIDTH / ChunkWidth;
  // A byte product keeps a sign bit for the unsigned bytes
  localparam int unsigned ChunkProductWidth = COEF_WIDTH + ChunkWidth + 1;
  localparam int unsigned ThresholdWidth = COEF_WIDTH + (1 << THRESHOLD_SHIFT_WIDTH) - 1;
  localparam int unsigned ThresholdHighWidth = ThresholdWidth - HalfWidth;
  // Room for the sum of three ProductWidth-bit operands
  localparam int unsigned PartialWidth = ProductWidth + 2;

  typedef logic signed [ChunkWidth:0] chunk_t;
  typedef logic signed [ChunkProductWidth-1:0] chunk_product_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [PartialWidth:0] vote_t;
  typedef logic signed [ThresholdWidth-1:0] threshold_t;
  typedef logic signed [ThresholdHighWidth-1:0] threshold_high_t;
  typedef logic [HalfWidth-1:0] half_t;

  `AQ_STATIC_ASSERT(g_depth_check, DISC_DEPTH == 5)
  `AQ_STATIC_ASSERT(g_half_check, COEF_WIDTH == HalfWidth && NumChunks == 4)
  `AQ_STATIC_ASSERT(g_threshold_check, ThresholdHighWidth <= ProductWidth)

  // Input stage

  logic                                      in_valid_q;
  integ_result_t                             in_result_q;
  coef_t         [       NUM_BOUNDARIES-1:0] in_coef_a_q;
  coef_t         [       NUM_BOUNDARIES-1:0] in_coef_b_q;
  coef_t         [       NUM_BOUNDARIES-1:0] in_coef_c_q;
  logic          [THRESHOLD_SHIFT_WIDTH-1:0] in_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= result_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      in_result_q <= result_i;
      in_coef_a_q <= coef_a_i;
      in_coef_b_q <= coef_b_i;
      in_coef_c_q <= coef_c_i;
      in_shift_q  <= shift_i;
    end
  end

  // Products and threshold

  // Byte c of I and Q, with a zero sign bit for all but the top byte
  function automatic chunk_t chunk(iq_t value, int c);
    if (c == NumChunks - 1) begin
      return {value[IQ_WIDTH-1], value[IQ_WIDTH-1-:ChunkWidth]};
    end
    return {1'b0, value[c*ChunkWidth+:ChunkWidth]};
  endfunction

  logic                                                prod_valid_q;
  integ_result_t                                       prod_result_q;
  chunk_product_t  [NUM_BOUNDARIES-1:0][NumChunks-1:0] prod_a_q;
  chunk_product_t  [NUM_BOUNDARIES-1:0][NumChunks-1:0] prod_b_q;
  threshold_high_t [NUM_BOUNDARIES-1:0]                prod_threshold_high_q;
  half_t           [NUM_BOUNDARIES-1:0]                prod_threshold_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= in_valid_q && !flush_i;
    end
  end

  chunk_t i_chunk[NumChunks];
  chunk_t q_chunk[NumChunks];

  always_comb begin
    for (int c = 0; c < NumChunks; c++) begin
      i_chunk[c] = chunk(in_result_q.i, c);
      q_chunk[c] = chunk(in_result_q.q, c);
    end
  end

  for (genvar k = 0; k < NUM_BOUNDARIES; k++) begin : g_product
    threshold_t threshold;

    assign threshold = threshold_t'(in_coef_c_q[k]) <<< in_shift_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_q) begin
        for (int c = 0; c < NumChunks; c++) begin
          prod_a_q[k][c] <= chunk_product_t'(in_coef_a_q[k]) * chunk_product_t'(i_chunk[c]);
          prod_b_q[k][c] <= chunk_product_t'(in_coef_b_q[k]) * chunk_product_t'(q_chunk[c]);
        end
        prod_threshold_high_q[k] <= threshold[ThresholdWidth-1:HalfWidth];
        prod_threshold_low_q[k]  <= threshold[HalfWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      prod_result_q <= in_result_q;
    end
  end

  // Partial sums less threshold

  logic                               sum_valid_q;
  integ_result_t                      sum_result_q;
  partial_t      [NUM_BOUNDARIES-1:0] sum_high_q;
  partial_t      [NUM_BOUNDARIES-1:0] sum_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= prod_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      sum_result_q <= prod_result_q;
      for (int k = 0; k < NUM_BOUNDARIES; k++) begin
        sum_high_q[k] <= (partial_t'(prod_a_q[k][3]) <<< ChunkWidth) + partial_t'(prod_a_q[k][2])
            + (partial_t'(prod_b_q[k][3]) <<< ChunkWidth) + partial_t'(prod_b_q[k][2])
            - partial_t'(prod_threshold_high_q[k]);
        sum_low_q[k] <= (partial_t'(prod_a_q[k][1]) <<< ChunkWidth) + partial_t'(prod_a_q[k][0])
            + (partial_t'(prod_b_q[k][1]) <<< ChunkWidth) + partial_t'(prod_b_q[k][0])
            - partial_t'({1'b0, prod_threshold_low_q[k]});
      end
    end
  end

  // Votes

  // With D = high * 2^16 + low and low = carry * 2^16 + rest (0 <= rest < 2^16), D >= 0 exactly
  // when high + carry >= 0, so we only add the carry part of the lower sum.
  vote_t vote_sum[NUM_BOUNDARIES];

  for (genvar k = 0; k < NUM_BOUNDARIES; k++) begin : g_vote
    partial_t carry;

    assign carry       = sum_low_q[k] >>> HalfWidth;
    assign vote_sum[k] = vote_t'(sum_high_q[k]) + vote_t'(carry);
  end

  logic                               vote_valid_q;
  integ_result_t                      vote_result_q;
  logic          [NUM_BOUNDARIES-1:0] vote_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_valid_q <= 1'b0;
    end else begin
      vote_valid_q <= sum_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      vote_result_q <= sum_result_q;
      for (int k = 0; k < NUM_BOUNDARIES; k++) begin
        vote_q[k] <= !vote_sum[k][PartialWidth];
      end
    end
  end

  // Decision

  function automatic qstate_e decide(logic [NUM_BOUNDARIES-1:0] votes);
    if (!votes[0] && !votes[2]) begin
      return STATE_GROUND;
    end
    if (votes[0] && !votes[1]) begin
      return STATE_EXCITED;
    end
    if (votes[1] && votes[2]) begin
      return STATE_LEAKAGE;
    end
    return STATE_AMBIGUOUS;
  endfunction

  // The active map changes only at a shot start or while the qubit is idle, when none of its
  // windows is in flight, so a copy taken every cycle always holds the map of the window's shot.
  // The copy keeps the register block's wires out of the decision stage. The top checks the rule
  // against the shelved windows in flight (a_shelve_map_in_flight).
  qstate_e [2**$bits(qstate_e)-1:0] map_q;

  always_ff @(posedge clk_i) begin
    map_q <= shelve_map_i;
  end

  qstate_e physical;

  assign physical = decide(vote_q);

  logic    result_valid_q;
  result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= vote_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vote_valid_q) begin
      result_q.state     <= vote_result_q.tag.shelved ? map_q[physical] : physical;
      result_q.physical  <= physical;
      result_q.i         <= vote_result_q.i;
      result_q.q         <= vote_result_q.q;
      result_q.adc_fault <= vote_result_q.adc_fault;
      result_q.length    <= vote_result_q.length;
      result_q.tag       <= vote_result_q.tag;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  // Assertions

  // verilator lint_off SYNCASYNCNET  // disable iff reads the async reset only in checkers
  `AQ_ASSERT_KNOWN(a_valid_known, {in_valid_q, prod_valid_q, sum_valid_q, vote_valid_q,
                                   result_valid_q}, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_input_known, {result_valid_i, flush_i}, clk_i, rst_ni)
  `AQ_ASSERT(a_result_known, result_valid_o |-> !$isunknown(result_o), clk_i, rst_ni)

  // Result exactly DISC_DEPTH cycles after its input
  `AQ_ASSERT(a_result_latency,
             (result_valid_i && !flush_i) ##1 (!flush_i) [* DISC_DEPTH - 1] |=> result_valid_o,
             clk_i, rst_ni)
  `AQ_ASSERT(a_result_source, result_valid_o |-> $past(result_valid_i, DISC_DEPTH), clk_i, rst_ni)
  `AQ_ASSERT(a_result_carried, result_valid_o |-> result_o.i == $past(result_i.i, DISC_DEPTH)
                               && result_o.q == $past(result_i.q, DISC_DEPTH)
                               && result_o.tag == $past(result_i.tag, DISC_DEPTH), clk_i, rst_ni)
  `AQ_ASSERT(a_length_carried,
             result_valid_o |-> result_o.length == $past(result_i.length, DISC_DEPTH)
             && result_o.adc_fault == $past(result_i.adc_fault, DISC_DEPTH), clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // Votes against the direct wide formula
  logic [NUM_BOUNDARIES-1:0] reference_vote;

  for (genvar k = 0; k < NUM_BOUNDARIES; k++) begin : g_reference
    logic signed [63:0] weighted_i;
    logic signed [63:0] weighted_q;
    logic signed [63:0] threshold;

    assign weighted_i = 64'(in_coef_a_q[k]) * 64'(in_result_q.i);
    assign weighted_q = 64'(in_coef_b_q[k]) * 64'(in_result_q.q);
    assign threshold = 64'(in_coef_c_q[k]) <<< in_shift_q;
    assign reference_vote[k] = weighted_i + weighted_q >= threshold;
  end

  `AQ_ASSERT(a_vote_reference, vote_valid_q |-> vote_q == $past(reference_vote, 3), clk_i, rst_ni)
`endif

  `AQ_ASSERT(a_unshelved_physical,
             result_valid_o && !result_o.tag.shelved |-> result_o.state == result_o.physical,
             clk_i, rst_ni)

  `AQ_COVER(c_shelved_moved, result_valid_o && result_o.tag.shelved
            && result_o.state != result_o.physical, clk_i, rst_ni)
  `AQ_COVER(c_ground, result_valid_o && result_o.state == STATE_GROUND, clk_i, rst_ni)
  `AQ_COVER(c_excited, result_valid_o && result_o.state == STATE_EXCITED, clk_i, rst_ni)
  `AQ_COVER(c_leakage, result_valid_o && result_o.state == STATE_LEAKAGE, clk_i, rst_ni)
  `AQ_COVER(c_ambiguous, result_valid_o && result_o.state == STATE_AMBIGUOUS, clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET

endmodule
