// Autun-QCU top level
//
// Samples from the two feedlines pass through alignment and window gating, the per-qubit
// down-converters, integrators and discriminators, and reach the feedback network at a fixed
// latency. Each qubit's lane and reset engine act on those results and drive its pulses, and every
// record goes through the result stream to the host ring. A group halt is fed back as a flush to
// every stage of its qubits, so nothing of the group is left in flight. The centroid tracker
// follows each qubit's results and hands the discriminator the boundaries it uses.

module aq_qcu
  import aq_pkg::*;
#(
    parameter int unsigned NUM_FEEDLINES = 2,
    parameter int unsigned QUBITS_PER_FEEDLINE = 8,
    localparam int unsigned NumQubits = NUM_FEEDLINES * QUBITS_PER_FEEDLINE
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    // AXI4-Lite slave, registers
    input  logic                                                        s_axil_awvalid_i,
    output logic                                                        s_axil_awready_o,
    input  logic [  REG_ADDR_WIDTH-1:0]                                 s_axil_awaddr_i,
    input  logic [                 2:0]                                 s_axil_awprot_i,
    input  logic                                                        s_axil_wvalid_i,
    output logic                                                        s_axil_wready_o,
    input  logic [  REG_DATA_WIDTH-1:0]                                 s_axil_wdata_i,
    input  logic [REG_DATA_WIDTH/8-1:0]                                 s_axil_wstrb_i,
    output logic                                                        s_axil_bvalid_o,
    input  logic                                                        s_axil_bready_i,
    output logic [                 1:0]                                 s_axil_bresp_o,
    input  logic                                                        s_axil_arvalid_i,
    output logic                                                        s_axil_arready_o,
    input  logic [  REG_ADDR_WIDTH-1:0]                                 s_axil_araddr_i,
    input  logic [                 2:0]                                 s_axil_arprot_i,
    output logic                                                        s_axil_rvalid_o,
    input  logic                                                        s_axil_rready_i,
    output logic [  REG_DATA_WIDTH-1:0]                                 s_axil_rdata_o,
    output logic [                 1:0]                                 s_axil_rresp_o,
    // converter sample buses, sample 0 first in time
    input  logic [   NUM_FEEDLINES-1:0][SAMPLES_PER_WORD*ADC_WIDTH-1:0] adc_data_i,
    input  logic [   NUM_FEEDLINES-1:0]                                 adc_valid_i,
    input  logic [   NUM_FEEDLINES-1:0][          SAMPLES_PER_WORD-1:0] adc_overrange_i,
    // external shot trigger, synchronous to clk_i
    input  logic                                                        trig_i,
    // drive channels
    output logic [       NumQubits-1:0]                                 drive_valid_o,
    output logic [       NumQubits-1:0][            PULSE_ID_WIDTH-1:0] drive_pulse_o,
    output logic [       NumQubits-1:0]                                 drive_phase_reset_o,
    input  logic [       NumQubits-1:0]                                 drive_ready_i,
    // readout trigger channels
    output logic [       NumQubits-1:0]                                 readout_valid_o,
    output logic [       NumQubits-1:0][            PULSE_ID_WIDTH-1:0] readout_pulse_o,
    input  logic [       NumQubits-1:0]                                 readout_ready_i,
    // decoder stream, AXI4-Stream master
    output logic                                                        dec_tvalid_o,
    input  logic                                                        dec_tready_i,
    output logic [DECODER_DATA_WIDTH-1:0]                               dec_tdata_o,
    // AXI4 write master, host ring
    output logic                                                        m_axi_awvalid_o,
    input  logic                                                        m_axi_awready_i,
    output logic [    AXI_ID_WIDTH-1:0]                                 m_axi_awid_o,
    output logic [  AXI_ADDR_WIDTH-1:0]                                 m_axi_awaddr_o,
    output logic [                 7:0]                                 m_axi_awlen_o,
    output logic [                 2:0]                                 m_axi_awsize_o,
    output logic [                 1:0]                                 m_axi_awburst_o,
    output logic [                 3:0]                                 m_axi_awcache_o,
    output logic [                 2:0]                                 m_axi_awprot_o,
    output logic                                                        m_axi_wvalid_o,
    input  logic                                                        m_axi_wready_i,
    output logic [  AXI_DATA_WIDTH-1:0]                                 m_axi_wdata_o,
    output logic [AXI_DATA_WIDTH/8-1:0]                                 m_axi_wstrb_o,
    output logic                                                        m_axi_wlast_o,
    input  logic                                                        m_axi_bvalid_i,
    output logic                                                        m_axi_bready_o,
    input  logic [    AXI_ID_WIDTH-1:0]                                 m_axi_bid_i,
    input  logic [                 1:0]                                 m_axi_bresp_i,
    // level interrupt
    output logic                                                        irq_o
);

  `include "aq_assert.svh"

  // Synchronized reset
  logic rst_n;

  aq_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register block outputs
  qubit_cfg_t [NumQubits-1:0] qubit_cfg;
  logic [NumQubits-1:0] reload;
  logic [NUM_FEEDLINES-1:0][ROTATION_WIDTH-1:0] rotation;
  timebase_cfg_t timebase_cfg;
  timebase_cmd_t timebase_cmd;
  stream_cfg_t stream_cfg;
  logic [NumQubits-1:0] run_cmd;
  logic [NumQubits-1:0] stop_cmd;
  logic [NumQubits-1:0] restart_cmd;
  logic [NumQubits-1:0][23:0] watchdog;
  logic [NumQubits-1:0] instr_req;
  logic instr_we;
  pc_t instr_addr;
  logic [INSTR_WIDTH-1:0] instr_wdata;
  logic [NumQubits-1:0][INSTR_WIDTH-1:0] instr_rdata;
  logic [NumQubits-1:0] instr_error;
  logic [NumQubits-1:0] kernel_req;
  logic kernel_we;
  kernel_addr_t kernel_addr;
  kernel_word_t kernel_wdata;
  kernel_word_t [NumQubits-1:0] kernel_rdata;
  ff_table_cfg_t [FF_TABLES-1:0] ff_cfg;
  logic [FF_TABLES-1:0] ff_req;
  logic ff_we;
  ff_syndrome_t ff_addr;
  ff_entry_t ff_wdata;
  ff_entry_t [FF_TABLES-1:0] ff_rdata;
  logic [FF_TABLES-1:0] ff_open;

  // Timebase
  time_t now;
  logic shot_strobe;
  shot_t shot_number;
  logic timebase_running;
  logic timebase_done;

  // Signal path
  adc_word_t [NUM_FEEDLINES-1:0] adc_word;
  adc_sample_t [NUM_FEEDLINES-1:0][SAMPLES_PER_WORD-1:0] aligned;
  window_tag_t [NumQubits-1:0] adc_tag;
  logic [NumQubits-1:0] nco_start;
  logic [NumQubits-1:0] window_busy;
  ddc_sample_t [NumQubits-1:0] ddc_sample;
  window_tag_t [NumQubits-1:0] ddc_tag;
  logic [NumQubits-1:0] integ_valid;
  integ_result_t [NumQubits-1:0] integ_result;
  logic [NumQubits-1:0] disc_valid;
  result_t [NumQubits-1:0] disc_result;

  // Per-qubit configuration slices
  logic [NumQubits-1:0][PHASE_WIDTH-1:0] nco_freq;
  logic [NumQubits-1:0][PHASE_WIDTH-1:0] nco_phase;
  logic [NumQubits-1:0][INTEG_SHIFT_WIDTH-1:0] integ_shift;
  coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] disc_a;
  coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] disc_b;
  coef_t [NumQubits-1:0][NUM_BOUNDARIES-1:0] disc_c;
  logic [NumQubits-1:0][THRESHOLD_SHIFT_WIDTH-1:0] disc_shift;
  group_id_t [NumQubits-1:0] group;
  logic [NumQubits-1:0][DEPLETION_DELAY_WIDTH-1:0] depletion_delay;
  pulse_id_t [NumQubits-1:0] depletion_pulse;
  qstate_e [NumQubits-1:0][2**$bits(qstate_e)-1:0] shelve_map;

  // Feedback network
  logic [NumQubits-1:0] own_valid;
  result_t [NumQubits-1:0] own_result;
  logic [NumQubits-1:0] capture_valid;
  capture_req_t [NumQubits-1:0] capture;
  logic [NumQubits-1:0] capture_rsp_valid;
  capture_rsp_t [NumQubits-1:0] capture_rsp;
  logic [NumQubits-1:0] entry_valid;
  feedback_entry_t [NumQubits-1:0] entry;
  logic [NumQubits-1:0] entry_clear;

  // Feedforward
  logic [NumQubits-1:0] ff_valid;
  ff_req_t [NumQubits-1:0] ff_lookup;
  logic [FF_TABLES-1:0][MAX_QUBITS-1:0] ff_mask;
  pulse_id_t [NumQubits-1:0] identity_pulse;
  pulse_id_t [NumQubits-1:0][FF_PULSES-1:0] ff_pulse;
  logic [NumQubits-1:0] ff_trig_valid;
  drive_req_t [NumQubits-1:0] ff_trig;
  logic [NumQubits-1:0] ff_timeout;
  logic [NumQubits-1:0] ff_adc;
  logic [NumQubits-1:0] ff_busy;

  // Lanes and engines
  logic [NumQubits-1:0] meas_valid;
  meas_req_t [NumQubits-1:0] meas;
  logic [NumQubits-1:0] meas_ready;
  logic [NumQubits-1:0] engine_busy;
  logic [NumQubits-1:0] shot_start;
  shot_t [NumQubits-1:0] lane_shot;
  logic [NumQubits-1:0] shot_end;
  cause_t [NumQubits-1:0] lane_cause;
  cause_t [NumQubits-1:0] shot_cause;
  logic [NumQubits-1:0] play_valid;
  drive_req_t [NumQubits-1:0] play;
  logic [NumQubits-1:0] win_req;
  window_req_t [NumQubits-1:0] win_req_data;
  logic [NumQubits-1:0] win_deplete;
  logic [NumQubits-1:0] trig_valid;
  drive_req_t [NumQubits-1:0] trig;
  logic [NumQubits-1:0] trig_cancel;
  logic [NumQubits-1:0] drive_fault;
  logic [NumQubits-1:0] drive_played;
  logic [NumQubits-1:0] drive_busy;
  logic [NumQubits-1:0] channel_busy;
  logic [NumQubits-1:0] readout_fault;
  logic [NumQubits-1:0] readout_busy;
  logic [NumQubits-1:0] lane_arrive;
  logic [NumQubits-1:0] engine_arrive;
  cause_t [NumQubits-1:0] engine_causes;
  decoder_pending_t [NumQubits-1:0] dec_lane;
  decoder_pending_t [NumQubits-1:0] dec_herald;
  logic [NumQubits-1:0] halt_req;
  halt_cause_e [NumQubits-1:0] halt_req_cause;
  pc_t [NumQubits-1:0] halt_req_pc;
  logic [NumQubits-1:0] lane_running;
  logic [NumQubits-1:0] strobe_held;
  logic [NumQubits-1:0] strobe_lose;
  logic [NumQubits-1:0] lane_halted;
  logic [NumQubits-1:0] lane_idle;
  pc_t [NumQubits-1:0] lane_pc;
  logic [NumQubits-1:0] record_valid;
  record_desc_t [NumQubits-1:0] record;
  counter_event_t [NumQubits-1:0] counter_event;
  cause_t [NumQubits-1:0] cause_event;

  // Group control
  logic [NumQubits-1:0] member_run;
  logic [NumQubits-1:0] member_stop;
  logic [NumQubits-1:0] member_restart;
  logic [NumQubits-1:0] member_release;
  logic [NumQubits-1:0] member_halt;
  logic [NumQubits-1:0] group_halted;
  halt_cause_e [NumQubits-1:0] group_halt_cause;
  qubit_id_t [NumQubits-1:0] group_halt_lane;
  pc_t [NumQubits-1:0] group_halt_pc;

  // Centroid tracking
  boundary_set_t [NumQubits-1:0] track_coef;
  track_epoch_t [NumQubits-1:0] track_epoch;
  logic [NumQubits-1:0] track_alarm;
  logic [NumQubits-1:0] track_alarm_event;
  track_status_t [NumQubits-1:0] track_status;
  logic track_snap_request;
  qubit_id_t track_snap_request_qubit;
  track_snap_t track_snap;
  record_desc_t [NumQubits-1:0] stream_record;

  // Result stream
  logic drop;
  qubit_id_t drop_qubit;
  logic [31:0] stream_head;
  logic stream_error;
  logic stream_tail_error;
  logic stream_busy;

  // Decoder port
  decoder_cfg_t decoder_cfg;
  logic dec_seq_load;
  logic [DECODER_SEQ_WIDTH-1:0] dec_seq_value;
  logic [DECODER_SEQ_WIDTH-1:0] dec_seq;
  logic [$clog2(NumQubits+1)-1:0] dec_drop_count;
  logic [1:0] dec_status;

  // Trace averaging
  trace_cfg_t trace_cfg;
  trace_status_t trace_status;
  logic trace_req;
  logic [TRACE_ADDR_WIDTH-1:0] trace_addr;
  logic [TRACE_SUM_WIDTH-1:0] trace_rdata;
  logic trace_error;

  // Latency budget
  `AQ_STATIC_ASSERT(g_latency_budget, latency_budget_ok())
  `AQ_STATIC_ASSERT(g_feedlines, NUM_FEEDLINES >= 1 && NUM_FEEDLINES <= MAX_FEEDLINES)
  `AQ_STATIC_ASSERT(g_qubits,
                    QUBITS_PER_FEEDLINE >= 1 && QUBITS_PER_FEEDLINE <= MAX_QUBITS_PER_FEEDLINE)

  // Registers
  aq_regs #(
      .NUM_FEEDLINES      (NUM_FEEDLINES),
      .QUBITS_PER_FEEDLINE(QUBITS_PER_FEEDLINE)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .irq_o             (irq_o),
      .qubit_cfg_o       (qubit_cfg),
      .reload_o          (reload),
      .rotation_o        (rotation),
      .timebase_cfg_o    (timebase_cfg),
      .timebase_cmd_o    (timebase_cmd),
      .stream_cfg_o      (stream_cfg),
      .decoder_cfg_o     (decoder_cfg),
      .dec_seq_value_o   (dec_seq_value),
      .dec_seq_load_o    (dec_seq_load),
      .dec_seq_i         (dec_seq),
      .dec_drop_count_i  (8'(dec_drop_count)),
      .dec_status_i      (dec_status),
      .run_cmd_o         (run_cmd),
      .stop_cmd_o        (stop_cmd),
      .restart_cmd_o     (restart_cmd),
      .watchdog_o        (watchdog),
      .qubit_idle_i      (lane_idle),
      .shot_start_i      (shot_start),
      .shot_i            (lane_shot),
      .instr_req_o       (instr_req),
      .instr_we_o        (instr_we),
      .instr_addr_o      (instr_addr),
      .instr_wdata_o     (instr_wdata),
      .instr_rdata_i     (instr_rdata),
      .instr_error_i     (instr_error),
      .kernel_req_o      (kernel_req),
      .kernel_we_o       (kernel_we),
      .kernel_addr_o     (kernel_addr),
      .kernel_wdata_o    (kernel_wdata),
      .kernel_rdata_i    (kernel_rdata),
      .ff_cfg_o          (ff_cfg),
      .ff_req_o          (ff_req),
      .ff_we_o           (ff_we),
      .ff_addr_o         (ff_addr),
      .ff_wdata_o        (ff_wdata),
      .ff_rdata_i        (ff_rdata),
      .ff_open_i         (ff_open),
      .counter_event_i   (counter_event),
      .cause_event_i     (cause_event),
      .drop_i            (drop),
      .drop_qubit_i      (drop_qubit),
      .stream_head_i     (stream_head),
      .stream_error_i    (stream_error),
      .stream_busy_i     (stream_busy),
      .tail_error_i      (stream_tail_error),
      .group_halted_i    (group_halted),
      .group_halt_cause_i(group_halt_cause),
      .group_halt_lane_i (group_halt_lane),
      .group_halt_pc_i   (group_halt_pc),
      .lane_running_i    (lane_running),
      .lane_halted_i     (lane_halted),
      .lane_pc_i         (lane_pc),
      .now_i             (now),
      .shot_number_i     (shot_number),
      .timebase_running_i(timebase_running),
      .timebase_done_i   (timebase_done),
      .trace_cfg_o       (trace_cfg),
      .trace_status_i    (trace_status),
      .trace_req_o       (trace_req),
      .trace_addr_o      (trace_addr),
      .trace_rdata_i     (trace_rdata),
      .trace_error_i     (trace_error),
      .track_alarm_i     (track_alarm_event),
      .track_status_i    (track_status),
      .track_snap_o      (track_snap_request),
      .track_snap_qubit_o(track_snap_request_qubit),
      .track_snap_i      (track_snap)
  );

  for (genvar q = 0; q < NumQubits; q++) begin : g_cfg
    assign nco_freq[q] = qubit_cfg[q].nco_freq;
    assign nco_phase[q] = qubit_cfg[q].nco_phase;
    assign integ_shift[q] = qubit_cfg[q].integ_shift;
    assign disc_a[q] = track_coef[q].a;
    assign disc_b[q] = track_coef[q].b;
    assign disc_c[q] = track_coef[q].c;
    assign disc_shift[q] = qubit_cfg[q].disc_shift;
    assign group[q] = qubit_cfg[q].group;
    assign identity_pulse[q] = qubit_cfg[q].identity_pulse;
    assign ff_pulse[q] = qubit_cfg[q].ff_pulse;
    assign depletion_delay[q] = qubit_cfg[q].depletion_delay;
    assign depletion_pulse[q] = qubit_cfg[q].depletion_pulse;
    assign shelve_map[q] = qubit_cfg[q].shelve_map;
  end

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_ff_mask
    assign ff_mask[t] = ff_cfg[t].mask;
  end

  // Timebase
  aq_timebase u_timebase (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (timebase_cfg),
      .cmd_i        (timebase_cmd),
      .trig_i       (trig_i),
      .now_o        (now),
      .shot_strobe_o(shot_strobe),
      .shot_number_o(shot_number),
      .running_o    (timebase_running),
      .done_o       (timebase_done)
  );

  // Converter words
  for (genvar f = 0; f < NUM_FEEDLINES; f++) begin : g_adc_word
    for (genvar k = 0; k < SAMPLES_PER_WORD; k++) begin : g_sample
      assign adc_word[f].samples[k] = adc_data_i[f][k*ADC_WIDTH+:ADC_WIDTH];
    end
    assign adc_word[f].overrange = adc_overrange_i[f];
  end

  // Signal path
  aq_adc_if #(
      .NUM_FEEDLINES      (NUM_FEEDLINES),
      .QUBITS_PER_FEEDLINE(QUBITS_PER_FEEDLINE)
  ) u_adc_if (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .adc_word_i    (adc_word),
      .adc_valid_i   (adc_valid_i),
      .rotation_i    (rotation),
      .win_req_i     (win_req),
      .win_req_data_i(win_req_data),
      .flush_i       (member_halt),
      .aligned_o     (aligned),
      .tag_o         (adc_tag),
      .nco_start_o   (nco_start),
      .window_busy_o (window_busy)
  );

  aq_ddc_bank #(
      .NUM_FEEDLINES      (NUM_FEEDLINES),
      .QUBITS_PER_FEEDLINE(QUBITS_PER_FEEDLINE)
  ) u_ddc_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .aligned_i  (aligned),
      .tag_i      (adc_tag),
      .nco_start_i(nco_start),
      .nco_freq_i (nco_freq),
      .nco_phase_i(nco_phase),
      .flush_i    (member_halt),
      .sample_o   (ddc_sample),
      .tag_o      (ddc_tag)
  );

  aq_integrator #(
      .NUM_QUBITS(NumQubits)
  ) u_integrator (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .kernel_tag_i  (adc_tag),
      .sample_i      (ddc_sample),
      .tag_i         (ddc_tag),
      .shift_i       (integ_shift),
      .flush_i       (member_halt),
      .host_req_i    (kernel_req),
      .host_we_i     (kernel_we),
      .host_addr_i   (kernel_addr),
      .host_wdata_i  (kernel_wdata),
      .host_rdata_o  (kernel_rdata),
      .result_valid_o(integ_valid),
      .result_o      (integ_result)
  );

  aq_discriminator #(
      .NUM_QUBITS(NumQubits)
  ) u_discriminator (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .result_valid_i(integ_valid),
      .result_i      (integ_result),
      .coef_a_i      (disc_a),
      .coef_b_i      (disc_b),
      .coef_c_i      (disc_c),
      .shift_i       (disc_shift),
      .shelve_map_i  (shelve_map),
      .flush_i       (member_halt),
      .result_valid_o(disc_valid),
      .result_o      (disc_result)
  );

