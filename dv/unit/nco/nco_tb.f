dv/unit/nco/nco_tb.sv
