# Hold margins of the repairs after the clock tree and after global route

# Detailed routing took up to 52 ps of hold slack at the outputs and 45 ps at the macros' pins
# that the repair had left close to their margin, against 12 ps at the registers (make pnr), so
# these paths get a margin of their own on top of the flow's HOLD_SLACK_MARGIN. The inputs need
# none, because the input clock carries the slow corner's insertion delay and their hold slack stays
# above 200 ps. A margin between the input clock and clk also made the repair after global route
# put chains of up to 15 buffers in front of registers fed by input ports, whose hold was met by far.
# The margins are clock uncertainties for hold, set before each repair and removed after it, so the
# routed checks and the SDC that the flow writes keep the constraints' own uncertainty. The flow
# sources this file inside a procedure, so the settings are global by name.
set ::hold_output_margin 50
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
  set output_uncertainty [expr {$::hold_base_uncertainty + $::hold_output_margin}]
  set macro_uncertainty [expr {$::hold_base_uncertainty + $::hold_macro_margin}]

  # Our registers out to the output ports
  set_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_out] $output_uncertainty

  # Every check at a macro is taken at its clock pin. The setup value is set as well, because a
  # pin without one would be timed with no setup uncertainty at all.
  set pins [hold_margin_macro_clock_pins]
  if {[llength $pins] > 0} {
    set_clock_uncertainty -setup $::hold_base_uncertainty $pins
    set_clock_uncertainty -hold $macro_uncertainty $pins
  }
  puts "Hold margins: $::hold_output_margin ps at the outputs, $::hold_macro_margin ps at\
    [llength $pins] macro clock pins"
}

proc clear_hold_margins {} {
  unset_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_out]
  set pins [hold_margin_macro_clock_pins]
  if {[llength $pins] > 0} {
    unset_clock_uncertainty -setup -hold $pins
  }
  puts "Hold margins removed"
}

set_hold_margins