`ifdef AQ_ASSERTIONS_ON
  // The discriminator decides a shelved window through its own copy of the qubit's shelve map, so
  // the active map must not change between a shelved window's request and its decision. We count
  // shelved requests against shelved decisions, and a flush drops every window in flight.
  for (genvar q = 0; q < NumQubits; q++) begin : g_shelve_map_check
    logic [7:0] in_flight_q;
    logic requested;
    logic decided;

    assign requested = win_req[q] && win_req_data[q].tag.shelved;
    assign decided = disc_valid[q] && disc_result[q].tag.shelved && in_flight_q != '0;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        in_flight_q <= '0;
      end else if (member_halt[q]) begin
        in_flight_q <= '0;
      end else begin
        in_flight_q <= in_flight_q + 8'(requested) - 8'(decided);
      end
    end

    `AQ_ASSERT(a_shelve_map_in_flight, in_flight_q != '0 |-> $stable(shelve_map[q]), clk_i, rst_n)
  end
`endif

  // Feedback network
  aq_feedback #(
      .NUM_QUBITS(NumQubits)
  ) u_feedback (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .result_valid_i     (disc_valid),
      .result_i           (disc_result),
      .flush_i            (member_halt),
      .clear_i            (entry_clear),
      .shot_i             (lane_shot),
      .own_valid_o        (own_valid),
      .own_result_o       (own_result),
      .capture_valid_i    (capture_valid),
      .capture_i          (capture),
      .capture_rsp_valid_o(capture_rsp_valid),
      .capture_rsp_o      (capture_rsp),
      .entry_valid_o      (entry_valid),
      .entry_o            (entry)
  );

  // Centroid tracking. The tracker takes each qubit's own results where the reset engine takes
  // them, and moves the centroids by their physical class. The snapshot request is registered once
  // on its way from the register block.
  logic track_snap_q;
  qubit_id_t track_snap_qubit_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      track_snap_q <= 1'b0;
      track_snap_qubit_q <= '0;
    end else begin
      track_snap_q <= track_snap_request;
      if (track_snap_request) begin
        track_snap_qubit_q <= track_snap_request_qubit;
      end
    end
  end

  aq_tracker #(
      .NUM_QUBITS(NumQubits)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .now_i         (now),
      .cfg_i         (qubit_cfg),
      .reload_i      (reload),
      .shot_start_i  (shot_start),
      .result_valid_i(own_valid),
      .result_i      (own_result),
      .coef_o        (track_coef),
      .epoch_o       (track_epoch),
      .alarm_o       (track_alarm),
      .alarm_event_o (track_alarm_event),
      .status_o      (track_status),
      .snap_valid_i  (track_snap_q),
      .snap_qubit_i  (track_snap_qubit_q),
      .snap_o        (track_snap)
  );

  // Feedforward tables. Each table's host request is registered once more here, next to its RAM,
  // like the other RAM windows, so the register block sees read data two cycles after its request.
  logic [FF_TABLES-1:0] ff_req_q;
  logic ff_we_q;
  ff_syndrome_t ff_addr_q;
  ff_entry_t ff_wdata_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ff_req_q <= '0;
    end else begin
      ff_req_q <= ff_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|ff_req) begin
      ff_we_q    <= ff_we;
      ff_addr_q  <= ff_addr;
      ff_wdata_q <= ff_wdata;
    end
  end

  aq_feedforward #(
      .NUM_QUBITS(NumQubits)
  ) u_feedforward (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (ff_cfg),
      .entry_valid_i   (entry_valid),
      .entry_i         (entry),
      .req_valid_i     (ff_valid),
      .req_i           (ff_lookup),
      .flush_i         (member_halt),
      .identity_pulse_i(identity_pulse),
      .ff_pulse_i      (ff_pulse),
      .trig_valid_o    (ff_trig_valid),
      .trig_o          (ff_trig),
      .timeout_o       (ff_timeout),
      .adc_o           (ff_adc),
      .busy_o          (ff_busy),
      .open_o          (ff_open),
      .host_req_i      (ff_req_q),
      .host_we_i       (ff_we_q),
      .host_addr_i     (ff_addr_q),
      .host_wdata_i    (ff_wdata_q),
      .host_rdata_o    (ff_rdata)
  );

  // A lane's triggers are in flight in the feedforward tables, the drive channel or the readout
  // channel, and a lookup's miss or ADC mark is charged to the lane's shot like its own causes
  assign drive_busy = channel_busy | ff_busy | readout_busy;

  for (genvar q = 0; q < NumQubits; q++) begin : g_shot_cause
    always_comb begin
      shot_cause[q] = lane_cause[q];
      shot_cause[q].timeout = lane_cause[q].timeout || ff_timeout[q];
      shot_cause[q].adc = lane_cause[q].adc || ff_adc[q];
    end
  end

  // Lanes and engines
  for (genvar q = 0; q < NumQubits; q++) begin : g_qubit

    // Each lane takes its own copy of the host request, one cycle late, because a shared write
    // word would drive the data pins of every program RAM. The register block expects the read
    // data and the lane's refusal two cycles after its request.
    logic                   instr_req_q;
    logic                   instr_we_q;
    pc_t                    instr_addr_q;
    logic [INSTR_WIDTH-1:0] instr_wdata_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        instr_req_q <= 1'b0;
      end else begin
        instr_req_q <= instr_req[q];
      end
    end

    always_ff @(posedge clk_i) begin
      if (instr_req[q]) begin
        instr_we_q    <= instr_we;
        instr_addr_q  <= instr_addr;
        instr_wdata_q <= instr_wdata;
      end
    end

    aq_seq_lane #(
        .LANE (q),
        .DEPTH(INSTR_DEPTH)
    ) u_lane (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .now_i              (now),
        .shot_strobe_i      (shot_strobe),
        .shot_number_i      (shot_number),
        .strobe_held_o      (strobe_held[q]),
        .strobe_lose_i      (strobe_lose[q]),
        .run_i              (member_run[q]),
        .stop_i             (member_stop[q]),
        .halt_i             (member_halt[q]),
        .restart_i          (member_restart[q]),
        .release_i          (member_release[q]),
        .capture_valid_o    (capture_valid[q]),
        .capture_o          (capture[q]),
        .capture_rsp_valid_i(capture_rsp_valid[q]),
        .capture_rsp_i      (capture_rsp[q]),
        .meas_valid_o       (meas_valid[q]),
        .meas_o             (meas[q]),
        .meas_ready_i       (meas_ready[q]),
        .engine_busy_i      (engine_busy[q]),
        .shot_start_o       (shot_start[q]),
        .shot_o             (lane_shot[q]),
        .shot_end_o         (shot_end[q]),
        .cause_o            (lane_cause[q]),
        .play_valid_o       (play_valid[q]),
        .play_o             (play[q]),
        .drive_busy_i       (drive_busy[q]),
        .shelve_pulse_i     (qubit_cfg[q].shelve_pulse),
        .ff_valid_o         (ff_valid[q]),
        .ff_o               (ff_lookup[q]),
        .ff_mask_i          (ff_mask),
        .entry_clear_o      (entry_clear[q]),
        .arrive_o           (lane_arrive[q]),
        .halt_req_o         (halt_req[q]),
        .halt_cause_o       (halt_req_cause[q]),
        .halt_pc_o          (halt_req_pc[q]),
        .running_o          (lane_running[q]),
        .halted_o           (lane_halted[q]),
        .idle_o             (lane_idle[q]),
        .pc_o               (lane_pc[q]),
        .host_req_i         (instr_req_q),
        .host_we_i          (instr_we_q),
        .host_addr_i        (instr_addr_q),
        .host_wdata_i       (instr_wdata_q),
        .host_rdata_o       (instr_rdata[q]),
        .host_error_o       (instr_error[q])
    );

    aq_reset_engine #(
        .QUBIT(q)
    ) u_engine (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .now_i          (now),
        .cfg_i          (qubit_cfg[q]),
        .meas_valid_i   (meas_valid[q]),
        .meas_i         (meas[q]),
        .meas_ready_o   (meas_ready[q]),
        .busy_o         (engine_busy[q]),
        .shot_start_i   (shot_start[q]),
        .shot_i         (lane_shot[q]),
        .shot_end_i     (shot_end[q]),
        .lane_cause_i   (shot_cause[q]),
        .win_req_o      (win_req[q]),
        .win_req_data_o (win_req_data[q]),
        .win_deplete_o  (win_deplete[q]),
        .window_busy_i  (window_busy[q]),
        .own_valid_i    (own_valid[q]),
        .own_result_i   (own_result[q]),
        .trig_valid_o   (trig_valid[q]),
        .trig_o         (trig[q]),
        .trig_cancel_o  (trig_cancel[q]),
        .drive_fault_i  (drive_fault[q]),
        .drive_played_i (drive_played[q]),
        .readout_fault_i(readout_fault[q]),
        .arrive_o       (engine_arrive[q]),
        .release_i      (member_release[q]),
        .halt_i         (member_halt[q]),
        .restart_i      (member_restart[q]),
        .record_valid_o (record_valid[q]),
        .record_o       (record[q]),
        .counter_o      (counter_event[q]),
        .cause_event_o  (cause_event[q]),
        .causes_o       (engine_causes[q]),
        .dec_lane_o     (dec_lane[q]),
        .dec_herald_o   (dec_herald[q])
    );

  end

  // Every record takes its qubit's epoch and alarm here, in the cycle the engine hands it over.
  // Both change only at a shot start or a reload, when the qubit has nothing in flight.
  for (genvar q = 0; q < NumQubits; q++) begin : g_record_track
    always_comb begin
      stream_record[q] = record[q];
      stream_record[q].epoch = track_epoch[q];
      stream_record[q].track_alarm = track_alarm[q];
    end
  end

  // Groups and barriers
  aq_group_ctrl #(
      .NUM_QUBITS(NumQubits)
  ) u_group_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .group_i        (group),
      .run_cmd_i      (run_cmd),
      .stop_cmd_i     (stop_cmd),
      .restart_cmd_i  (restart_cmd),
      .watchdog_i     (watchdog),
      .lane_arrive_i  (lane_arrive),
      .engine_arrive_i(engine_arrive),
      .lane_running_i (lane_running),
      .halt_req_i     (halt_req),
      .halt_cause_i   (halt_req_cause),
      .halt_pc_i      (halt_req_pc),
      .strobe_held_i  (strobe_held),
      .strobe_lose_o  (strobe_lose),
      .lane_pc_i      (lane_pc),
      .run_o          (member_run),
      .stop_o         (member_stop),
      .restart_o      (member_restart),
      .release_o      (member_release),
      .halt_o         (member_halt),
      .halted_o       (group_halted),
      .halt_cause_o   (group_halt_cause),
      .halt_lane_o    (group_halt_lane),
      .halt_pc_o      (group_halt_pc)
  );

  // Drive channels
  aq_drive_if #(
      .NUM_QUBITS(NumQubits)
  ) u_drive_if (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .play_valid_i       (play_valid),
      .play_i             (play),
      .ff_valid_i         (ff_trig_valid),
      .ff_i               (ff_trig),
      .trig_valid_i       (trig_valid),
      .trig_i             (trig),
      .trig_cancel_i      (trig_cancel),
      .flush_i            (member_halt),
      .drive_valid_o      (drive_valid_o),
      .drive_pulse_o      (drive_pulse_o),
      .drive_phase_reset_o(drive_phase_reset_o),
      .drive_ready_i      (drive_ready_i),
      .fault_o            (drive_fault),
      .played_o           (drive_played),
      .busy_o             (channel_busy)
  );

  // Readout channels
  aq_readout_if #(
      .NUM_QUBITS(NumQubits)
  ) u_readout_if (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .now_i(now),
      .win_req_i(win_req),
      .win_req_data_i(win_req_data),
      .win_deplete_i(win_deplete),
      .delay_i(depletion_delay),
      .pulse_i(depletion_pulse),
      .flush_i(member_halt),
      .readout_valid_o(readout_valid_o),
      .readout_pulse_o(readout_pulse_o),
      .readout_ready_i(readout_ready_i),
      .fault_o(readout_fault),
      .busy_o(readout_busy)
  );

  // Result stream
  aq_result_stream #(
      .NUM_QUBITS(NumQubits)
  ) u_result_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (stream_cfg),
      .record_valid_i (record_valid),
      .record_i       (stream_record),
      .drop_o         (drop),
      .drop_qubit_o   (drop_qubit),
      .head_o         (stream_head),
      .error_o        (stream_error),
      .tail_error_o   (stream_tail_error),
      .busy_o         (stream_busy),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // Decoder port
  aq_decoder_port #(
      .NUM_QUBITS(NumQubits)
  ) u_decoder_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (decoder_cfg),
      .now_i          (now),
      .result_valid_i (own_valid),
      .result_i       (own_result),
      .shot_i         (lane_shot),
      .causes_i       (engine_causes),
      .halt_i         (member_halt),
      .lane_window_i  (dec_lane),
      .herald_window_i(dec_herald),
      .seq_load_i     (dec_seq_load),
      .seq_value_i    (dec_seq_value),
      .seq_o          (dec_seq),
      .drop_count_o   (dec_drop_count),
      .status_o       (dec_status),
      .dec_tvalid_o   (dec_tvalid_o),
      .dec_tready_i   (dec_tready_i),
      .dec_tdata_o    (dec_tdata_o)
  );

  // Trace averaging. The unit registers every down-converter output at its own tap and reads the
  // causes the decoder port reads, so no other path sees it.
  aq_trace #(
      .NUM_QUBITS(NumQubits)
  ) u_trace (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .sample_i    (ddc_sample),
      .tag_i       (ddc_tag),
      .causes_i    (engine_causes),
      .flush_i     (member_halt),
      .cfg_i       (trace_cfg),
      .status_o    (trace_status),
      .host_req_i  (trace_req),
      .host_addr_i (trace_addr),
      .host_rdata_o(trace_rdata),
      .host_error_o(trace_error)
  );

  // Protection attributes of register accesses carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // Normal-memory write attributes
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;

  // Port checks
  `AQ_ASSERT_KNOWN(a_drive_valid_known, drive_valid_o, clk_i, rst_n)
  `AQ_ASSERT_KNOWN(a_readout_valid_known, readout_valid_o, clk_i, rst_n)
  `AQ_ASSERT_KNOWN(a_awvalid_known, m_axi_awvalid_o, clk_i, rst_n)
  `AQ_ASSERT_KNOWN(a_dec_valid_known, dec_tvalid_o, clk_i, rst_n)
  `AQ_ASSERT_KNOWN(a_wvalid_known, m_axi_wvalid_o, clk_i, rst_n)
  `AQ_ASSERT_KNOWN(a_trace_status_known, trace_status, clk_i, rst_n)
  `AQ_ASSERT(a_trace_answer_known, $past(trace_req, 2) |-> !$isunknown({trace_error, trace_rdata}),
             clk_i, rst_n)
  `AQ_ASSERT_HANDSHAKE(a_aw_handshake, m_axi_awvalid_o, m_axi_awready_i, {
                       m_axi_awaddr_o, m_axi_awlen_o}, clk_i, rst_n)
  `AQ_ASSERT_HANDSHAKE(a_w_handshake, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o
                       }, clk_i, rst_n)

endmodule
