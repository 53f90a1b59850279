dv/unit/trace/trace_tb.sv
