[tasks]
prove
bug
cover

[options]
prove: mode prove
prove: depth @DEPTH:decoder_sequence_induction@
bug: mode bmc
bug: depth @DEPTH:decoder_sequence@
cover: mode cover
cover: depth @DEPTH:decoder_sequence_cover@

[engines]
prove: smtbmc bitwuzla
bug: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_decoder_sequence
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_decoder_sequence
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_decoder_sequence
prep -flatten -top fv_decoder_sequence
memory_map
opt -full

[files]
files.f
