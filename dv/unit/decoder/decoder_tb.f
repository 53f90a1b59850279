dv/unit/decoder/decoder_tb.sv
