[tasks]
prove
bug
cover

[options]
prove: mode prove
prove: depth @DEPTH:feedback_latency_induction@
bug: mode bmc
bug: depth @DEPTH:feedback_latency@
cover: mode cover
cover: depth @DEPTH:feedback_latency_cover@

[engines]
prove: smtbmc bitwuzla
bug: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_feedback_latency
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_feedback_latency
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_feedback_latency
prep -flatten -top fv_feedback_latency
memory_map
opt -full

[files]
files.f
