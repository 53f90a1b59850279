[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth @DEPTH:discard@
cover: mode cover
cover: depth @DEPTH:discard_cover@

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_discard
prep -flatten -top fv_discard
memory_map
opt -full

[files]
files.f
