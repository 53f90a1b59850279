// Host windows onto the instruction and kernel RAMs.
//
// The RAMs belong to their lane and integrator, so we reach them only while the owning qubit is
// idle, which means its lane is stopped or halted with nothing in flight, and refuse the access
// otherwise. The lane makes the final decision for its instruction RAM in the cycle the request
// arrives and may still refuse it, so an instruction commit waits for that answer before its write
// response. An instruction is 48 bits wide. Its low word waits in a staging register until the
// write of its upper half commits both.

`include "aq_assert.svh"

module aq_regs_ram
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // register bus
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
    // instruction RAMs
    output logic         [ NUM_QUBITS-1:0]                  instr_req_o,
    output logic                                            instr_we_o,
    output pc_t                                             instr_addr_o,
    output logic         [INSTR_WIDTH-1:0]                  instr_wdata_o,
    input  logic         [ NUM_QUBITS-1:0][INSTR_WIDTH-1:0] instr_rdata_i,
    input  logic         [ NUM_QUBITS-1:0]                  instr_error_i,
    // kernel RAMs
    output logic         [ NUM_QUBITS-1:0]                  kernel_req_o,
    output logic                                            kernel_we_o,
    output kernel_addr_t                                    kernel_addr_o,
    output kernel_word_t                                    kernel_wdata_o,
    input  kernel_word_t [ NUM_QUBITS-1:0]                  kernel_rdata_i
);

  localparam int unsigned IndexWidth = (NUM_QUBITS > 1) ? $clog2(NUM_QUBITS) : 1;
  localparam int unsigned InstrHighBits = INSTR_WIDTH - REG_DATA_WIDTH;

  typedef logic [IndexWidth-1:0] index_t;

  // Decode has already refused qubits this build does not have
  index_t write_index;
  index_t read_index;
  logic   write_instr;
  logic   write_kernel;
  logic   write_idle;
  logic   read_instr;
  logic   read_kernel;
  logic   read_idle;

  assign write_index = wr_access_i.index[IndexWidth-1:0];
  assign write_instr = wr_valid_i && (wr_access_i.region == REGION_INSTR);
  assign write_kernel = wr_valid_i && (wr_access_i.region == REGION_KERNEL);
  assign write_idle = qubit_idle_i[write_index];

  assign read_index = rd_issue_access_i.index[IndexWidth-1:0];
  assign read_instr = rd_issue_i && (rd_issue_access_i.region == REGION_INSTR);
  assign read_kernel = rd_issue_i && (rd_issue_access_i.region == REGION_KERNEL);
  assign read_idle = qubit_idle_i[read_index];

  assign wr_refuse_o = (write_instr || write_kernel) && !write_idle;
  assign wr_defer_o = write_instr && wr_access_i.offset[2] && write_idle;

  // Low instruction word. The staging register loads one cycle after the write executes, so the
  // late idle check drives a single flop. The bus data is still stable then, because the next
  // write cannot start before this one's response.
  logic [REG_DATA_WIDTH-1:0] staging_q;
  logic staging_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_load_q <= 1'b0;
      staging_q <= '0;
    end else begin
      staging_load_q <= write_instr && write_idle && !wr_access_i.offset[2];
      if (staging_load_q) begin
        staging_q <= wr_data_i;
      end
    end
  end

  // RAM requests, registered onto the ports. Only the request bits wait for the idle check, so
  // the late idle inputs reach one gate per qubit and never the address or data registers.
  logic instr_go;
  logic kernel_go;
  logic [NUM_QUBITS-1:0] instr_req_d;
  logic [NUM_QUBITS-1:0] kernel_req_d;

  assign instr_go  = (write_instr && wr_access_i.offset[2]) || read_instr;
  assign kernel_go = write_kernel || read_kernel;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_request
    assign instr_req_d[q] = qubit_idle_i[q] &&
        ((write_instr && wr_access_i.offset[2] && (write_index == index_t'(q))) ||
         (read_instr && (read_index == index_t'(q))));
    assign kernel_req_d[q] = qubit_idle_i[q] &&
        ((write_kernel && (write_index == index_t'(q))) ||
         (read_kernel && (read_index == index_t'(q))));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      instr_req_o <= '0;
      instr_we_o <= 1'b0;
      instr_addr_o <= '0;
      instr_wdata_o <= '0;
      kernel_req_o <= '0;
      kernel_we_o <= 1'b0;
      kernel_addr_o <= '0;
      kernel_wdata_o <= '0;
    end else begin
      instr_req_o  <= instr_req_d;
      kernel_req_o <= kernel_req_d;

      if (instr_go) begin
        instr_we_o <= write_instr;
        instr_addr_o <= write_instr ? wr_access_i.offset[3+:PC_WIDTH] :
                                      rd_issue_access_i.offset[3+:PC_WIDTH];
      end
      if (write_instr && wr_access_i.offset[2]) begin
        instr_wdata_o <= {wr_data_i[InstrHighBits-1:0], staging_q};
      end

      if (kernel_go) begin
        kernel_we_o <= write_kernel;
        kernel_addr_o <= write_kernel ? wr_access_i.offset[2+:KERNEL_ADDR_WIDTH] :
                                        rd_issue_access_i.offset[2+:KERNEL_ADDR_WIDTH];
      end
      if (write_kernel) begin
        kernel_wdata_o <= wr_data_i;
      end
    end
  end

  // Answers of the RAM ports. A request is on the ports in the cycle after issue or execute, and
  // its read data and the lane's refusal come back RAM_READ_LATENCY cycles later. One read and one
  // write are in flight at most, and the read-side stall keeps them on different cycles.
  localparam int unsigned ReturnStages = RAM_READ_LATENCY + 1;

  logic [ReturnStages-1:0] read_ram_q;
  logic [ReturnStages-1:0] commit_q;
  logic read_refuse_q;
  logic read_kernel_q;
  logic read_high_q;
  index_t read_index_q;
  index_t commit_index_q;
  logic read_returns;
  reg_data_t rd_word_q;
  logic [INSTR_WIDTH-1:0] instr_word;
  reg_data_t instr_half;

  assign read_returns = read_ram_q[ReturnStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ram_q <= '0;
      commit_q <= '0;
      read_refuse_q <= 1'b0;
      read_kernel_q <= 1'b0;
      read_high_q <= 1'b0;
      read_index_q <= '0;
      commit_index_q <= '0;
    end else begin
      read_ram_q <= {read_ram_q[ReturnStages-2:0], (read_instr || read_kernel) && read_idle};
      commit_q   <= {commit_q[ReturnStages-2:0], wr_defer_o};
      if (read_instr || read_kernel) begin
        read_refuse_q <= !read_idle;
        read_kernel_q <= read_kernel;
        read_high_q   <= rd_issue_access_i.offset[2];
        read_index_q  <= read_index;
      end else if (read_returns && !read_kernel_q && instr_error_i[read_index_q]) begin
        read_refuse_q <= 1'b1;
      end
      if (wr_defer_o) begin
        commit_index_q <= write_index;
      end
    end
  end

  assign wr_late_valid_o = commit_q[ReturnStages-1];
  assign wr_late_refuse_o = instr_error_i[commit_index_q];

  assign instr_word = instr_rdata_i[read_index_q];
  assign instr_half = read_high_q ? reg_data_t'(instr_word[INSTR_WIDTH-1:REG_DATA_WIDTH]) :
                                    instr_word[REG_DATA_WIDTH-1:0];

  always_ff @(posedge clk_i) begin
    if (read_returns) begin
      rd_word_q <= read_kernel_q ? reg_data_t'(kernel_rdata_i[read_index_q]) : instr_half;
    end
  end

  assign rd_word_o   = rd_word_q;
  assign rd_refuse_o = read_refuse_q;

  // Invariants
  `AQ_STATIC_ASSERT(s_instr_fits, INSTR_WIDTH > REG_DATA_WIDTH && InstrHighBits <= 16)
  `AQ_STATIC_ASSERT(s_kernel_fits, $bits(kernel_word_t) == REG_DATA_WIDTH)
  `AQ_ASSERT(a_staging_data_held, staging_load_q |-> $stable(wr_data_i) && !wr_valid_i, clk_i,
             rst_ni)
  `AQ_ASSERT(a_one_port_user, !((write_instr || write_kernel) && (read_instr || read_kernel)),
             clk_i, rst_ni)
  `AQ_ASSERT_ONEHOT0(a_instr_req_onehot, instr_req_o, clk_i, rst_ni)
  `AQ_ASSERT_ONEHOT0(a_kernel_req_onehot, kernel_req_o, clk_i, rst_ni)
  `AQ_ASSERT(a_instr_idle, |(instr_req_o & ~$past(qubit_idle_i)) == 1'b0, clk_i, rst_ni)
  `AQ_ASSERT(a_kernel_idle, |(kernel_req_o & ~$past(qubit_idle_i)) == 1'b0, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_ports_known, {instr_req_o, instr_we_o, instr_addr_o, kernel_req_o,
                                   kernel_we_o, kernel_addr_o}, clk_i, rst_ni)
  `AQ_ASSERT(a_one_commit, wr_defer_o |-> commit_q == '0, clk_i, rst_ni)
  `AQ_ASSERT(a_answers_apart, !(read_returns && wr_late_valid_o), clk_i, rst_ni)
  `AQ_COVER(c_instr_read, |instr_req_o && !instr_we_o, clk_i, rst_ni)
  `AQ_COVER(c_lane_refused, wr_late_valid_o && wr_late_refuse_o, clk_i, rst_ni)
  `AQ_COVER(c_refused, wr_refuse_o, clk_i, rst_ni)

endmodule
