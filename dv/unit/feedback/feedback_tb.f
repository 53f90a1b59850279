dv/unit/feedback/feedback_tb.sv
