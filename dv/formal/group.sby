[tasks]
bound
release
cover

[options]
bound: mode bmc
bound: depth @DEPTH:group_bound@
release: mode bmc
release: depth @DEPTH:group_release@
cover: mode cover
cover: depth @DEPTH:group_cover@

[engines]
bound: abc bmc3
release: abc bmc3
cover: smtbmc yices

[script]
bound: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=1
cover: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=1
release: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_group -G PROPERTY=2
prep -flatten -top fv_group
memory_map
opt -full

[files]
files.f
