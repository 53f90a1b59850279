dv/unit/regs/regs_tb.sv
