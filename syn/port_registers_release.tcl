# Output registers released after global placement, for the repair and legalization that follow

set block [ord::get_db_block]
set released 0
foreach name $::port_register_cells {
  set inst [$block findInst $name]

  # The flow's buffer removal before global placement may have taken some of the chain
  if {$inst eq "NULL"} {
    continue
  }
  $inst setPlacementStatus PLACED
  incr released
}

# Constraints' own setup uncertainty at the outputs again
unset_clock_uncertainty -setup -from [get_clocks clk] -to [get_clocks clk_out]

puts "Port registers: $released cells released"
