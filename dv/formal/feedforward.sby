[tasks]
prove
bug
cover

[options]
prove: mode prove
prove: depth @DEPTH:feedforward_induction@
bug: mode bmc
bug: depth @DEPTH:feedforward@
cover: mode cover
cover: depth @DEPTH:feedforward_cover@

[engines]
prove: smtbmc yices
bug: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_feedforward
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_feedforward
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_feedforward
prep -flatten -top fv_feedforward
memory_map
opt -full

[files]
files.f
