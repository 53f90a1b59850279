dv/unit/accuracy/accuracy_tb.sv
