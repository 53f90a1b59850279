// Binds the property checks into every aq_qcu and every lane

bind aq_qcu aq_qcu_props #(
    .NUM_QUBITS(NumQubits)
) u_props (
    .clk_i              (clk_i),
    .rst_n              (rst_n),
    .qubit_cfg          (qubit_cfg),
    .adc_tag            (adc_tag),
    .trig_valid         (trig_valid),
    .trig               (trig),
    .trig_cancel        (trig_cancel),
    .own_valid          (own_valid),
    .own_result         (own_result),
    .drive_valid_o      (drive_valid_o),
    .member_halt        (member_halt),
    .member_release     (member_release),
    .member_restart     (member_restart),
    .restart_cmd        (restart_cmd),
    .group_halted       (group_halted),
    .halt_req           (halt_req),
    .lane_arrive        (lane_arrive),
    .engine_arrive      (engine_arrive),
    .lane_running       (lane_running),
    .capture_rsp_valid  (capture_rsp_valid),
    .capture_rsp        (capture_rsp),
    .lane_cause         (lane_cause),
    .record_valid       (record_valid),
    .record             (record),
    .meas_valid         (meas_valid),
    .meas               (meas),
    .meas_ready         (meas_ready),
    .win_req            (win_req),
    .win_req_data       (win_req_data),
    .win_deplete        (win_deplete),
    .m_axi_wvalid_o     (m_axi_wvalid_o),
    .m_axi_wready_i     (m_axi_wready_i),
    .wdata_sequence     (m_axi_wdata_o[aq_pkg::SEQ_WIDTH-1:0]),
    .stream_drop        (u_result_stream.u_stage.drop_o),
    .stream_start       (u_result_stream.u_writer.restart_o),
    .stream_full_mode   (u_result_stream.u_writer.full_mode_q),
    .play_valid         (play_valid),
    .play               (play),
    .ff_valid           (ff_valid),
    .ff_lookup          (ff_lookup),
    .ff_cfg             (ff_cfg),
    .ff_open            (ff_open),
    .ff_host_req        (ff_req_q),
    .ff_rdata           (ff_rdata),
    .entry_valid        (entry_valid),
    .entry              (entry),
    .ff_trig_valid      (ff_trig_valid),
    .ff_timeout         (ff_timeout),
    .ff_adc             (ff_adc),
    .identity_pulse     (identity_pulse),
    .ff_pulse           (ff_pulse),
    .drive_pulse_o      (drive_pulse_o),
    .drive_phase_reset_o(drive_phase_reset_o),
    .drive_ready_i      (drive_ready_i),
    .drive_fault        (drive_fault),
    .readout_valid_o    (readout_valid_o),
    .readout_pulse_o    (readout_pulse_o),
    .readout_ready_i    (readout_ready_i),
    .readout_fault      (readout_fault)
);

// The read strobe is the boundary unit's own read input, which the tracker drives in the slot of
// a running qubit
bind aq_qcu aq_track_props #(
    .NUM_QUBITS(NumQubits)
) u_track_props (
    .clk_i       (clk_i),
    .rst_n       (rst_n),
    .now         (now),
    .shot_start  (shot_start),
    .reload      (reload),
    .disc_a      (disc_a),
    .disc_b      (disc_b),
    .disc_c      (disc_c),
    .track_status(track_status),
    .read        (u_tracker.u_boundary.read_i),
    .read_qubit  (u_tracker.u_boundary.read_qubit_i)
);

bind aq_seq_lane aq_lane_play_props u_play_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .act_play       (act_play),
    .act_shelve     (act_shelve),
    .act_feedforward(act_feedforward),
    .clear          (clear),
    .meas_ready_i   (meas_ready_i),
    .play_valid_o   (play_valid_o),
    .ff_valid_o     (ff_valid_o)
);

bind aq_trace aq_trace_props #(
    .NUM_QUBITS  (NUM_QUBITS),
    .ENTRIES     (ENTRIES),
    .SAMPLE_WIDTH(SAMPLE_WIDTH),
    .SUM_WIDTH   (SUM_WIDTH)
) u_trace_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sample_i    (sample_i),
    .tag_i       (tag_i),
    .causes_i    (causes_i),
    .flush_i     (flush_i),
    .cfg_i       (cfg_i),
    .status_o    (status_o),
    .host_req_i  (host_req_i),
    .host_addr_i (host_addr_i),
    .host_rdata_o(host_rdata_o),
    .host_error_o(host_error_o)
);
