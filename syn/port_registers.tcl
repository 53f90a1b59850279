# Output registers held beside their pins during global placement

# A register that drives an output has about 250 ps at the slow corner for the wire to its pin,
# because the output clock carries the fast corner's insertion delay. Placement times it with the
# ideal latency of 595 ps, but the full build's tree reaches these registers at 700 to 750 ps, so
# the placer left them among their fan-in, often 200 um or more from their pins.
#
# We place each register that drives outputs through buffers and inverters alone at its pins, with
# those cells, and fix it there so that global placement draws its fan-in toward it.
# port_registers_release.tcl lets them go again for legalization. A register moves only if the
# slack at its inputs, timed without wires, covers 2 ps per micron of the move with 300 ps to
# spare, because the result stream writer's AWLEN registers, whose fan-in is deep, were 456 ps short
# after detailed placement when every register moved. The outputs of the registers that stay are
# timed with the tree's extra delay as setup uncertainty during global placement.

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set site [[lindex [$block getRows] 0] getSite]
set row_height [$site getHeight]
set site_width [$site getWidth]

# Distance from the core edge, clear of the end caps, and room for the widest register
set inset [expr {round(1.0 * $dbu)}]
set room [expr {round(2.0 * $dbu)}]

# Wire cost of a move and the slack to keep, in ps
set move_cost_per_um 2.0
set move_reserve 300.0

# Tree delay at the port registers beyond the ideal latency, and the constraints' own uncertainty
set tree_excess 150.0
set base_uncertainty 40.0

# Ports of each register, and the buffers and inverters between them
array set register_ports {}
array set register_chain {}
set skipped 0
foreach port [get_ports -quiet * -filter "direction == output"] {
  set register ""
  set chain {}
  set usable 1
  foreach cell [get_fanin -to $port -flat -only_cells] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    set name [get_full_name $cell]
    if {[llength [get_pins -quiet -of_objects $cell -filter "is_register_clock"]] > 0} {
      if {$register ne "" || [get_property $cell is_memory]} {
        set usable 0
      }
      set register $name
    } elseif {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
      lappend chain $name
    } else {
      set usable 0
    }
  }
  if {!$usable || $register eq ""} {
    incr skipped
    continue
  }
  lappend register_ports($register) [get_full_name $port]
  lappend register_chain($register) {*}$chain
}

proc edge_of {core x y} {
  set distances [list \
    [list left [expr {$x - [$core xMin]}]] [list right [expr {[$core xMax] - $x}]] \
    [list bottom [expr {$y - [$core yMin]}]] [list top [expr {[$core yMax] - $y}]]]
  return [lindex [lsort -real -index 1 $distances] 0 0]
}

proc snap {value origin step} {
  return [expr {$origin + round(double($value - $origin) / $step) * $step}]
}

# Worst setup slack at the data, reset and set pins of a register
proc input_slack {register} {
  set worst ""
  foreach pin [get_pins -of_objects [get_cells $register] -filter "direction == input"] {
    if {[get_property $pin is_register_clock]} {
      continue
    }
    set slack [get_property $pin slack_max]
    if {$slack ne "INF" && ($worst eq "" || $slack < $worst)} {
      set worst $slack
    }
  }
  return $worst
}

# Targets first, all timed on the placement without pins before anything moves
set moves {}
set split 0
set kept 0
foreach register [array names register_ports] {

  # Mean position of the register's pins, all on one edge
  set edges {}
  set sum_x 0
  set sum_y 0
  foreach port $register_ports($register) {
    set box [[lindex [[$block findBTerm $port] getBPins] 0] getBBox]
    set x [expr {([$box xMin] + [$box xMax]) / 2}]
    set y [expr {([$box yMin] + [$box yMax]) / 2}]
    lappend edges [edge_of $core $x $y]
    incr sum_x $x
    incr sum_y $y
  }
  if {[llength [lsort -unique $edges]] > 1} {
    incr split
    continue
  }
  set count [llength $register_ports($register)]
  set x [expr {$sum_x / $count}]
  set y [expr {$sum_y / $count}]

  # Just inside the core at that edge, on a row and a site
  set x [expr {max([$core xMin] + $inset, min($x, [$core xMax] - $inset - $room))}]
  set y [expr {max([$core yMin] + $inset, min($y, [$core yMax] - $inset - $room))}]
  set x [snap $x [$core xMin] $site_width]
  set y [snap $y [$core yMin] $row_height]

  set location [[$block findInst $register] getLocation]
  set distance [expr {double(abs($x - [lindex $location 0]) + abs($y - [lindex $location 1])) / $dbu}]
  set slack [input_slack $register]
  if {$slack ne "" && $slack < $move_cost_per_um * $distance + $move_reserve} {
    incr kept
    continue
  }
  lappend moves [list $register $x $y]
}

set ::port_register_cells {}
foreach move $moves {
  lassign $move register x y
  foreach name [concat [list $register] $register_chain($register)] {
    set inst [$block findInst $name]
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    lappend ::port_register_cells $name
  }
}

set_clock_uncertainty -setup -from [get_clocks clk] -to [get_clocks clk_out] \
  [expr {$base_uncertainty + $tree_excess}]

puts "Port registers: [llength $moves] placed at their pins, $kept kept for their fan-in, $split with\
  ports on two edges, $skipped outputs without a register of their own"
