# Record FIFO register files, placed ahead of the macro placer

# Every signal pin of fakeregfile_128x64 is a 24 nm square on one M4 edge, 144 nm from the next,
# and the macro's own wide M4 power straps begin 24 nm inside that edge. Left to the macro placer,
# the first register file faced the core's edge with an M3 and an M5 track through its pins and
# kept 253 router faults there. We stack the three register files on the left of the core,
# mirrored (MY) so that their pins face open rows, and lock them so that the macro placer works
# around them.
#
# Each pin edge is also put where no M3 or M5 track passes within 5 nm of its pins, as on the two
# register files that routed clean under the macro placer. This is a precaution only, because a
# stack with a track through every pin routed clean as well.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDefUnits]
set core [$block getCoreArea]

proc track_positions {block tech layer} {
  set grid [$block findTrackGrid [$tech findLayer $layer]]
  if {$grid eq "NULL"} {
    error "no tracks on $layer"
  }
  return [$grid getGridX]
}

set vertical_tracks [lsort -integer -unique [concat \
  [track_positions $block $tech M3] [track_positions $block $tech M5]]]

# True if no vertical track lies within margin of the span from low to high
proc span_is_clear {tracks low high margin} {
  foreach track $tracks {
    if {$track >= $low - $margin && $track <= $high + $margin} {
      return 0
    }
  }
  return 1
}

# The pin edge sits about halfway between two pairs of M5 power stripes (5.4 um apart, 0.3 um
# wide), and every origin lies on a row and on the M4 track grid (2.16 um is a multiple of both).
set pin_width [expr {round(0.024 * $dbu)}]
set clearance [expr {round(0.005 * $dbu)}]
set pin_edge [expr {[$core xMin] + round((3 * 5.4 + 3.0) * $dbu)}]
set row_steps {6 28 50}

foreach column {0 1 2} {
  set inst [$block findInst "u_result_stream/u_fifo.u_ram.g_regfile128x64.g_column\\\[$column\\\].u_macro"]
  if {$inst eq "NULL"} {
    error "register file $column of the record FIFO not found"
  }
  set width [[$inst getMaster] getWidth]

  # Step the pin edge right, one nanometre at a time, to the first place between tracks
  set edge $pin_edge
  while {![span_is_clear $vertical_tracks [expr {$edge - $pin_width}] $edge $clearance]} {
    incr edge
    if {$edge - $pin_edge > 1000} {
      error "no place between tracks for the pins of register file $column"
    }
  }

  set x [expr {($edge - $width) / double($dbu)}]
  set y [expr {([$core yMin] + [lindex $row_steps $column] * round(2.16 * $dbu)) / double($dbu)}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY -exact
  $inst setPlacementStatus LOCKED
  puts "register file $column at $x $y MY, pins from [expr {($edge - $pin_width) / double($dbu)}] to [expr {$edge / double($dbu)}]"
}
