[tasks]
prove
bug
reach

[options]
prove: mode prove
prove: depth @DEPTH:feedback_latency_induction@
bug: mode bmc
bug: depth @DEPTH:feedback_latency@
reach: mode bmc
reach: depth @DEPTH:feedback_latency_cover@

[engines]
prove: smtbmc bitwuzla
bug: abc bmc3
reach: abc bmc3

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_feedback_latency
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_feedback_latency
reach: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_feedback_latency -G REACH=@REACH@
prep -flatten -top fv_feedback_latency
memory_map
opt -full
# a reach run keeps only the assertion of its cover
reach: chformal -assert -remove */*_reach %n

[files]
files.f
