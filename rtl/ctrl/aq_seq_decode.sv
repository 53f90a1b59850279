// Instruction decode of a sequencer lane

`include "aq_assert.svh"

// We check every word as it leaves the fetch queue and tell whether it makes the lane wait after
// acting. The checks run in a fixed order, and the first that fails gives the halt cause. The
// lane passes its operand layouts down as parameters.

module aq_seq_decode
  import aq_pkg::*;
#(
    parameter int unsigned DEPTH            = INSTR_DEPTH,
    parameter int unsigned PLAY_BITS        = PULSE_ID_WIDTH + 1,
    parameter int unsigned MEASURE_BITS     = WINDOW_LEN_WIDTH + 2,
    parameter int unsigned ADVANCE_BITS     = QUBIT_ID_WIDTH + MEAS_INDEX_WIDTH,
    parameter int unsigned FEEDFORWARD_BITS = QUBIT_ID_WIDTH + BRANCH_INDEX_WIDTH
) (
    input  logic        [ OPCODE_WIDTH-1:0] opcode_i,
    input  logic        [OPERAND_WIDTH-1:0] operands_i,
    input  logic                            runoff_i,
    output halt_cause_e                     fault_o,
    output logic                            holds_o
);

  localparam int unsigned CounterWidth = $clog2(NUM_LOOP_COUNTERS);
  localparam int unsigned TargetLsb = OPERAND_WIDTH - PC_WIDTH;
  localparam logic [PC_WIDTH:0] Depth = (PC_WIDTH + 1)'(DEPTH);

  // Reserved operand bits: everything above the fields. A table operand sits in the place of a
  // source qubit, and the source bits above it are reserved.
  typedef logic [OPERAND_WIDTH-1:0] operands_t;
  localparam operands_t MeasureReserved = operands_t'('1) << MEASURE_BITS;
  localparam operands_t TableReserved = ((operands_t'(1) << QUBIT_ID_WIDTH) - 1'b1)
      & ~((operands_t'(1) << FF_TABLE_WIDTH) - 1'b1);
  localparam operands_t AdvanceReserved = (operands_t'('1) << ADVANCE_BITS)
      & ~(operands_t'(1) << ADVANCE_TABLE_BIT);
  localparam operands_t AdvanceTableReserved = AdvanceReserved | TableReserved;
  localparam operands_t FeedforwardReserved = ((operands_t'(1) << EXT_SUBOP_LSB) - 1'b1)
      & ((operands_t'('1) << FEEDFORWARD_BITS) | TableReserved);

  `AQ_STATIC_ASSERT(lru_in_fields, MEASURE_LRU_BIT < MEASURE_BITS)
  `AQ_STATIC_ASSERT(shelve_in_fields, MEASURE_SHELVE_BIT < MEASURE_BITS)
  `AQ_STATIC_ASSERT(deplete_in_fields, MEASURE_DEPLETE_BIT < MEASURE_BITS)
  `AQ_STATIC_ASSERT(bin_in_fields, MEASURE_BIN_BIT < MEASURE_BITS)
  `AQ_STATIC_ASSERT(ext_subop_on_top, EXT_SUBOP_LSB + EXT_SUBOP_WIDTH == OPERAND_WIDTH)
  `AQ_STATIC_ASSERT(table_bit_above_count, ADVANCE_TABLE_BIT == ADVANCE_BITS)
  `AQ_STATIC_ASSERT(table_in_source, FF_TABLE_WIDTH <= QUBIT_ID_WIDTH)

  // Illegal instruction checks
  function automatic halt_cause_e check(logic [OPCODE_WIDTH-1:0] opcode,
                                        logic [OPERAND_WIDTH-1:0] operands);
    window_len_t length;
    logic [LOOP_COUNT_WIDTH-1:0] iterations;
    logic [PC_WIDTH:0] target;
    halt_cause_e cause;
    length = operands[WINDOW_LEN_WIDTH-1:0];
    iterations = operands[CounterWidth+:LOOP_COUNT_WIDTH];
    target = {1'b0, operands[OPERAND_WIDTH-1:TargetLsb]};
    cause = HALT_NONE;
    case (opcode)
      OP_WAIT: begin
        if (operands[OPERAND_WIDTH-1:1] != '0) begin
          cause = HALT_RESERVED;
        end
      end
      OP_PLAY: begin
        if (operands[OPERAND_WIDTH-1:PLAY_BITS] != '0) begin
          cause = HALT_RESERVED;
        end
      end
      OP_MEASURE: begin
        if ((operands & MeasureReserved) != '0) begin
          cause = HALT_RESERVED;
        end else if (length < window_len_t'(MIN_WINDOW) || length > window_len_t'(MAX_WINDOW)) begin
          cause = HALT_WINDOW;
        end
      end
      OP_BRANCH: begin
        if (target >= Depth) begin
          cause = HALT_TARGET;
        end
      end
      OP_COUNT: begin
        if (iterations == '0) begin
          cause = HALT_RESERVED;
        end else if (target >= Depth) begin
          cause = HALT_TARGET;
        end
      end
      OP_BARRIER: begin
        if (operands != '0) begin
          cause = HALT_RESERVED;
        end
      end
      OP_ADVANCE: begin
        if ((operands & (operands[ADVANCE_TABLE_BIT] ? AdvanceTableReserved : AdvanceReserved))
            != '0) begin
          cause = HALT_RESERVED;
        end
      end
      OP_EXT: begin
        if (operands[EXT_SUBOP_LSB+:EXT_SUBOP_WIDTH] != EXT_FEEDFORWARD) begin
          cause = HALT_OPCODE;
        end else if ((operands & FeedforwardReserved) != '0) begin
          cause = HALT_RESERVED;
        end
      end
    endcase
    return cause;
  endfunction

  assign fault_o = runoff_i ? HALT_RUNOFF : check(opcode_i, operands_i);
  assign holds_o = fault_o != HALT_NONE
      || opcode_i == OP_WAIT
      || opcode_i == OP_BARRIER
      || (opcode_i == OP_MEASURE && operands_i[WINDOW_LEN_WIDTH] == MEAS_RESET);

endmodule
