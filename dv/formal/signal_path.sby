[tasks]
prove
bug
cover

[options]
prove: mode prove
prove: depth @DEPTH:signal_path_induction@
bug: mode bmc
bug: depth @DEPTH:signal_path@
cover: mode cover
cover: depth @DEPTH:signal_path@

[engines]
prove: smtbmc yices
bug: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_signal_path
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_signal_path
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_signal_path
prep -flatten -top fv_signal_path
memory_map
opt -full

[files]
files.f
