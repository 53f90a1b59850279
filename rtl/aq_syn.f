rtl/pkg/aq_pkg.sv
rtl/regs/aq_reg_pkg.sv
rtl/lib/aq_rst_sync.sv
rtl/lib/aq_ram_1p.sv
rtl/lib/aq_ram_1r1w.sv
rtl/lib/aq_skid.sv
rtl/adc/aq_adc_if.sv
rtl/ddc/aq_nco_table.sv
rtl/ddc/aq_nco.sv
rtl/ddc/aq_ddc_channel.sv
rtl/ddc/aq_ddc_bank.sv
rtl/integ/aq_integrator_channel.sv
rtl/integ/aq_integrator.sv
rtl/integ/aq_discriminator_channel.sv
rtl/integ/aq_discriminator.sv
rtl/track/aq_track_bisector.sv
rtl/track/aq_track_boundary.sv
rtl/track/aq_track_update.sv
rtl/track/aq_track_qubit.sv
rtl/track/aq_tracker.sv
rtl/ctrl/aq_timebase.sv
rtl/ctrl/aq_seq_fetch.sv
rtl/ctrl/aq_seq_decode.sv
rtl/ctrl/aq_seq_shot.sv
rtl/ctrl/aq_seq_lane.sv
rtl/ctrl/aq_feedback.sv
rtl/ctrl/aq_feedforward.sv
rtl/ctrl/aq_engine_inflight.sv
rtl/ctrl/aq_engine_records.sv
rtl/ctrl/aq_reset_engine.sv
rtl/ctrl/aq_group_ctrl.sv
rtl/ctrl/aq_drive_if.sv
rtl/ctrl/aq_readout_if.sv
rtl/regs/aq_regs_axi.sv
rtl/regs/aq_regs_global.sv
rtl/regs/aq_regs_group.sv
rtl/regs/aq_regs_qubit.sv
rtl/regs/aq_regs_ram.sv
rtl/regs/aq_regs_ff.sv
rtl/regs/aq_regs_trace.sv
rtl/regs/aq_regs.sv
rtl/stream/aq_stream_stage.sv
rtl/stream/aq_stream_arbiter.sv
rtl/stream/aq_stream_drops.sv
rtl/stream/aq_stream_fifo.sv
rtl/stream/aq_stream_format.sv
rtl/stream/aq_stream_writer.sv
rtl/stream/aq_result_stream.sv
rtl/stream/aq_decoder_port.sv
rtl/trace/aq_trace_adder.sv
rtl/trace/aq_trace.sv
rtl/top/aq_qcu.sv
