// Result timing of the signal path, one feedline from the converter port to the feedback network

module fv_signal_path
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 2
) (
    input logic                                         clk_i,
    input logic                                         adc_valid_i,
    input logic      [SAMPLES_PER_WORD-1:0]             overrange_i,
    input logic      [  ROTATION_WIDTH-1:0]             rotation_i,
    input logic      [      NUM_QUBITS-1:0]             win_req_i,
    input logic      [      NUM_QUBITS-1:0][       1:0] extra_length_i,
    input meas_tag_t [      NUM_QUBITS-1:0]             tag_i,
    input logic      [      NUM_QUBITS-1:0]             flush_i
);

  localparam int unsigned MaxLength = MIN_WINDOW + 3;
  localparam int unsigned ScheduleDepth = WINDOW_LEAD + MaxLength - 1 + RESULT_LATENCY;
  localparam int unsigned IndexWidth = $clog2(ScheduleDepth);

  // Unit boundaries, in cycles after the window's last word is on the port
  localparam int unsigned AdcOut = ADC_IF_DEPTH;
  localparam int unsigned DdcOut = AdcOut + DDC_DEPTH;
  localparam int unsigned IntegOut = DdcOut + INTEG_DEPTH;
  localparam int unsigned DiscOut = IntegOut + DISC_DEPTH;
  localparam int unsigned FeedbackOut = DiscOut + FEEDBACK_DEPTH;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // Converter words carry zero samples, and only their valid, overrange and rotation are free
  adc_word_t   [           0:0]                       adc_word;
  window_req_t [NUM_QUBITS-1:0]                       win_req_data;
  adc_sample_t [           0:0][SAMPLES_PER_WORD-1:0] aligned;
  window_tag_t [NUM_QUBITS-1:0]                       adc_tag;
  logic        [NUM_QUBITS-1:0]                       nco_start;
  logic        [NUM_QUBITS-1:0]                       window_busy;

  always_comb begin
    adc_word = '0;
    adc_word[0].overrange = overrange_i;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      win_req_data[q].trace = '0;
      win_req_data[q].length = window_len_t'(MIN_WINDOW) + window_len_t'(extra_length_i[q]);
      win_req_data[q].tag = tag_i[q];
    end
  end

  aq_adc_if #(
      .NUM_FEEDLINES      (1),
      .QUBITS_PER_FEEDLINE(NUM_QUBITS)
  ) u_adc_if (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .adc_word_i    (adc_word),
      .adc_valid_i   (adc_valid_i),
      .rotation_i    (rotation_i),
      .win_req_i     (win_req_i),
      .win_req_data_i(win_req_data),
      .flush_i       (flush_i),
      .aligned_o     (aligned),
      .tag_o         (adc_tag),
      .nco_start_o   (nco_start),
      .window_busy_o (window_busy)
  );

  ddc_sample_t [NUM_QUBITS-1:0] ddc_sample;
  window_tag_t [NUM_QUBITS-1:0] ddc_tag;

  aq_ddc_bank #(
      .NUM_FEEDLINES      (1),
      .QUBITS_PER_FEEDLINE(NUM_QUBITS)
  ) u_ddc_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .aligned_i  (aligned),
      .tag_i      (adc_tag),
      .nco_start_i(nco_start),
      .nco_freq_i ('0),
      .nco_phase_i('0),
      .flush_i    (flush_i),
      .sample_o   (ddc_sample),
      .tag_o      (ddc_tag)
  );

  logic          [NUM_QUBITS-1:0] integ_valid;
  integ_result_t [NUM_QUBITS-1:0] integ_result;
  kernel_word_t  [NUM_QUBITS-1:0] kernel_rdata;

  aq_integrator #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_integrator (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kernel_tag_i  (adc_tag),
      .sample_i      (ddc_sample),
      .tag_i         (ddc_tag),
      .shift_i       ('0),
      .flush_i       (flush_i),
      .host_req_i    ('0),
      .host_we_i     (1'b0),
      .host_addr_i   ('0),
      .host_wdata_i  ('0),
      .host_rdata_o  (kernel_rdata),
      .result_valid_o(integ_valid),
      .result_o      (integ_result)
  );

  logic    [NUM_QUBITS-1:0] disc_valid;
  result_t [NUM_QUBITS-1:0] disc_result;

  aq_discriminator #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_discriminator (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .result_valid_i(integ_valid),
      .result_i      (integ_result),
      .coef_a_i      ('0),
      .coef_b_i      ('0),
      .coef_c_i      ('0),
      .shift_i       ('0),
      .shelve_map_i  ('0),
      .flush_i       (flush_i),
      .result_valid_o(disc_valid),
      .result_o      (disc_result)
  );

  logic            [NUM_QUBITS-1:0] own_valid;
  result_t         [NUM_QUBITS-1:0] own_result;
  logic            [NUM_QUBITS-1:0] capture_rsp_valid;
  capture_rsp_t    [NUM_QUBITS-1:0] capture_rsp;
  logic            [NUM_QUBITS-1:0] entry_valid;
  feedback_entry_t [NUM_QUBITS-1:0] entry;

  aq_feedback #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_feedback (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .result_valid_i     (disc_valid),
      .result_i           (disc_result),
      .flush_i            (flush_i),
      .clear_i            ('0),
      .shot_i             ('0),
      .own_valid_o        (own_valid),
      .own_result_o       (own_result),
      .capture_valid_i    ('0),
      .capture_i          ('0),
      .capture_rsp_valid_o(capture_rsp_valid),
      .capture_rsp_o      (capture_rsp),
      .entry_valid_o      (entry_valid),
      .entry_o            (entry)
  );

  // Rotation is a setting and stays constant over the run
  logic [ROTATION_WIDTH-1:0] rotation_q;

  always_ff @(posedge clk_i) begin
    rotation_q <= rotation_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (rotation_i == rotation_q);
    end else begin
      assume (win_req_i == '0 && flush_i == '0);
    end
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_qubit
    typedef struct packed {
      logic valid;
      window_len_t length;
      meas_tag_t tag;
    } scheduled_t;

    // A window may be requested once the one before has had its last word on the port, which is
    // its length after the earlier request. A request in a flush cycle is dropped.
    logic       [                2:0] quiet_q;
    logic                             request;
    scheduled_t [ScheduleDepth-1:0]   schedule_q;
    logic       [   IndexWidth-1:0]   insert_at;

    assign request = win_req_i[q] && !flush_i[q];
    assign insert_at = IndexWidth'(WINDOW_LEAD) + IndexWidth'(win_req_data[q].length)
        + IndexWidth'(RESULT_LATENCY) - IndexWidth'(2);

    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i[q]) begin
        quiet_q <= '0;
      end else if (request) begin
        quiet_q <= 3'(win_req_data[q].length - 1'b1);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - 3'd1;
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume (!win_req_i[q] || quiet_q == '0);
      end
    end

    // Entry d is the window whose last word was on the port RESULT_LATENCY - d cycles ago
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i[q]) begin
        schedule_q <= '0;
      end else begin
        for (int d = 0; d < ScheduleDepth; d++) begin
          schedule_q[d] <= (d + 1 < ScheduleDepth) ? schedule_q[d+1] : '0;
        end
        if (request) begin
          schedule_q[insert_at].valid  <= 1'b1;
          schedule_q[insert_at].length <= win_req_data[q].length;
          schedule_q[insert_at].tag    <= tag_i[q];
        end
      end
    end

    scheduled_t at_adc;
    scheduled_t at_ddc;
    scheduled_t at_integ;
    scheduled_t at_disc;
    scheduled_t at_feedback;

    assign at_adc = schedule_q[RESULT_LATENCY-AdcOut];
    assign at_ddc = schedule_q[RESULT_LATENCY-DdcOut];
    assign at_integ = schedule_q[RESULT_LATENCY-IntegOut];
    assign at_disc = schedule_q[RESULT_LATENCY-DiscOut];
    assign at_feedback = schedule_q[RESULT_LATENCY-FeedbackOut];

`ifndef FV_NO_HELPERS
    // Window counters of adc_if stay inside the longest window, which makes the proof inductive
    always_comb begin
      if (rst_ni) begin
        if (u_adc_if.g_qubit[q].pend_valid_q) begin
          a_pending_length : assert (32'(u_adc_if.g_qubit[q].pend_last_q) < MaxLength);
        end
        if (u_adc_if.g_qubit[q].open_q) begin
          a_open_length : assert (32'(u_adc_if.g_qubit[q].last_index_q) < MaxLength);
          a_open_index : assert (u_adc_if.g_qubit[q].index_q <= u_adc_if.g_qubit[q].last_index_q);
        end
      end
    end
`endif

    // Each unit boundary sees the window's last tag or result exactly its depth after the last word,
    // and every result carries the length that its window was requested with
    always_comb begin
      if (rst_ni) begin
        a_adc_last : assert ((adc_tag[q].in_window && adc_tag[q].last) == at_adc.valid);
        if (at_adc.valid) begin
          a_adc_tag : assert (adc_tag[q].tag == at_adc.tag);
        end
        a_ddc_last : assert ((ddc_tag[q].in_window && ddc_tag[q].last) == at_ddc.valid);
        if (at_ddc.valid) begin
          a_ddc_tag : assert (ddc_tag[q].tag == at_ddc.tag);
        end
        a_integ_valid : assert (integ_valid[q] == at_integ.valid);
        if (at_integ.valid) begin
          a_integ_tag : assert (integ_result[q].tag == at_integ.tag);
          a_integ_length : assert (integ_result[q].length == at_integ.length);
        end
        a_disc_valid : assert (disc_valid[q] == at_disc.valid);
        if (at_disc.valid) begin
          a_disc_tag : assert (disc_result[q].tag == at_disc.tag);
          a_disc_length : assert (disc_result[q].length == at_disc.length);
        end
        // the flush removes a result in its arrival cycle too
        a_result_valid : assert (own_valid[q] == (at_feedback.valid && !flush_i[q]));
        if (own_valid[q]) begin
          a_result_tag : assert (own_result[q].tag == at_feedback.tag);
          a_result_length : assert (own_result[q].length == at_feedback.length);
        end
      end
    end
  end

  // Reach: back-to-back shortest windows, the longest window, a flush with a result in flight and
  // results of both qubits in one cycle
  always_comb begin
    if (rst_ni) begin
      c_back_to_back :
      cover (own_valid[0] && g_qubit[0].schedule_q[MIN_WINDOW].valid
             && g_qubit[0].schedule_q[MIN_WINDOW].tag != own_result[0].tag);
      c_longest :
      cover (adc_tag[0].in_window && adc_tag[0].last
             && adc_tag[0].index == kernel_addr_t'(MaxLength - 1));
      c_flush_in_flight : cover (flush_i[0] && g_qubit[0].at_disc.valid);
      c_both : cover (own_valid == '1);
    end
  end

endmodule
