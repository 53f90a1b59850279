dv/unit/engine/engine_tb.sv
