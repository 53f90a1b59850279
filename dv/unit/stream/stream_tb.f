dv/unit/stream/stream_tb_pkg.sv
dv/unit/stream/stream_tb.sv
