// Numerically controlled oscillator of one qubit
//
// Four phase accumulators, one per sample of a word, restart at P + k*F on start_i and then advance
// by 4*F every cycle. From each phase we register a table index for the sine and one for the
// cosine, read the quarter-wave table with each, and scale the other quadrature by the eight phase
// bits below the index into a first-order correction. The correction products have a stage of
// their own and the last stage rounds and saturates, so the LO of window word 0 leaves NCO_DEPTH
// cycles after start_i. The frequency word must be on freq_i four cycles before start_i and the
// phase offset three cycles before it, because both are registered and the restart phases are
// built from them.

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
  // The error is split at bit 7 into a signed upper and an unsigned lower part
  localparam int unsigned ErrorSplit = 7;
  localparam int unsigned PartWidth = LO_WIDTH + ErrorSplit + 1;
  // The correction is the product over 2**21, rounded half up
  localparam int unsigned CorrectionShift = 21;
  localparam int unsigned TotalWidth = LO_WIDTH + CorrectionShift + 2;
  localparam int unsigned SumWidth = LO_WIDTH + 1;
  localparam int signed LoMax = 2 ** (LO_WIDTH - 1) - 1;

  typedef logic [PHASE_WIDTH-1:0] phase_t;
  typedef logic signed [CORRECTION_WIDTH-1:0] fine_t;
  typedef logic signed [GainWidth-1:0] gain_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [ErrorWidth-ErrorSplit-1:0] high_t;
  typedef logic signed [ErrorSplit:0] low_t;
  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic signed [TotalWidth-1:0] total_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  `AQ_STATIC_ASSERT(g_depth_check, NCO_DEPTH == 5)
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
  phase_t freq_q;
  phase_t phase_q;
  phase_t [SAMPLES_PER_WORD:0] odd_part_q;
  phase_t [SAMPLES_PER_WORD:0] even_part_q;
  phase_t step_q;

  // Each multiple k*F is kept as its odd part (k & 1)*F and its even part (k & ~1)*F, which for
  // four samples a word are only shifts of F, and the restart sum adds both. A 32-bit adder for 3*F
  // between freq_q and the multiples missed the clock after placement at full size.
  `AQ_STATIC_ASSERT(g_multiple_check, SAMPLES_PER_WORD == 4)

  // The restart sum is split in halves over two cycles, because a 32-bit carry chain does not fit
  // one cycle at the slow corner. Three low halves carry up to 2 into the high half. Only phase
  // bits from FineLsb up reach the LO, so the restart keeps those, and the accumulators' first low
  // step (restart plus 4*F) is summed beside the high half.
  localparam int unsigned HalfPhase = PHASE_WIDTH / 2;
  localparam int unsigned LowWidth = HalfPhase + 2;

  typedef logic [HalfPhase-1:0] half_t;
  typedef logic [PHASE_WIDTH-1:FineLsb] used_phase_t;

  logic        [SAMPLES_PER_WORD-1:0][LowWidth-1:0] restart_low_q;
  used_phase_t [SAMPLES_PER_WORD-1:0]               restart_q;
  half_t       [SAMPLES_PER_WORD-1:0]               restart_ahead_q;
  logic        [SAMPLES_PER_WORD-1:0]               restart_carry_q;
  phase_t                                           advance_q;

  always_ff @(posedge clk_i) begin
    freq_q  <= freq_i;
    phase_q <= phase_i;
    for (int k = 0; k <= SAMPLES_PER_WORD; k++) begin
      odd_part_q[k]  <= (k & 1) != 0 ? freq_q : '0;
      even_part_q[k] <= freq_q * phase_t'(k & ~1);
    end
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      restart_low_q[k] <= LowWidth'(phase_q[HalfPhase-1:0])
          + LowWidth'(odd_part_q[k][HalfPhase-1:0]) + LowWidth'(even_part_q[k][HalfPhase-1:0]);
      restart_q[k] <= {
        phase_q[PHASE_WIDTH-1:HalfPhase] + odd_part_q[k][PHASE_WIDTH-1:HalfPhase]
            + even_part_q[k][PHASE_WIDTH-1:HalfPhase]
            + HalfPhase'(restart_low_q[k][LowWidth-1:HalfPhase]),
        restart_low_q[k][HalfPhase-1:FineLsb]
      };
      {restart_carry_q[k], restart_ahead_q[k]} <= {1'b0, restart_low_q[k][HalfPhase-1:0]}
          + {1'b0, step_q[HalfPhase-1:0]};
    end
    step_q <= even_part_q[SAMPLES_PER_WORD];
    if (start_i) begin
      advance_q <= step_q;
    end
  end

  // Phase accumulators

  // Each accumulator adds in two halves of 16 bits, because the 32-bit add missed the clock after
  // placement at full size. The low half runs one step ahead of the phase, so its carry into the
  // high half is already a register when the high half adds it.
  half_t       [SAMPLES_PER_WORD-1:0]                      theta_high_q;
  logic        [SAMPLES_PER_WORD-1:0][HalfPhase-1:FineLsb] theta_fine_q;
  half_t       [SAMPLES_PER_WORD-1:0]                      ahead_q;
  logic        [SAMPLES_PER_WORD-1:0]                      carry_q;
  used_phase_t [SAMPLES_PER_WORD-1:0]                      theta;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
      if (start_i) begin
        theta_high_q[k] <= restart_q[k][PHASE_WIDTH-1:HalfPhase];
        theta_fine_q[k] <= restart_q[k][HalfPhase-1:FineLsb];
        ahead_q[k]      <= restart_ahead_q[k];
        carry_q[k]      <= restart_carry_q[k];
      end else begin
        theta_high_q[k] <= theta_high_q[k] + advance_q[PHASE_WIDTH-1:HalfPhase]
            + HalfPhase'(carry_q[k]);
        theta_fine_q[k] <= ahead_q[k][HalfPhase-1:FineLsb];
        {carry_q[k], ahead_q[k]} <= {1'b0, ahead_q[k]} + {1'b0, advance_q[HalfPhase-1:0]};
      end
    end
  end

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_theta
    assign theta[k] = {theta_high_q[k], theta_fine_q[k]};
  end

  // Table index and slope error

  // The quadrant's low bit mirrors the index, so each table reads one index of its own and no
  // choice follows the read. The index registers keep the table's decoders off the accumulators,
  // whose bits would otherwise drive both tables and the adder. The cosine index is the complement
  // of the sine index, and synthesis joined the two into one register that drove both tables, so
  // both carry keep.
  (* keep *)
  logic   [SAMPLES_PER_WORD-1:0][IndexWidth-1:0] sin_index_q;
  (* keep *)
  logic   [SAMPLES_PER_WORD-1:0][IndexWidth-1:0] cos_index_q;
  logic   [SAMPLES_PER_WORD-1:0][           1:0] index_quadrant_q;
  error_t [SAMPLES_PER_WORD-1:0]                 index_error_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_index
    logic  [IndexWidth-1:0] index;
    logic  [           1:0] quadrant;
    fine_t                  fine;
    gain_t                  fine_wide;
    gain_t                  scaled;

    assign quadrant = theta[k][PHASE_WIDTH-1-:2];
    assign index = theta[k][PHASE_WIDTH-3-:IndexWidth];

    // Inverting the top bit subtracts 128 from the fine phase
    assign fine = {~theta[k][FineLsb+CORRECTION_WIDTH-1], theta[k][FineLsb+:CORRECTION_WIDTH-1]};
    assign fine_wide = gain_t'(fine);
    assign scaled = (fine_wide <<< 14) + (fine_wide <<< 13) + (fine_wide <<< 10) + (fine_wide <<< 7)
        + (fine_wide <<< 3) + gain_t'(1 << (GainShift - 1));

    always_ff @(posedge clk_i) begin
      sin_index_q[k]      <= quadrant[0] ? ~index : index;
      cos_index_q[k]      <= quadrant[0] ? index : ~index;
      index_quadrant_q[k] <= quadrant;
      index_error_q[k]    <= error_t'(scaled >>> GainShift);
    end
  end

  // Table read

  // The sign of the coarse value moves into the error word, because C * e equals |C| * (-e) for a
  // negative C. The read then ends at a register, and the negation of e runs beside it.
  //
  // The slope products read copies of these registers, one magnitude for each product and one
  // error word for each byte of the magnitude, so that no bit or digit select drives more than
  // one short product. The copies carry keep, because synthesis would join equal registers again.
  (* keep *)
  lo_t [SAMPLES_PER_WORD-1:0] sin_magnitude_q;
  (* keep *)
  lo_t [SAMPLES_PER_WORD-1:0] cos_magnitude_q;
  (* keep *)
  lo_t [SAMPLES_PER_WORD-1:0] sin_magnitude_copy_q;
  (* keep *)
  lo_t [SAMPLES_PER_WORD-1:0] cos_magnitude_copy_q;
  logic [SAMPLES_PER_WORD-1:0][1:0] read_quadrant_q;
  (* keep *)
  error_t [SAMPLES_PER_WORD-1:0] sin_error_q;
  (* keep *)
  error_t [SAMPLES_PER_WORD-1:0] cos_error_q;
  (* keep *)
  error_t [SAMPLES_PER_WORD-1:0] sin_error_copy_q;
  (* keep *)
  error_t [SAMPLES_PER_WORD-1:0] cos_error_copy_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_lookup
    logic   [1:0] quadrant;
    lo_t          sin_magnitude;
    lo_t          cos_magnitude;
    error_t       sin_error;
    error_t       cos_error;

    assign quadrant  = index_quadrant_q[k];
    assign sin_error = (quadrant[1] ^ quadrant[0]) ? -index_error_q[k] : index_error_q[k];
    assign cos_error = quadrant[1] ? -index_error_q[k] : index_error_q[k];

    aq_nco_table u_sin (
        .index_i(sin_index_q[k]),
        .value_o(sin_magnitude)
    );

    aq_nco_table u_cos (
        .index_i(cos_index_q[k]),
        .value_o(cos_magnitude)
    );

    // The sine is corrected along the cosine and the cosine along the sine
    always_ff @(posedge clk_i) begin
      sin_magnitude_q[k]      <= sin_magnitude;
      cos_magnitude_q[k]      <= cos_magnitude;
      sin_magnitude_copy_q[k] <= sin_magnitude;
      cos_magnitude_copy_q[k] <= cos_magnitude;
      read_quadrant_q[k]      <= quadrant;
      sin_error_q[k]          <= sin_error;
      cos_error_q[k]          <= cos_error;
      sin_error_copy_q[k]     <= sin_error;
      cos_error_copy_q[k]     <= cos_error;
    end
  end

  // Coarse values

  lo_t [SAMPLES_PER_WORD-1:0] coarse_sin_q;
  lo_t [SAMPLES_PER_WORD-1:0] coarse_cos_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_coarse
    logic [1:0] quadrant;
    lo_t        sin_magnitude;
    lo_t        cos_magnitude;

    assign quadrant = read_quadrant_q[k];
    assign sin_magnitude = sin_magnitude_q[k];
    assign cos_magnitude = cos_magnitude_q[k];

    always_ff @(posedge clk_i) begin
      coarse_sin_q[k] <= quadrant[1] ? -sin_magnitude : sin_magnitude;
      coarse_cos_q[k] <= (quadrant[1] ^ quadrant[0]) ? -cos_magnitude : cos_magnitude;
    end
  end

  // Slope products

  // Each product C * e is built from two short products, of e's upper and lower part, and the last
  // stage adds them. A single 16 x 14 product with its long carry chain does not fit the cycle.
  // Each short product is in turn the sum of C's upper byte times a copy of e's part and C's lower
  // byte times e's part, so that each digit select of e drives one byte of C.
  localparam int unsigned ByteWidth = 8;

  function automatic part_t split_product(lo_t magnitude, part_t upper_error, part_t lower_error);
    part_t upper;
    part_t lower;
    upper = part_t'($signed(magnitude[LO_WIDTH-1:ByteWidth]));
    lower = part_t'({1'b0, magnitude[ByteWidth-1:0]});
    return ((upper * upper_error) <<< ByteWidth) + lower * lower_error;
  endfunction

  part_t [SAMPLES_PER_WORD-1:0] sin_high_q;
  part_t [SAMPLES_PER_WORD-1:0] sin_low_q;
  part_t [SAMPLES_PER_WORD-1:0] cos_high_q;
  part_t [SAMPLES_PER_WORD-1:0] cos_low_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_slope
    high_t sin_error_high;
    low_t  sin_error_low;
    high_t cos_error_high;
    low_t  cos_error_low;
    high_t sin_copy_high;
    low_t  sin_copy_low;
    high_t cos_copy_high;
    low_t  cos_copy_low;

    assign sin_error_high = sin_error_q[k][ErrorWidth-1:ErrorSplit];
    assign sin_error_low  = {1'b0, sin_error_q[k][ErrorSplit-1:0]};
    assign cos_error_high = cos_error_q[k][ErrorWidth-1:ErrorSplit];
    assign cos_error_low  = {1'b0, cos_error_q[k][ErrorSplit-1:0]};
    assign sin_copy_high  = sin_error_copy_q[k][ErrorWidth-1:ErrorSplit];
    assign sin_copy_low   = {1'b0, sin_error_copy_q[k][ErrorSplit-1:0]};
    assign cos_copy_high  = cos_error_copy_q[k][ErrorWidth-1:ErrorSplit];
    assign cos_copy_low   = {1'b0, cos_error_copy_q[k][ErrorSplit-1:0]};

    always_ff @(posedge clk_i) begin
      sin_high_q[k] <= split_product(
          cos_magnitude_copy_q[k], part_t'(sin_copy_high), part_t'(sin_error_high)
      );
      sin_low_q[k] <= split_product(
          cos_magnitude_q[k], part_t'(sin_copy_low), part_t'(sin_error_low)
      );
      cos_high_q[k] <= split_product(
          sin_magnitude_copy_q[k], part_t'(cos_copy_high), part_t'(cos_error_high)
      );
      cos_low_q[k] <= split_product(
          sin_magnitude_q[k], part_t'(cos_copy_low), part_t'(cos_error_low)
      );
    end
  end

  // Correction, rounding and saturation

  // With P the product, the sine is S + floor((P + 2**20) / 2**21) and the cosine
  // C - floor((P + 2**20) / 2**21). We write both as one sum over 2**21, the cosine as
  // floor((C * 2**21 - P + 2**20 - 1) / 2**21), so each takes a single carry chain.
  lo_t [SAMPLES_PER_WORD-1:0] lo_sin_q;
  lo_t [SAMPLES_PER_WORD-1:0] lo_cos_q;

  for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_correct
    total_t sin_total;
    total_t cos_total;

    assign sin_total = (total_t'(coarse_sin_q[k]) <<< CorrectionShift)
        + (total_t'(sin_high_q[k]) <<< ErrorSplit) + total_t'(sin_low_q[k])
        + total_t'(1 << (CorrectionShift - 1));
    assign cos_total = (total_t'(coarse_cos_q[k]) <<< CorrectionShift)
        - (total_t'(cos_high_q[k]) <<< ErrorSplit) - total_t'(cos_low_q[k])
        + total_t'((1 << (CorrectionShift - 1)) - 1);

    always_ff @(posedge clk_i) begin
      lo_sin_q[k] <= saturate(sum_t'(sin_total >>> CorrectionShift));
      lo_cos_q[k] <= saturate(sum_t'(cos_total >>> CorrectionShift));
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
  `AQ_ASSERT(a_config_known, start_i |-> !$isunknown({restart_q, restart_ahead_q, restart_carry_q,
                                                      step_q}), clk_i, rst_ni)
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
