// AXI4-Lite front end of the register block.
//
// We take one write and one read at a time, and the two proceed independently. A write waits until
// both its address and its data are held, is decoded in the next cycle and executed in the one
// after, where every register block sees it on a single-cycle bus and may refuse it. An
// instruction commit defers its response until the lane has answered. A read is
// decoded in its issue cycle, sampled by the blocks one cycle later and comes back through the
// register stages that cover the RAM read latency, so RVALID rises six cycles after the address
// handshake.

`include "aq_assert.svh"

module aq_regs_axi
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // AXI4-Lite slave
    input  logic                               s_axil_awvalid_i,
    output logic                               s_axil_awready_o,
    input  reg_addr_t                          s_axil_awaddr_i,
    input  logic                               s_axil_wvalid_i,
    output logic                               s_axil_wready_o,
    input  reg_data_t                          s_axil_wdata_i,
    input  logic        [REG_DATA_WIDTH/8-1:0] s_axil_wstrb_i,
    output logic                               s_axil_bvalid_o,
    input  logic                               s_axil_bready_i,
    output logic        [                 1:0] s_axil_bresp_o,
    input  logic                               s_axil_arvalid_i,
    output logic                               s_axil_arready_o,
    input  reg_addr_t                          s_axil_araddr_i,
    output logic                               s_axil_rvalid_o,
    input  logic                               s_axil_rready_i,
    output reg_data_t                          s_axil_rdata_o,
    output logic        [                 1:0] s_axil_rresp_o,
    // write decode and execution
    output logic                               wr_decode_o,
    output reg_access_t                        wr_decode_access_o,
    output logic                               wr_valid_o,
    output reg_access_t                        wr_access_o,
    output reg_data_t                          wr_data_o,
    input  logic                               wr_refuse_i,
    input  logic                               wr_defer_i,
    input  logic                               wr_late_valid_i,
    input  logic                               wr_late_refuse_i,
    // read stages
    output logic                               rd_issue_o,
    output reg_access_t                        rd_issue_access_o,
    output logic                               rd_sample_o,
    output reg_access_t                        rd_sample_access_o,
    output logic                               rd_select_o,
    output reg_access_t                        rd_select_access_o,
    output region_e                            rd_final_region_o,
    input  reg_data_t                          rd_data_i,
    input  logic                               rd_refuse_i
);

  // Write address and data capture
  logic aw_ready_q;
  logic aw_hold_q;
  logic aw_hold_d;
  reg_addr_t aw_addr_q;
  logic w_ready_q;
  logic w_hold_q;
  logic w_hold_d;
  reg_data_t w_data_q;
  logic [REG_DATA_WIDTH/8-1:0] w_strb_q;
  logic aw_take;
  logic w_take;
  logic b_done;

  logic b_valid_q;
  logic b_wait_q;
  logic [1:0] b_resp_q;

  assign aw_take = s_axil_awvalid_i && aw_ready_q;
  assign w_take = s_axil_wvalid_i && w_ready_q;
  assign b_done = b_valid_q && s_axil_bready_i;

  assign aw_hold_d = (aw_hold_q || aw_take) && !b_done;
  assign w_hold_d = (w_hold_q || w_take) && !b_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      aw_hold_q  <= 1'b0;
      w_ready_q  <= 1'b0;
      w_hold_q   <= 1'b0;
    end else begin
      aw_ready_q <= !aw_hold_d;
      aw_hold_q  <= aw_hold_d;
      w_ready_q  <= !w_hold_d;
      w_hold_q   <= w_hold_d;
    end
  end

  // The payload registers load whenever nothing is held, which is when ready is high, so the valid
  // input never fans out to their enables. The load in the handshake cycle is the last one before
  // ready falls. The enables use the hold flags because the ready registers drive the ports and
  // must keep a light load.
  always_ff @(posedge clk_i) begin
    if (!aw_hold_q) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (!w_hold_q) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // Write decode and execute
  logic wr_started_q;
  logic wr_exec_q;
  logic wr_holds_ports_q;
  reg_decode_t wr_decode_q;
  reg_data_t wr_data_q;
  reg_decode_t wr_decoded;
  logic wr_start;
  logic rd_stall;
  logic read_in_window;
  logic rd_issue;
  reg_decode_t rd_issue_decode;
  reg_addr_t ar_addr_q;

  assign wr_start = aw_hold_q && w_hold_q && !wr_started_q;

  always_comb begin
    wr_decoded = decode(aw_addr_q, NUM_QUBITS);
    if (wr_decoded.resp == RESP_OKAY && w_strb_q != '1) begin
      wr_decoded.access.region = REGION_NONE;
      wr_decoded.resp = RESP_SLVERR;
    end
  end

  // Both paths share the RAM ports, so a read in the window space waits one cycle while a window
  // write executes. The read yields rather than the write because the write's execute strobe
  // reaches every register, and it comes straight from a flop this way. The read side looks only
  // at the address space bits.
  //
  // An FF_CTRL write holds back window reads as well. A table that it enables starts reading its
  // RAM for lookups when an entry read checked in the same cycle would reach that RAM, so the read
  // waits and is checked against the new enable instead.
  function automatic logic holds_ports(region_e region, reg_offset_t offset);
    return is_window(region) || ((region == REGION_FF) && (offset == FF_CTRL));
  endfunction

  assign read_in_window = ar_addr_q[17:16] inside {INSTR_BASE[17:16], KERNEL_BASE[17:16],
                                                   FF_ENTRY_BASE[17:16]};
  assign rd_stall = wr_exec_q && wr_holds_ports_q && read_in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_started_q <= 1'b0;
      wr_exec_q <= 1'b0;
      wr_holds_ports_q <= 1'b0;
      wr_decode_q <= '{access : '{region: REGION_NONE, index: '0, offset: '0}, resp: RESP_OKAY};
      b_valid_q <= 1'b0;
      b_wait_q <= 1'b0;
      b_resp_q <= RESP_OKAY;
    end else begin
      if (wr_start) begin
        wr_started_q <= 1'b1;
        wr_exec_q <= 1'b1;
        wr_holds_ports_q <= holds_ports(wr_decoded.access.region, wr_decoded.access.offset);
        wr_decode_q <= wr_decoded;
      end else if (b_done) begin
        wr_started_q <= 1'b0;
      end

      if (wr_exec_q) begin
        wr_exec_q <= 1'b0;
        if (wr_decode_q.resp != RESP_OKAY) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= wr_decode_q.resp;
        end else if (wr_refuse_i) begin
          b_valid_q <= 1'b1;
          b_resp_q  <= RESP_SLVERR;
        end else if (wr_defer_i) begin
          b_wait_q <= 1'b1;
        end else begin
          b_valid_q <= 1'b1;
          b_resp_q  <= RESP_OKAY;
        end
      end else if (b_wait_q && wr_late_valid_i) begin
        b_wait_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_late_refuse_i ? RESP_SLVERR : RESP_OKAY;
      end else if (b_done) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // The data is restaged for the execute bus, whose wide fanout is copied in synthesis. Those
  // copies then hang off this register instead of the input port.
  always_ff @(posedge clk_i) begin
    if (wr_start) begin
      wr_data_q <= w_data_q;
    end
  end

  assign wr_decode_o = wr_start;
  assign wr_decode_access_o = wr_decoded.access;
  assign wr_valid_o = wr_exec_q;
  assign wr_access_o = wr_decode_q.access;
  assign wr_data_o = wr_data_q;

  assign s_axil_awready_o = aw_ready_q;
  assign s_axil_wready_o = w_ready_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  // Read address capture
  logic ar_ready_q;
  logic ar_hold_q;
  logic ar_hold_d;
  logic ar_take;
  logic r_done;
  logic r_valid_q;
  reg_data_t r_data_q;
  logic [1:0] r_resp_q;

  assign ar_take = s_axil_arvalid_i && ar_ready_q;
  assign r_done = r_valid_q && s_axil_rready_i;
  assign ar_hold_d = (ar_hold_q || ar_take) && !r_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
      ar_hold_q  <= 1'b0;
    end else begin
      ar_ready_q <= !ar_hold_d;
      ar_hold_q  <= ar_hold_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ar_hold_q) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  // Read pipeline. The select stage is followed by enough stages to cover the RAM read latency,
  // and every read takes the same path whether it reaches a RAM or not.
  localparam int unsigned ReturnStages = RAM_READ_LATENCY + 1;

  logic rd_issued_q;
  logic rd_sample_q;
  logic [ReturnStages-1:0] rd_return_q;
  logic rd_select;
  logic rd_final;
  reg_decode_t rd_sample_decode_q;
  reg_decode_t rd_select_decode_q;

  assign rd_issue = ar_hold_q && !rd_issued_q && !rd_stall;
  assign rd_issue_decode = decode(ar_addr_q, NUM_QUBITS);
  assign rd_select = rd_return_q[0];
  assign rd_final = rd_return_q[ReturnStages-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issued_q <= 1'b0;
      rd_sample_q <= 1'b0;
      rd_return_q <= '0;
    end else begin
      if (rd_issue) begin
        rd_issued_q <= 1'b1;
      end else if (r_done) begin
        rd_issued_q <= 1'b0;
      end
      rd_sample_q <= rd_issue;
      rd_return_q <= {rd_return_q[ReturnStages-2:0], rd_sample_q};
    end
  end

  // One read at a time, so the decode of the select stage holds until the response
  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_sample_decode_q <= rd_issue_decode;
    end
    if (rd_sample_q) begin
      rd_select_decode_q <= rd_sample_decode_q;
    end
  end

  // Read response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (rd_final) begin
        r_valid_q <= 1'b1;
        if (rd_select_decode_q.resp != RESP_OKAY) begin
          r_data_q <= '0;
          r_resp_q <= rd_select_decode_q.resp;
        end else if (rd_refuse_i) begin
          r_data_q <= '0;
          r_resp_q <= RESP_SLVERR;
        end else begin
          r_data_q <= rd_data_i;
          r_resp_q <= RESP_OKAY;
        end
      end else if (r_done) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign rd_issue_o = rd_issue;
  assign rd_issue_access_o = rd_issue_decode.access;
  assign rd_sample_o = rd_sample_q;
  assign rd_sample_access_o = rd_sample_decode_q.access;
  assign rd_select_o = rd_select;
  assign rd_select_access_o = rd_select_decode_q.access;
  assign rd_final_region_o = rd_select_decode_q.access.region;

  assign s_axil_arready_o = ar_ready_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  // Master side of the handshakes
  `AQ_ASSERT_HANDSHAKE(a_aw_master, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i, clk_i,
                       rst_ni)
  `AQ_ASSERT_HANDSHAKE(a_w_master, s_axil_wvalid_i, s_axil_wready_o, {
                       s_axil_wdata_i, s_axil_wstrb_i}, clk_i, rst_ni)
  `AQ_ASSERT_HANDSHAKE(a_ar_master, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i, clk_i,
                       rst_ni)

  // Slave side of the handshakes
  `AQ_ASSERT_HANDSHAKE(a_b_slave, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `AQ_ASSERT_HANDSHAKE(a_r_slave, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o
                       }, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_ready_known, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                                   s_axil_bvalid_o, s_axil_rvalid_o}, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_b_resp_known, s_axil_bvalid_o ? s_axil_bresp_o : 2'b00, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_r_known, s_axil_rvalid_o ? {s_axil_rdata_o, s_axil_rresp_o} : '0, clk_i,
                   rst_ni)

  // One transfer in flight per direction
  `AQ_ASSERT(a_aw_one, s_axil_awready_o |-> !aw_hold_q, clk_i, rst_ni)
  `AQ_ASSERT(a_w_one, s_axil_wready_o |-> !w_hold_q, clk_i, rst_ni)
  `AQ_ASSERT(a_ar_one, s_axil_arready_o |-> !ar_hold_q && !s_axil_rvalid_o, clk_i, rst_ni)
  `AQ_ASSERT(a_b_after_both, s_axil_bvalid_o |-> aw_hold_q && w_hold_q && !wr_exec_q, clk_i, rst_ni)
  `AQ_ASSERT(a_b_wait_alone, b_wait_q |-> !s_axil_bvalid_o && !wr_exec_q, clk_i, rst_ni)
  `AQ_ASSERT(a_late_answer_awaited, wr_late_valid_i |-> b_wait_q, clk_i, rst_ni)
  `AQ_ASSERT(a_defer_clean, wr_exec_q && wr_defer_i |-> !wr_refuse_i, clk_i, rst_ni)
  `AQ_ASSERT(a_r_after_ar, s_axil_rvalid_o |-> ar_hold_q, clk_i, rst_ni)
  `AQ_ASSERT(a_r_latency, rd_issue |-> ##(ReturnStages+2) s_axil_rvalid_o, clk_i, rst_ni)
  `AQ_STATIC_ASSERT(s_return_stages, ReturnStages >= 2)
  `AQ_ASSERT(a_stall_short, ar_hold_q && !rd_issued_q && rd_stall |=> rd_issue, clk_i, rst_ni)
  `AQ_ASSERT(a_execute_once, wr_exec_q |=> !wr_exec_q, clk_i, rst_ni)

  `AQ_COVER(c_read_write_together, rd_sample_q && wr_exec_q, clk_i, rst_ni)
  `AQ_COVER(c_window_stall, ar_hold_q && !rd_issued_q && rd_stall, clk_i, rst_ni)

endmodule
