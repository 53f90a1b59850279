dv/unit/feedforward/feedforward_bench.sv
dv/unit/feedforward/feedforward_tb.sv
