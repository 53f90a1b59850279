# Timing at each corner after the clock tree and its timing repair, run by the flow's CTS step

set corner_stage 4
source [file join [file dirname [info script]] corners.tcl]
