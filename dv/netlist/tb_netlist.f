-Idv/tb
rtl/pkg/aq_pkg.sv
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
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram_256x64.sv
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeram7_256x256.sv
