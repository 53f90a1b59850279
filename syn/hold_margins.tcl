# Hold margins where detailed routing takes hold slack, for the timing repairs after the clock tree
# and after global route

# Detailed routing took up to 50 ps of hold slack at the ports and the macros' pins, against a few
# ps at the registers, so these paths get their own margin on top of the flow's HOLD_SLACK_MARGIN.
# The margins are clock uncertainties for hold, set before each repair and removed after it, so the
# routed checks and the SDC that the flow writes keep the constraints' own uncertainty. The flow
# sources this file inside a procedure, so the settings are global by name.
set ::hold_port_margin 50
set ::hold_macro_margin 50

# Uncertainty of every clock in syn/constraints.sdc. An uncertainty set between two clocks or on a
# clock pin replaces it, so the margins are added to it.
set ::hold_base_uncertainty 40

proc hold_margin_macro_clock_pins {} {
  set macros [get_cells -quiet -hierarchical -filter "is_memory"]
  if {[llength $macros] == 0} {
    return {}
  }
  return [get_pins -of_objects $macros -filter "is_register_clock"]
}

proc set_hold_margins {} {
  set port_uncertainty [expr {$::hold_base_uncertainty + $::hold_port_margin}]
  set macro_uncertainty [expr {$::hold_base_uncertainty + $::hold_macro_margin}]

  # Input ports into our registers and macros, and our registers out to the output ports
  set_clock_uncertainty -hold -from [get_clocks clk_in] -to [get_clocks clk] $port_uncertainty
  set_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_out] $port_uncertainty

  # Every check at a macro is taken at its clock pin. The setup value is set as well, because a
  # pin without one would be timed with no setup uncertainty at all.
  set pins [hold_margin_macro_clock_pins]
  if {[llength $pins] > 0} {
    set_clock_uncertainty -setup $::hold_base_uncertainty $pins
    set_clock_uncertainty -hold $macro_uncertainty $pins
  }
  puts "Hold margins: $::hold_port_margin ps at the ports, $::hold_macro_margin ps at\
    [llength $pins] macro clock pins"
}

proc clear_hold_margins {} {
  unset_clock_uncertainty -hold -from [get_clocks clk_in] -to [get_clocks clk]
  unset_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_out]
  set pins [hold_margin_macro_clock_pins]
  if {[llength $pins] > 0} {
    unset_clock_uncertainty -setup -hold $pins
  }
  puts "Hold margins removed"
}

set_hold_margins
