[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth @DEPTH:feedback_latency@
cover: mode cover
cover: depth @DEPTH:feedback_latency_cover@

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_feedback_latency
prep -flatten -top fv_feedback_latency
memory_map
opt -full

[files]
files.f
