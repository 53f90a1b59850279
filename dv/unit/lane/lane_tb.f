dv/unit/lane/lane_tb.sv
