// Host window with the kernel port as each integrator channel reads it

module aq_regs_ram_kernel_port
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                            clk_i,
    // verilator lint_off SYNCASYNCNET // the module's assertions read the reset in disable iff
    input  logic                                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                            wr_valid_i,
    input  reg_access_t                                     wr_access_i,
    input  reg_data_t                                       wr_data_i,
    output logic                                            wr_refuse_o,
    output logic                                            wr_defer_o,
    output logic                                            wr_late_valid_o,
    output logic                                            wr_late_refuse_o,
    input  logic                                            rd_issue_i,
    input  reg_access_t                                     rd_issue_access_i,
    output reg_data_t                                       rd_word_o,
    output logic                                            rd_refuse_o,
    input  logic         [ NUM_QUBITS-1:0]                  qubit_idle_i,
    output logic         [ NUM_QUBITS-1:0]                  instr_req_o,
    output logic                                            instr_we_o,
    output pc_t                                             instr_addr_o,
    output logic         [INSTR_WIDTH-1:0]                  instr_wdata_o,
    input  logic         [ NUM_QUBITS-1:0][INSTR_WIDTH-1:0] instr_rdata_i,
    input  logic         [ NUM_QUBITS-1:0]                  instr_error_i,
    output logic         [ NUM_QUBITS-1:0]                  host_req_o,
    output logic         [ NUM_QUBITS-1:0]                  host_we_o,
    output kernel_addr_t [ NUM_QUBITS-1:0]                  host_addr_o,
    output kernel_word_t [ NUM_QUBITS-1:0]                  host_wdata_o,
    input  kernel_word_t [ NUM_QUBITS-1:0]                  kernel_rdata_i
);

  logic         [NUM_QUBITS-1:0] kernel_req;
  logic                          kernel_we;
  kernel_addr_t                  kernel_addr;
  kernel_word_t                  kernel_wdata;

  aq_regs_ram #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_ram (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid_i),
      .wr_access_i      (wr_access_i),
      .wr_data_i        (wr_data_i),
      .wr_refuse_o      (wr_refuse_o),
      .wr_defer_o       (wr_defer_o),
      .wr_late_valid_o  (wr_late_valid_o),
      .wr_late_refuse_o (wr_late_refuse_o),
      .rd_issue_i       (rd_issue_i),
      .rd_issue_access_i(rd_issue_access_i),
      .rd_word_o        (rd_word_o),
      .rd_refuse_o      (rd_refuse_o),
      .qubit_idle_i     (qubit_idle_i),
      .instr_req_o      (instr_req_o),
      .instr_we_o       (instr_we_o),
      .instr_addr_o     (instr_addr_o),
      .instr_wdata_o    (instr_wdata_o),
      .instr_rdata_i    (instr_rdata_i),
      .instr_error_i    (instr_error_i),
      .kernel_req_o     (kernel_req),
      .kernel_we_o      (kernel_we),
      .kernel_addr_o    (kernel_addr),
      .kernel_wdata_o   (kernel_wdata),
      .kernel_rdata_i   (kernel_rdata_i)
  );

  // Host request registers of the integrator channels, loaded only with a request
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_channel
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        host_req_o[q] <= 1'b0;
      end else begin
        host_req_o[q] <= kernel_req[q];
      end
    end

    always_ff @(posedge clk_i) begin
      if (kernel_req[q]) begin
        host_we_o[q]    <= kernel_we;
        host_addr_o[q]  <= kernel_addr;
        host_wdata_o[q] <= kernel_wdata;
      end
    end
  end

endmodule
