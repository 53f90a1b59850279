// Down-converters of all qubits, each fed by the aligned word of its own feedline

`include "aq_assert.svh"

module aq_ddc_bank
  import aq_pkg::*;
#(
    parameter int unsigned NUM_FEEDLINES = 2,
    parameter int unsigned QUBITS_PER_FEEDLINE = 8,
    localparam int unsigned NumQubits = NUM_FEEDLINES * QUBITS_PER_FEEDLINE
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  adc_sample_t [NUM_FEEDLINES-1:0][SAMPLES_PER_WORD-1:0] aligned_i,
    input  window_tag_t [    NumQubits-1:0]                       tag_i,
    input  logic        [    NumQubits-1:0]                       nco_start_i,
    input  logic        [    NumQubits-1:0][     PHASE_WIDTH-1:0] nco_freq_i,
    input  logic        [    NumQubits-1:0][     PHASE_WIDTH-1:0] nco_phase_i,
    input  logic        [    NumQubits-1:0]                       flush_i,
    output ddc_sample_t [    NumQubits-1:0]                       sample_o,
    output window_tag_t [    NumQubits-1:0]                       tag_o
);

  `AQ_STATIC_ASSERT(g_feedline_check, NUM_FEEDLINES >= 1 && NUM_FEEDLINES <= MAX_FEEDLINES)
  `AQ_STATIC_ASSERT(g_qubit_check,
                    QUBITS_PER_FEEDLINE >= 1 && QUBITS_PER_FEEDLINE <= MAX_QUBITS_PER_FEEDLINE)

  for (genvar q = 0; q < NumQubits; q++) begin : g_channel
    aq_ddc_channel u_channel (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .aligned_i  (aligned_i[q/QUBITS_PER_FEEDLINE]),
        .tag_i      (tag_i[q]),
        .nco_start_i(nco_start_i[q]),
        .nco_freq_i (nco_freq_i[q]),
        .nco_phase_i(nco_phase_i[q]),
        .flush_i    (flush_i[q]),
        .sample_o   (sample_o[q]),
        .tag_o      (tag_o[q])
    );
  end

endmodule
