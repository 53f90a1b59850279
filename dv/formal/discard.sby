[tasks]
prove
bug
cover

[options]
prove: mode prove
prove: depth @DEPTH:discard_induction@
bug: mode bmc
bug: depth @DEPTH:discard@
cover: mode cover
cover: depth @DEPTH:discard_cover@

[engines]
prove: smtbmc yices
bug: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_discard
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_discard
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_discard
prep -flatten -top fv_discard
memory_map
opt -full

[files]
files.f
