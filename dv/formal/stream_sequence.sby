[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 23
cover: mode cover
cover: depth 23

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_stream_sequence
prep -flatten -top fv_stream_sequence
memory_map
opt -full

[files]
files.f
