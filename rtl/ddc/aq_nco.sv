// Numerically controlled oscillator of one qubit
//
// Four phase accumulators, one per sample of a word, restart at P + k*F on start_i and then advance
// by 4*F every cycle. Each phase reads the quarter-wave table at its index and at the mirrored
// index for the coarse sine and cosine, and the eight phase bits below the index scale the other
// quadrature into a first-order correction. The correction products have a stage of their own and
// the last stage rounds and saturates, so the LO of window word 0 leaves NCO_DEPTH cycles after
// start_i. The frequency word must be on freq_i four cycles before start_i and the phase offset
// three cycles before it, because both are registered and the restart phases are built from them.

`include "aq_assert.svh"

module aq_nco
  import aq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic [     PHASE_WIDTH-1:0] freq_i,
    input  logic [     PHASE_WIDTH-1:0] phase_i,
    output lo_t  [SAMPLES_PER_WORD-1:0] lo_cos_o,
    output lo_t  [SAMPLES_PER_WORD-1:0] lo_sin_o
);

  localparam int unsigned IndexWidth = $clog2(TABLE_DEPTH);
  localparam int unsigned FineLsb = PHASE_WIDTH - TABLE_INDEX_WIDTH - CORRECTION_WIDTH;
  // round(2 * pi * 4096), applied as five shifted copies of the fine phase
  localparam int unsigned SlopeGain = 25736;
  localparam int unsigned GainWidth = 24;
  localparam int unsigned GainShift = 9;
  localparam int unsigned ErrorWidth = 14;
  localparam int unsigned ProductWidth = LO_WIDTH + ErrorWidth;
  // Products keep bit 20 and up, the bits that reach the rounded correction
  localparam int unsigned SlopeShift = 20;
  localparam int unsigned SlopeWidth = ProductWidth - SlopeShift;
  localparam int unsigned SumWidth = LO_WIDTH + 1;
  localparam int signed LoMax = 2 ** (LO_WIDTH - 1) - 1;

  typedef logic [PHASE_WIDTH-1:0] phase_t;
  typedef logic signed [CORRECTION_WIDTH-1:0] fine_t;
  typedef logic signed [GainWidth-1:0] gain_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SlopeWidth-1:0] slope_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  `AQ_STATIC_ASSERT(g_depth_check, NCO_DEPTH == 4)
  `AQ_STATIC_ASSERT(g_table_check, TABLE_INDEX_WIDTH == IndexWidth + 2)
  `AQ_STATIC_ASSERT(g_gain_check,
                    (1 << 14) + (1 << 13) + (1 << 10) + (1 << 7) + (1 << 3) == SlopeGain)

  function automatic lo_t saturate(sum_t value);
    if (value > sum_t'(LoMax)) begin
      return lo_t'(LoMax);
    end else if (value < sum_t'(-LoMax)) begin
      return lo_t'(-LoMax);
    end
    return lo_t'(value);
  endfunction

  // Frequency multiples and restart phases

  // The window's frequency is taken four cycles before start_i and its phase three cycles before.
  // Both inputs come from the register block and are registered here first, so the adders below
  // start from local registers. A start then only switches the accumulators to the restart phases,
  // and the running window ignores later changes of either input.
  phase_t                        freq_q;
  phase_t                        phase_q;
  phase_t [  SAMPLES_PER_WORD:0] multiple_q;
  phase_t [SAMPLES_PER_WORD-1:0] restart_q;
  phase_t                        step_q;

  // The restart sum is split in halves over two cycles, because a 32-bit carry chain from the
  // multiples does not fit one cycle at the slow corner
  localparam int unsigned HalfPhase = PHASE_WIDTH / 2;
  logic   [SAMPLES_PER_WORD-1:0][HalfPhase:0] restart_low_q;
  phase_t                                     advance_q;

  always_ff @(posedge clk_i) begin
    freq_q  <= freq_i;
    phase_q <= phase_i;
    for (int k = 0; k <= SAMPLES_PER_WORD; k++) begin
      multiple_q[k] <= freq_q * phase_t'(k);
    end
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      restart_low_q[k] <= {1'b0, phase_q[HalfPhase-1:0]} + {1'b0, multiple_q[k][HalfPhase-1:0]};
      restart_q[k] <= {
        phase_q[PHASE_WIDTH-1:HalfPhase] + multiple_q[k][PHASE_WIDTH-1:HalfPhase]
            + HalfPhase'(restart_low_q[k][HalfPhase]),
        restart_low_q[k][HalfPhase-1:0]
      };
    end
    step_q <= multiple_q[SAMPLES_PER_WORD];
    if (start_i) begin
      advance_q <= step_q;
    end
  end

  // Phase accumulators

  phase_t [SAMPLES_PER_WORD-1:0] theta_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      theta_q[k] <= start_i ? restart_q[k] : theta_q[k] + advance_q;
    end
  end

  // Table read and slope error

  lo_t    [SAMPLES_PER_WORD-1:0] coarse_sin_q;
  lo_t    [SAMPLES_PER_WORD-1:0] coarse_cos_q;
  error_t [SAMPLES_PER_WORD-1:0] error_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_lookup
    logic  [IndexWidth-1:0] index;
    logic  [           1:0] quadrant;
    fine_t                  fine;
    gain_t                  fine_wide;
    gain_t                  scaled;
    lo_t                    direct;
    lo_t                    mirror;
    lo_t                    sin_magnitude;
    lo_t                    cos_magnitude;

    assign quadrant = theta_q[k][PHASE_WIDTH-1-:2];
    assign index = theta_q[k][PHASE_WIDTH-3-:IndexWidth];

    aq_nco_table u_direct (
        .index_i(index),
        .value_o(direct)
    );

    aq_nco_table u_mirror (
        .index_i(~index),
        .value_o(mirror)
    );

    assign sin_magnitude = quadrant[0] ? mirror : direct;
    assign cos_magnitude = quadrant[0] ? direct : mirror;

    // Inverting the top bit subtracts 128 from the fine phase
    assign fine = {
      ~theta_q[k][FineLsb+CORRECTION_WIDTH-1], theta_q[k][FineLsb+:CORRECTION_WIDTH-1]
    };
    assign fine_wide = gain_t'(fine);
    assign scaled = (fine_wide <<< 14) + (fine_wide <<< 13) + (fine_wide <<< 10) + (fine_wide <<< 7)
        + (fine_wide <<< 3) + gain_t'(1 << (GainShift - 1));

    always_ff @(posedge clk_i) begin
      coarse_sin_q[k] <= quadrant[1] ? -sin_magnitude : sin_magnitude;
      coarse_cos_q[k] <= (quadrant[1] ^ quadrant[0]) ? -cos_magnitude : cos_magnitude;
      error_q[k]      <= error_t'(scaled >>> GainShift);
    end
  end

  // Slope products

  lo_t    [SAMPLES_PER_WORD-1:0] hold_sin_q;
  lo_t    [SAMPLES_PER_WORD-1:0] hold_cos_q;
  slope_t [SAMPLES_PER_WORD-1:0] sin_slope_q;
  slope_t [SAMPLES_PER_WORD-1:0] cos_slope_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_slope
    product_t sin_product;
    product_t cos_product;

    // The sine is corrected along the cosine and the cosine along the sine
    assign sin_product = product_t'(coarse_cos_q[k]) * product_t'(error_q[k]);
    assign cos_product = product_t'(coarse_sin_q[k]) * product_t'(error_q[k]);

    always_ff @(posedge clk_i) begin
      hold_sin_q[k]  <= coarse_sin_q[k];
      hold_cos_q[k]  <= coarse_cos_q[k];
      sin_slope_q[k] <= slope_t'(sin_product >>> SlopeShift);
      cos_slope_q[k] <= slope_t'(cos_product >>> SlopeShift);
    end
  end

  // Correction, rounding and saturation

  lo_t [SAMPLES_PER_WORD-1:0] lo_sin_q;
  lo_t [SAMPLES_PER_WORD-1:0] lo_cos_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_correct
    sum_t sin_step;
    sum_t cos_step;
    sum_t sin_sum;
    sum_t cos_sum;

    assign sin_step = sum_t'(sin_slope_q[k]) >>> 1;
    assign cos_step = sum_t'(cos_slope_q[k]) >>> 1;

    // Bit 0 of the kept product is the half-up rounding bit. It goes in as the carry, and for the
    // cosine C - (h + b) is written as C + ~h + !b to keep a single adder.
    assign sin_sum  = sum_t'(hold_sin_q[k]) + sin_step + sum_t'(sin_slope_q[k][0]);
    assign cos_sum  = sum_t'(hold_cos_q[k]) + ~cos_step + sum_t'(!cos_slope_q[k][0]);

    always_ff @(posedge clk_i) begin
      lo_sin_q[k] <= saturate(sin_sum);
      lo_cos_q[k] <= saturate(cos_sum);
    end
  end

  assign lo_sin_o = lo_sin_q;
  assign lo_cos_o = lo_cos_q;

  // Assertions

`ifdef AQ_ASSERTIONS_ON
  // verilator lint_off SYNCASYNCNET  // disable iff reads the async reset, only in the checkers
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (start_i) begin
      started_q <= 1'b1;
    end
  end

  `AQ_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)

  // The frequency word is taken four cycles before start and the offset three cycles before it
  `AQ_ASSERT(a_freq_settled, start_i |-> $past(freq_i, 1) == $past(freq_i, 4) && $past(freq_i, 2)
                             == $past(freq_i, 4) && $past(freq_i, 3) == $past(freq_i, 4), clk_i,
             rst_ni)
  `AQ_ASSERT(a_phase_settled, start_i |-> $past(phase_i, 1) == $past(phase_i, 3) && $past
                              (phase_i, 2) == $past(phase_i, 3), clk_i, rst_ni)
  `AQ_ASSERT(a_config_known, start_i |-> !$isunknown({restart_q, step_q}), clk_i, rst_ni)
  `AQ_ASSERT(a_lo_known, $past(started_q, NCO_DEPTH - 1) |-> !$isunknown({lo_sin_o, lo_cos_o}),
             clk_i, rst_ni)

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_check
    `AQ_ASSERT(a_sin_range, $past(started_q, NCO_DEPTH - 1) |-> lo_sin_o[k] != lo_t'(-LoMax - 1),
               clk_i, rst_ni)
    `AQ_ASSERT(a_cos_range, $past(started_q, NCO_DEPTH - 1) |-> lo_cos_o[k] != lo_t'(-LoMax - 1),
               clk_i, rst_ni)
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
