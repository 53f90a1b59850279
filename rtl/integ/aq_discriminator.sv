// Bank of state discriminators, one channel per qubit

`include "aq_assert.svh"

module aq_discriminator
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic          [NUM_QUBITS-1:0]                            result_valid_i,
    input  integ_result_t [NUM_QUBITS-1:0]                            result_i,
    input  coef_t         [NUM_QUBITS-1:0][       NUM_BOUNDARIES-1:0] coef_a_i,
    input  coef_t         [NUM_QUBITS-1:0][       NUM_BOUNDARIES-1:0] coef_b_i,
    input  coef_t         [NUM_QUBITS-1:0][       NUM_BOUNDARIES-1:0] coef_c_i,
    input  logic          [NUM_QUBITS-1:0][THRESHOLD_SHIFT_WIDTH-1:0] shift_i,
    input  qstate_e       [NUM_QUBITS-1:0][    2**$bits(qstate_e)-1:0] shelve_map_i,
    input  logic          [NUM_QUBITS-1:0]                            flush_i,
    output logic          [NUM_QUBITS-1:0]                            result_valid_o,
    output result_t       [NUM_QUBITS-1:0]                            result_o
);

  `AQ_STATIC_ASSERT(g_qubits_check, NUM_QUBITS >= 1 && NUM_QUBITS <= MAX_QUBITS)

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_channel
    aq_discriminator_channel u_channel (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .result_valid_i(result_valid_i[q]),
        .result_i      (result_i[q]),
        .coef_a_i      (coef_a_i[q]),
        .coef_b_i      (coef_b_i[q]),
        .coef_c_i      (coef_c_i[q]),
        .shift_i       (shift_i[q]),
        .shelve_map_i  (shelve_map_i[q]),
        .flush_i       (flush_i[q]),
        .result_valid_o(result_valid_o[q]),
        .result_o      (result_o[q])
    );
  end

endmodule
