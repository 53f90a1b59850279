# Edge stretches closed to pins where a macro faces the core edge, set before the pins are placed

# The pin placer does not look at macros, and the macro placer lines the core edges with RAMs.
# A pin behind such a RAM has no room for its port buffer, which then lands past the end of the
# RAM, so the net runs back along the edge. In the full build drive_valid_o[5] went 125 um down
# the left edge behind the integrator's kernel RAMs. We therefore close every stretch of edge that
# a macro faces within reach of the core edge, halo included.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set die [$block getDieArea]
set core [$block getCoreArea]

# The placement steps drop the floorplan's MACRO_PLACE_HALO, so config.mk passes it on under a
# name of its own
lassign $::env(PIN_EXCLUSION_HALO) halo_x halo_y
set halo_x [expr {round($halo_x * $dbu)}]
set halo_y [expr {round($halo_y * $dbu)}]

# A gap this wide between the halo and the core edge still holds a port buffer and its wiring
set reach [expr {round(10.0 * $dbu)}]

# Closed stretches of each edge, in database units along the edge
array set closed {left {} right {} bottom {} top {}}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set low_x [expr {[$box xMin] - $halo_x}]
  set high_x [expr {[$box xMax] + $halo_x}]
  set low_y [expr {[$box yMin] - $halo_y}]
  set high_y [expr {[$box yMax] + $halo_y}]
  if {$low_x - [$core xMin] < $reach} {
    lappend closed(left) [list $low_y $high_y]
  }
  if {[$core xMax] - $high_x < $reach} {
    lappend closed(right) [list $low_y $high_y]
  }
  if {$low_y - [$core yMin] < $reach} {
    lappend closed(bottom) [list $low_x $high_x]
  }
  if {[$core yMax] - $high_y < $reach} {
    lappend closed(top) [list $low_x $high_x]
  }
}

# Merge stretches that overlap or leave a gap under the reach, because the pin placer put
# readout_valid_o[3] into a 1.6 um gap between two RAMs' halos. Then clip them to the die and hand
# them to the pin placer.
set edge_length(left) [$die yMax]
set edge_length(right) [$die yMax]
set edge_length(bottom) [$die xMax]
set edge_length(top) [$die xMax]

set exclusions {}
set total 0
foreach edge {left right bottom top} {
  set merged {}
  foreach span [lsort -integer -index 0 $closed($edge)] {
    lassign $span low high
    set low [expr {max($low, 0)}]
    set high [expr {min($high, $edge_length($edge))}]
    if {[llength $merged] > 0 && $low <= [lindex $merged end 1] + $reach} {
      lset merged end 1 [expr {max($high, [lindex $merged end 1])}]
    } else {
      lappend merged [list $low $high]
    }
  }
  foreach span $merged {
    lassign $span low high
    lappend exclusions -exclude [format "%s:%.3f-%.3f" $edge [expr {double($low) / $dbu}] \
      [expr {double($high) / $dbu}]]
    incr total [expr {$high - $low}]
  }
}

# The flow reads its pin placement options after this hook
if {[info exists ::env(PLACE_PINS_ARGS)]} {
  set ::env(PLACE_PINS_ARGS) [concat $::env(PLACE_PINS_ARGS) $exclusions]
} else {
  set ::env(PLACE_PINS_ARGS) $exclusions
}
puts "Pin exclusions beside macros: [expr {[llength $exclusions] / 2}] stretches,\
  [format %.1f [expr {double($total) / $dbu}]] um of edge"
puts "  [join $exclusions { }]"

source [file join [file dirname [info script]] pin_groups.tcl]
