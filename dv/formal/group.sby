[tasks]
bound
release
cover

[options]
bound: mode bmc
bound: depth 105
release: mode bmc
release: depth 100
cover: mode cover
cover: depth 110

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
