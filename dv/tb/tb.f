-Idv/tb
dv/tb/tb_adc_phy.sv
dv/tb/tb_drive.sv
dv/tb/tb_readout.sv
dv/tb/tb_decoder.sv
dv/tb/tb_qubit.sv
dv/tb/tb_feedforward.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_host.sv
dv/tb/tb_cover.sv
dv/tb/tb_qcu.sv
dv/props/aq_qcu_props.sv
dv/props/aq_lane_play_props.sv
dv/props/aq_track_props.sv
dv/props/aq_trace_props.sv
dv/props/aq_qcu_bind.sv
