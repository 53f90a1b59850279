// Bank of weighted integrators, one channel and one kernel RAM per qubit

`include "aq_assert.svh"

module aq_integrator
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  window_tag_t   [NUM_QUBITS-1:0]                        kernel_tag_i,
    input  ddc_sample_t   [NUM_QUBITS-1:0]                        sample_i,
    input  window_tag_t   [NUM_QUBITS-1:0]                        tag_i,
    input  logic          [NUM_QUBITS-1:0][INTEG_SHIFT_WIDTH-1:0] shift_i,
    input  logic          [NUM_QUBITS-1:0]                        flush_i,
    input  logic          [NUM_QUBITS-1:0]                        host_req_i,
    input  logic                                                  host_we_i,
    input  kernel_addr_t                                          host_addr_i,
    input  kernel_word_t                                          host_wdata_i,
    output kernel_word_t  [NUM_QUBITS-1:0]                        host_rdata_o,
    output logic          [NUM_QUBITS-1:0]                        result_valid_o,
    output integ_result_t [NUM_QUBITS-1:0]                        result_o
);

  `AQ_STATIC_ASSERT(g_qubits_check, NUM_QUBITS >= 1 && NUM_QUBITS <= MAX_QUBITS)

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_channel
    aq_integrator_channel u_channel (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .kernel_tag_i  (kernel_tag_i[q]),
        .sample_i      (sample_i[q]),
        .tag_i         (tag_i[q]),
        .shift_i       (shift_i[q]),
        .flush_i       (flush_i[q]),
        .host_req_i    (host_req_i[q]),
        .host_we_i     (host_we_i),
        .host_addr_i   (host_addr_i),
        .host_wdata_i  (host_wdata_i),
        .host_rdata_o  (host_rdata_o[q]),
        .result_valid_o(result_valid_o[q]),
        .result_o      (result_o[q])
    );
  end

endmodule
