-f rtl/aq_syn.f
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram_256x64.sv
rtl/models/fakeregfile_128x64.sv
