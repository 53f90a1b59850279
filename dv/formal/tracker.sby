[tasks]
prove
bug
cover

[options]
prove: mode prove
prove: depth @DEPTH:tracker_induction@
bug: mode bmc
bug: depth @DEPTH:tracker@
cover: mode cover
cover: depth @DEPTH:tracker_cover@

[engines]
prove: smtbmc yices
bug: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I @INCLUDE@ -f files.f --top fv_tracker
bug: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_tracker
cover: read_slang -D SYNTHESIS -D FV_NO_HELPERS -I @INCLUDE@ -f files.f --top fv_tracker
hierarchy -top fv_tracker
flatten
# the boundary unit's coefficients and alarm kinds are free at every completion
cutpoint w:u_tracker.done_set w:u_tracker.done_alarm
prep -top fv_tracker
memory_map
opt -full

[files]
files.f
