// Trace averaging registers: TRACE_CTRL, the unit's status and bin counts, and the trace window.
//
// TRACE_CTRL drives the trace unit directly from cycle 3 of its write. The unit's rules are
// checked in the execute cycle against its BUSY output as it is in that cycle, so a write can
// never re-arm a run under a window that is still being added, and while armed we take nothing
// but a disarm. Window reads go to the unit's host
// port in cycle 2 and are decided there, and the unit answers with data or a refusal two cycles
// later, like the lane does for its instruction RAM.

`include "aq_assert.svh"

module aq_regs_trace
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // register bus
    input  logic                                wr_decode_i,
    input  reg_access_t                         wr_decode_access_i,
    input  logic                                wr_valid_i,
    input  reg_data_t                           wr_data_i,
    output logic                                wr_refuse_o,
    input  logic                                rd_issue_i,
    input  reg_access_t                         rd_issue_access_i,
    input  logic                                rd_sample_i,
    input  reg_access_t                         rd_sample_access_i,
    output reg_data_t                           rd_word_o,
    output reg_data_t                           rd_window_o,
    output logic                                rd_refuse_o,
    // trace unit
    output trace_cfg_t                          cfg_o,
    input  trace_status_t                       status_i,
    output logic                                host_req_o,
    output logic          [TRACE_ADDR_WIDTH-1:0] host_addr_o,
    input  logic          [TRACE_SUM_WIDTH-1:0] host_rdata_i,
    input  logic                                host_error_i
);

  localparam int unsigned QubitLsb = TRACE_QUBIT_LSB;
  localparam int unsigned SkipLsb = TRACE_SKIP_LSB;
  localparam int unsigned WindowsLsb = TRACE_WINDOWS_LSB;
  localparam int unsigned PageWidth = $clog2(TRACE_PAGES);

  // The register words have no index, and a window page needs only its low bits
  logic unused_index;

  assign unused_index = ^{wr_decode_access_i.index, rd_sample_access_i.index,
                          rd_issue_access_i.index[QUBIT_ID_WIDTH-1:PageWidth]};

  // Write decode, registered in the decode cycle
  logic ctrl_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_select_q <= 1'b0;
    end else if (wr_decode_i) begin
      ctrl_select_q <= (wr_decode_access_i.region == REGION_GLOBAL) &&
                       (wr_decode_access_i.offset == REG_TRACE_CTRL);
    end
  end

  // Write checks
  trace_cfg_t                         ctrl_q;
  logic                               write;
  logic                               sets_arm;
  logic       [TRACE_COUNT_WIDTH-1:0] windows;
  qubit_id_t                          qubit;
  logic                               refuse;
  logic                               disarm;

  assign write = wr_valid_i && ctrl_select_q;
  assign sets_arm = wr_data_i[TRACE_ARM_BIT];
  assign windows = wr_data_i[WindowsLsb+:TRACE_COUNT_WIDTH];
  assign qubit = wr_data_i[QubitLsb+:QUBIT_ID_WIDTH];

  // A disarm is checked against BUSY alone. Any other write while armed would re-arm or change
  // the run's settings.
  assign disarm = ctrl_q.arm && !sets_arm;
  assign refuse = status_i.busy || (!disarm && (ctrl_q.arm || (windows == '0) ||
                  (32'(windows) > TRACE_MAX_WINDOWS) || (32'(qubit) >= NUM_QUBITS)));

  assign wr_refuse_o = write && refuse;

  // TRACE_CTRL. A disarm leaves every other field as the run had it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= trace_cfg_t'{
          arm: 1'b0,
          two_bins: TRACE_CTRL_RESET[TRACE_TWO_BINS_BIT],
          qubit: TRACE_CTRL_RESET[QubitLsb+:QUBIT_ID_WIDTH],
          skip_mask: TRACE_CTRL_RESET[SkipLsb+:CAUSE_WIDTH],
          windows: TRACE_CTRL_RESET[WindowsLsb+:TRACE_COUNT_WIDTH]
      };
    end else if (write && !refuse) begin
      ctrl_q.arm <= sets_arm;
      if (!disarm) begin
        ctrl_q.two_bins <= wr_data_i[TRACE_TWO_BINS_BIT];
        ctrl_q.qubit <= qubit;
        ctrl_q.skip_mask <= wr_data_i[SkipLsb+:CAUSE_WIDTH];
        ctrl_q.windows <= windows;
      end
    end
  end

  assign cfg_o = ctrl_q;

  // Register read sample
  function automatic reg_data_t bin_word(trace_bin_status_t bin, logic [3:0] register);
    reg_data_t value = '0;
    unique case (register)
      TRACE_COUNT: begin
        value[TRACE_COUNT_WIDTH-1:0] = bin.count;
        value[TRACE_LENGTH_LSB+:WINDOW_LEN_WIDTH] = bin.length;
        value[TRACE_INVALID_BIT] = bin.invalid;
      end
      TRACE_TAINTED: value[TRACE_EVENT_WIDTH-1:0] = bin.tainted;
      TRACE_SKIPPED: value[TRACE_EVENT_WIDTH-1:0] = bin.skipped;
      TRACE_MISMATCH: value[TRACE_EVENT_WIDTH-1:0] = bin.mismatch;
      default: value = '0;
    endcase
    return value;
  endfunction

  reg_offset_t sample_offset;
  logic        sample_bin;
  reg_data_t   read_value;
  reg_data_t   rd_word_q;

  assign sample_offset = rd_sample_access_i.offset;
  assign sample_bin = sample_offset >= REG_TRACE_COUNT0 + reg_offset_t'(TRACE_STATUS_STRIDE);

  always_comb begin
    read_value = '0;
    if (sample_offset == REG_TRACE_CTRL) begin
      read_value[TRACE_ARM_BIT] = ctrl_q.arm;
      read_value[TRACE_TWO_BINS_BIT] = ctrl_q.two_bins;
      read_value[QubitLsb+:QUBIT_ID_WIDTH] = ctrl_q.qubit;
      read_value[SkipLsb+:CAUSE_WIDTH] = ctrl_q.skip_mask;
      read_value[WindowsLsb+:TRACE_COUNT_WIDTH] = ctrl_q.windows;
    end else if (sample_offset == REG_TRACE_STATUS) begin
      read_value[TRACE_ARMED_BIT] = status_i.armed;
      read_value[TRACE_BUSY_BIT] = status_i.busy;
      read_value[TRACE_DONE_BIT] = status_i.done;
    end else begin
      read_value = bin_word(status_i.bin[sample_bin], sample_offset[3:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_sample_i && (rd_sample_access_i.region == REGION_GLOBAL) &&
        trace_mapped(sample_offset)) begin
      rd_word_q <= read_value;
    end
  end

  assign rd_word_o = rd_word_q;

  // Window reads. The request leaves in cycle 2, and the answer is back in cycle 4, two cycles
  // after the request, where it is registered for the response. Window writes reach no port.
  localparam int unsigned ReturnStages = RAM_READ_LATENCY + 1;

  logic                    read_window;
  logic [PageWidth-1:0]    read_page;
  logic [ReturnStages-1:0] window_q;
  reg_data_t               rd_window_q;
  logic                    rd_refuse_q;

  assign read_window = rd_issue_i && (rd_issue_access_i.region == REGION_TRACE);
  assign read_page = rd_issue_access_i.index[PageWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      host_addr_o <= '0;
      rd_refuse_q <= 1'b0;
    end else begin
      window_q <= {window_q[ReturnStages-2:0], read_window};
      if (read_window) begin
        host_addr_o <= {read_page, rd_issue_access_i.offset[11:2]};
      end
      if (window_q[ReturnStages-1]) begin
        rd_refuse_q <= host_error_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_q[ReturnStages-1]) begin
      rd_window_q <= host_error_i ? '0 : reg_data_t'(host_rdata_i);
    end
  end

  assign host_req_o  = window_q[0];
  assign rd_window_o = rd_window_q;
  assign rd_refuse_o = rd_refuse_q;

  // Invariants
  `AQ_STATIC_ASSERT(s_address_fits, TRACE_ADDR_WIDTH == PageWidth + 10)
  `AQ_STATIC_ASSERT(s_sum_fits, TRACE_SUM_WIDTH == REG_DATA_WIDTH)
  `AQ_STATIC_ASSERT(s_windows_fit, TRACE_MAX_WINDOWS < 2 ** TRACE_COUNT_WIDTH)
  `AQ_STATIC_ASSERT(s_reset_disarmed, TRACE_CTRL_RESET[TRACE_ARM_BIT] == 1'b0)
  `AQ_ASSERT(a_cfg_legal,
             ctrl_q.windows != '0 && 32'(ctrl_q.windows) <= TRACE_MAX_WINDOWS &&
             32'(ctrl_q.qubit) < NUM_QUBITS, clk_i, rst_ni)
  `AQ_ASSERT(a_no_write_while_busy, write && status_i.busy |-> wr_refuse_o, clk_i, rst_ni)
  `AQ_ASSERT(a_armed_settings_held,
             ctrl_q.arm |=> $stable({ctrl_q.two_bins, ctrl_q.qubit, ctrl_q.skip_mask,
                                     ctrl_q.windows}), clk_i, rst_ni)
  `AQ_ASSERT(a_one_window_read, host_req_o |-> !(|window_q[ReturnStages-1:1]), clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_port_known, {host_req_o, cfg_o}, clk_i, rst_ni)
  `AQ_ASSERT(a_answer_known, window_q[ReturnStages-1] |-> !$isunknown(host_error_i), clk_i,
             rst_ni)
  `AQ_COVER(c_refused_busy, write && status_i.busy, clk_i, rst_ni)
  `AQ_COVER(c_disarm, write && !refuse && disarm, clk_i, rst_ni)
  `AQ_COVER(c_window_refused, window_q[ReturnStages-1] && host_error_i, clk_i, rst_ni)

endmodule
