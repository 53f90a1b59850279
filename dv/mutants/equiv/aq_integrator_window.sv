// Integrator channel fed by the window tags of one qubit, as the converter input and the
// down-converter make them
//
// The window control is copied from the converter input and the tag delay from the down-converter
// channel, with the same flush on every stage, as in the top level. The feedline's fault bit is a
// free input.

module aq_integrator_window
  import aq_pkg::*;
(
    input  logic                                 clk_i,
    // verilator lint_off SYNCASYNCNET // the channel's assertions read the reset in disable iff
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                 win_req_i,
    input  window_req_t                          win_req_data_i,
    input  logic                                 fault_i,
    input  ddc_sample_t                          sample_i,
    input  logic         [INTEG_SHIFT_WIDTH-1:0] shift_i,
    input  logic                                 flush_i,
    input  logic                                 host_req_i,
    input  logic                                 host_we_i,
    input  kernel_addr_t                         host_addr_i,
    input  kernel_word_t                         host_wdata_i,
    output kernel_word_t                         host_rdata_o,
    output logic                                 result_valid_o,
    output integ_result_t                        result_o
);

  localparam int unsigned DelayWidth = $clog2(WINDOW_LEAD);

  typedef logic [DelayWidth-1:0] delay_t;

  // Window control
  logic         pend_valid_q;
  delay_t       pend_delay_q;
  kernel_addr_t pend_last_q;
  meas_tag_t    pend_tag_q;
  logic         open_q;
  kernel_addr_t index_q;
  kernel_addr_t last_index_q;
  meas_tag_t    tag_q;
  window_tag_t  tag_out_q;
  logic         due;
  logic         last;
  window_tag_t  tag_now;

  assign due  = pend_valid_q && pend_delay_q == '0;
  assign last = index_q == last_index_q;

  always_comb begin
    tag_now = '0;
    if (open_q) begin
      tag_now.in_window = 1'b1;
      tag_now.first     = index_q == '0;
      tag_now.last      = last;
      tag_now.fault     = fault_i;
      tag_now.index     = index_q;
      tag_now.tag       = tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_delay_q <= '0;
      open_q       <= 1'b0;
      tag_out_q    <= '0;
    end else if (flush_i) begin
      pend_valid_q <= 1'b0;
      open_q       <= 1'b0;
      tag_out_q    <= '0;
    end else begin
      if (win_req_i) begin
        pend_valid_q <= 1'b1;
        pend_delay_q <= delay_t'(WINDOW_LEAD - 1);
      end else if (due) begin
        pend_valid_q <= 1'b0;
      end else if (pend_valid_q) begin
        pend_delay_q <= pend_delay_q - 1'b1;
      end
      open_q    <= due || (open_q && !last);
      tag_out_q <= tag_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_req_i) begin
      pend_last_q <= kernel_addr_t'(win_req_data_i.length - 1'b1);
      pend_tag_q  <= win_req_data_i.tag;
    end
    if (due) begin
      index_q      <= '0;
      last_index_q <= pend_last_q;
      tag_q        <= pend_tag_q;
    end else if (open_q) begin
      index_q <= index_q + 1'b1;
    end
  end

  // Tag delay
  window_tag_t [DDC_DEPTH-1:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (flush_i) begin
      delay_q <= '0;
    end else begin
      delay_q <= {delay_q[DDC_DEPTH-2:0], tag_out_q};
    end
  end

  aq_integrator_channel u_channel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kernel_tag_i  (tag_out_q),
      .sample_i      (sample_i),
      .tag_i         (delay_q[DDC_DEPTH-1]),
      .shift_i       (shift_i),
      .flush_i       (flush_i),
      .host_req_i    (host_req_i),
      .host_we_i     (host_we_i),
      .host_addr_i   (host_addr_i),
      .host_wdata_i  (host_wdata_i),
      .host_rdata_o  (host_rdata_o),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

endmodule
