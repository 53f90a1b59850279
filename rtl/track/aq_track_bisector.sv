// Coefficients of one tracked boundary from the centroids u and v of its pair
//
// We take the differences and sums of the two centroids, shift both differences right by the
// smallest p that fits them into 16 bits, and split each 33-bit sum into two unsigned 15-bit chunks
// and a signed top, so all six products are plain 16 x 16 signed multiplies. The partial products
// are added up in 15-bit steps, P is rounded by s + 1 and the margin added, and the 16-bit range
// of c is checked on the upper part alone. Every input is sampled once, and the outputs follow
// BISECTOR_DEPTH cycles later.

`include "aq_assert.svh"

module aq_track_bisector
  import aq_pkg::*;
#(
    parameter int unsigned BISECTOR_DEPTH = 10
) (
    input  logic                                  clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  centroid_t                             u_i,
    input  centroid_t                             v_i,
    input  coef_t                                 margin_i,
    input  logic      [THRESHOLD_SHIFT_WIDTH-1:0] shift_i,
    output coef_t                                 a_o,
    output coef_t                                 b_o,
    output coef_t                                 c_o,
    output logic                                  saturate_o
);

  localparam int unsigned SumWidth = IQ_WIDTH + 1;
  localparam int unsigned ChunkWidth = COEF_WIDTH - 1;
  localparam int unsigned NumChunks = 3;
  localparam int unsigned TopWidth = SumWidth - 2 * ChunkWidth;
  localparam int unsigned MaxShift = SumWidth - COEF_WIDTH;
  localparam int unsigned FitWidth = $clog2(MaxShift + 1);
  localparam int unsigned ProductWidth = 2 * COEF_WIDTH;
  localparam int unsigned LevelWidth = ProductWidth + 1;
  localparam int unsigned CarryWidth = LevelWidth + 1;
  // a x SI + b x SQ lies within -2^48 to 2^48
  localparam int unsigned PWidth = COEF_WIDTH + SumWidth + 1;
  localparam int unsigned UpperWidth = PWidth - 2 * ChunkWidth;
  localparam int unsigned PIndexWidth = $clog2(PWidth);
  localparam int unsigned HighWidth = PWidth - COEF_WIDTH;
  // Lower part of R plus margin and rounding carry, within -2^15 to 3 x 2^15
  localparam int unsigned LowWidth = COEF_WIDTH + 2;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [FitWidth-1:0] fit_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [CarryWidth-1:0] carry_t;
  typedef logic signed [UpperWidth-1:0] upper_t;
  typedef logic signed [PWidth-1:0] p_t;
  typedef logic signed [HighWidth-1:0] high_t;
  typedef logic signed [LowWidth-1:0] low_t;
  typedef logic [ChunkWidth-1:0] chunk_bits_t;
  typedef logic [THRESHOLD_SHIFT_WIDTH-1:0] shift_t;

  `AQ_STATIC_ASSERT(g_depth, BISECTOR_DEPTH == 10)
  `AQ_STATIC_ASSERT(g_chunks, TopWidth >= 1 && TopWidth <= COEF_WIDTH)
  `AQ_STATIC_ASSERT(g_upper, UpperWidth <= CarryWidth)

  // Stage 1: differences and sums

  sum_t   diff_i_q;
  sum_t   diff_q_q;
  sum_t   sum_i_q;
  sum_t   sum_q_q;
  coef_t  margin_1_q;
  shift_t shift_1_q;

  always_ff @(posedge clk_i) begin
    diff_i_q   <= sum_t'(v_i.i) - sum_t'(u_i.i);
    diff_q_q   <= sum_t'(v_i.q) - sum_t'(u_i.q);
    sum_i_q    <= sum_t'(u_i.i) + sum_t'(v_i.i);
    sum_q_q    <= sum_t'(u_i.q) + sum_t'(v_i.q);
    margin_1_q <= margin_i;
    shift_1_q  <= shift_i;
  end

  // Stage 2: smallest shift p

  // Bit n of spread is set when bits n + 15 and n + 16 of a difference disagree, so the shift has
  // to be larger than n
  logic [MaxShift-1:0] spread;
  fit_t                fit;

  always_comb begin
    for (int n = 0; n < MaxShift; n++) begin
      spread[n] = (diff_i_q[n+ChunkWidth] ^ diff_i_q[n+ChunkWidth+1])
          | (diff_q_q[n+ChunkWidth] ^ diff_q_q[n+ChunkWidth+1]);
    end
    fit = '0;
    for (int n = 0; n < MaxShift; n++) begin
      if (spread[n]) begin
        fit = fit_t'(n + 1);
      end
    end
  end

  sum_t   fit_diff_i_q;
  sum_t   fit_diff_q_q;
  sum_t   fit_sum_i_q;
  sum_t   fit_sum_q_q;
  fit_t   fit_q;
  coef_t  margin_2_q;
  shift_t shift_2_q;

  always_ff @(posedge clk_i) begin
    fit_diff_i_q <= diff_i_q;
    fit_diff_q_q <= diff_q_q;
    fit_sum_i_q  <= sum_i_q;
    fit_sum_q_q  <= sum_q_q;
    fit_q        <= fit;
    margin_2_q   <= margin_1_q;
    shift_2_q    <= shift_1_q;
  end

  // Stage 3: a, b and the chunks of the sums

  function automatic coef_t chunk(sum_t value, int c);
    if (c == NumChunks - 1) begin
      return coef_t'($signed(value[SumWidth-1-:TopWidth]));
    end
    return coef_t'({1'b0, chunk_bits_t'(value[c*ChunkWidth+:ChunkWidth])});
  endfunction

  coef_t                  a_q;
  coef_t                  b_q;
  coef_t  [NumChunks-1:0] chunk_i_q;
  coef_t  [NumChunks-1:0] chunk_q_q;
  coef_t                  margin_3_q;
  shift_t                 shift_3_q;

  always_ff @(posedge clk_i) begin
    a_q <= coef_t'(fit_diff_i_q >>> fit_q);
    b_q <= coef_t'(fit_diff_q_q >>> fit_q);
    for (int c = 0; c < NumChunks; c++) begin
      chunk_i_q[c] <= chunk(fit_sum_i_q, c);
      chunk_q_q[c] <= chunk(fit_sum_q_q, c);
    end
    margin_3_q <= margin_2_q;
    shift_3_q  <= shift_2_q;
  end

  // Stage 4: products

  product_t [NumChunks-1:0] product_i_q;
  product_t [NumChunks-1:0] product_q_q;
  coef_t                    a_4_q;
  coef_t                    b_4_q;
  coef_t                    margin_4_q;
  shift_t                   shift_4_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChunks; c++) begin
      product_i_q[c] <= product_t'(a_q) * product_t'(chunk_i_q[c]);
      product_q_q[c] <= product_t'(b_q) * product_t'(chunk_q_q[c]);
    end
    a_4_q      <= a_q;
    b_4_q      <= b_q;
    margin_4_q <= margin_3_q;
    shift_4_q  <= shift_3_q;
  end

  // Stage 5: one sum per chunk weight

  level_t [NumChunks-1:0] level_q;
  coef_t                  a_5_q;
  coef_t                  b_5_q;
  coef_t                  margin_5_q;
  shift_t                 shift_5_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChunks; c++) begin
      level_q[c] <= level_t'(product_i_q[c]) + level_t'(product_q_q[c]);
    end
    a_5_q      <= a_4_q;
    b_5_q      <= b_4_q;
    margin_5_q <= margin_4_q;
    shift_5_q  <= shift_4_q;
  end

  // Stages 6 and 7: P in 15-bit steps

  level_t carry_source;
  carry_t middle;

  assign carry_source = level_q[0] >>> ChunkWidth;
  assign middle = carry_t'(carry_source) + carry_t'(level_q[1]);

  carry_t      middle_q;
  chunk_bits_t bottom_q;
  upper_t      top_level_q;
  coef_t       a_6_q;
  coef_t       b_6_q;
  coef_t       margin_6_q;
  shift_t      shift_6_q;

  always_ff @(posedge clk_i) begin
    middle_q    <= middle;
    bottom_q    <= chunk_bits_t'(level_q[0]);
    top_level_q <= upper_t'(level_q[2]);
    a_6_q       <= a_5_q;
    b_6_q       <= b_5_q;
    margin_6_q  <= margin_5_q;
    shift_6_q   <= shift_5_q;
  end

  // P fits in PWidth bits, so the upper part may wrap in its own width
  upper_t upper;

  assign upper = upper_t'(middle_q >>> ChunkWidth) + top_level_q;

  p_t     p_q;
  coef_t  a_7_q;
  coef_t  b_7_q;
  coef_t  margin_7_q;
  shift_t shift_7_q;

  always_ff @(posedge clk_i) begin
    p_q        <= {upper, chunk_bits_t'(middle_q), bottom_q};
    a_7_q      <= a_6_q;
    b_7_q      <= b_6_q;
    margin_7_q <= margin_6_q;
    shift_7_q  <= shift_6_q;
  end

  // Stage 8: R before rounding, and its rounding bit P[s]

  p_t rounded_down;

  assign rounded_down = (p_q >>> shift_7_q) >>> 1;

  p_t    r_q;
  logic  half_q;
  coef_t a_8_q;
  coef_t b_8_q;
  coef_t margin_8_q;

  always_ff @(posedge clk_i) begin
    r_q        <= rounded_down;
    half_q     <= p_q[PIndexWidth'(shift_7_q)];
    a_8_q      <= a_7_q;
    b_8_q      <= b_7_q;
    margin_8_q <= margin_7_q;
  end

  // Stage 9: lower 16 bits of R plus margin and rounding bit, and the few upper values of R that
  // can still give a 16-bit c

  high_t r_high;
  low_t  low;

  assign r_high = r_q[PWidth-1:COEF_WIDTH];
  assign low = low_t'({1'b0, r_q[COEF_WIDTH-1:0]}) + low_t'(margin_8_q) + low_t'(half_q);

  low_t  low_q;
  logic  high_minus_two_q;
  logic  high_minus_one_q;
  logic  high_zero_q;
  logic  high_one_q;
  coef_t a_9_q;
  coef_t b_9_q;

  always_ff @(posedge clk_i) begin
    low_q            <= low;
    high_minus_two_q <= r_high == -high_t'(2);
    high_minus_one_q <= r_high == -high_t'(1);
    high_zero_q      <= r_high == high_t'(0);
    high_one_q       <= r_high == high_t'(1);
    a_9_q            <= a_8_q;
    b_9_q            <= b_8_q;
  end

  // Stage 10: C = (R_high + low_high) x 2^16 + low[15:0] fits in 16 bits when the upper sum is 0
  // with bit 15 clear, or -1 with bit 15 set

  logic low_carry_zero;
  logic low_carry_one;
  logic low_carry_minus_one;
  logic upper_zero;
  logic upper_minus_one;
  logic fits;

  assign low_carry_zero = low_q[LowWidth-1:COEF_WIDTH] == 2'b00;
  assign low_carry_one = low_q[LowWidth-1:COEF_WIDTH] == 2'b01;
  assign low_carry_minus_one = low_q[LowWidth-1:COEF_WIDTH] == 2'b11;
  assign upper_zero = (low_carry_zero && high_zero_q) || (low_carry_one && high_minus_one_q)
      || (low_carry_minus_one && high_one_q);
  assign upper_minus_one = (low_carry_zero && high_minus_one_q)
      || (low_carry_one && high_minus_two_q) || (low_carry_minus_one && high_zero_q);
  assign fits = low_q[COEF_WIDTH-1] ? upper_minus_one : upper_zero;

  coef_t a_10_q;
  coef_t b_10_q;
  coef_t c_q;
  logic  saturate_q;

  always_ff @(posedge clk_i) begin
    a_10_q     <= a_9_q;
    b_10_q     <= b_9_q;
    c_q        <= coef_t'(low_q);
    saturate_q <= !fits;
  end

  assign a_o = a_10_q;
  assign b_o = b_10_q;
  assign c_o = c_q;
  assign saturate_o = saturate_q;

  // Assertions

  `AQ_COVER(c_fit_max, fit_q == fit_t'(MaxShift), clk_i, rst_ni)
  `AQ_COVER(c_fit_zero, fit_q == '0, clk_i, rst_ni)
  `AQ_COVER(c_saturate, !fits, clk_i, rst_ni)

endmodule
