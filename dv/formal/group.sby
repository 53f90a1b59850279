[tasks]
bound
release
bound_bug
release_bug
cover

[options]
bound: mode prove
bound: depth @DEPTH:group_induction@
release: mode prove
release: depth @DEPTH:group_induction@
bound_bug: mode bmc
bound_bug: depth @DEPTH:group_bound@
release_bug: mode bmc
release_bug: depth @DEPTH:group_release@
cover: mode cover
cover: depth @DEPTH:group_cover@

[engines]
bound: smtbmc yices
release: smtbmc yices
bound_bug: abc bmc3
release_bug: abc bmc3
cover: smtbmc yices

[script]
bound: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=1
release: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=2
bound_bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=1
release_bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=2
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=1
prep -flatten -top fv_group
memory_map
opt -full

[files]
files.f
