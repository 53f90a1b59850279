dv/unit/tracker/tracker_ref_pkg.sv
dv/unit/tracker/bisector_bench.sv
dv/unit/tracker/tracker_bench.sv
dv/unit/tracker/tracker_tb.sv
