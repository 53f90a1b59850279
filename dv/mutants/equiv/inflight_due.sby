[tasks]
prove
control

[options]
prove: mode prove
prove: depth 1
control: mode bmc
control: depth 40

[engines]
prove: smtbmc bitwuzla
control: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I . aq_pkg.sv aq_engine_inflight.sv aq_engine_inflight_issue.sv fv_inflight_due.sv --top fv_inflight_due
control: read_slang -D SYNTHESIS -D CONTROL -I . aq_pkg.sv aq_engine_inflight.sv aq_engine_inflight_issue.sv fv_inflight_due.sv --top fv_inflight_due
prep -flatten -top fv_inflight_due
memory_map
opt -full

[files]
rtl/include/aq_assert.svh
rtl/pkg/aq_pkg.sv
rtl/ctrl/aq_engine_inflight.sv
dv/mutants/equiv/aq_engine_inflight_issue.sv
dv/mutants/equiv/fv_inflight_due.sv
