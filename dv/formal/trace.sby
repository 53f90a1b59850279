[tasks]
prove
bug
cover

[options]
prove: mode prove
prove: depth @DEPTH:trace_induction@
bug: mode bmc
bug: depth @DEPTH:trace@
cover: mode cover
cover: depth @DEPTH:trace_cover@

[engines]
prove: smtbmc bitwuzla
bug: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_trace
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_trace
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_trace
prep -flatten -top fv_trace
memory_map
opt -full

[files]
files.f
