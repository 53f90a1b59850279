# Autun-QCU timing constraints, times in picoseconds

set clock_period 1876

# Clock insertion delay of the build after its clock tree and repair, at the slow and at the fast
# corner: the midpoint of the earliest and the latest rising clock at its registers and macros. The
# full 2 x 8 build was measured by make pnr-cts in reports 4_clock_latency_WC.rpt (533.0 to
# 656.4 ps) and 4_clock_latency_BC.rpt (322.9 to 409.2 ps). The 1 x 4 build has a shorter tree of
# its own and was measured by make pnr in reports 6_clock_latency_WC.rpt (462.0 to 559.6 ps) and
# 6_clock_latency_BC.rpt (252.3 to 316.3 ps). The build is told by its number of drive channels.
if {[llength [get_ports drive_valid_o*]] > 4} {
  set insertion_slow 595
  set insertion_fast 366
} else {
  set insertion_slow 511
  set insertion_fast 284
}

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks clk]

# Until the tree is built the registers see the slow insertion delay as an ideal latency. The
# propagated tree replaces it.
set_clock_latency $insertion_slow [get_clocks clk]

# The neighbouring blocks hang on the chip's balanced tree, so their registers see the same
# insertion delay as ours. The ports are timed against virtual clocks that carry it as source
# latency, which stays in force after our own tree is built. A latency holds for both corners, so
# each direction takes the corner where its budget is at stake. The inputs take the slow corner's,
# where their setup is checked, so their hold at the fast corner is timed against a neighbour that
# launches later than that corner's tree would. The outputs take the fast corner's: with the slow
# one, hold at the fast corner would ask every output for the whole difference between the two
# trees, which setup at the slow corner leaves no room for, while with the fast one that difference
# stays as setup margin.
create_clock -name clk_in -period $clock_period
set_clock_latency -source $insertion_slow [get_clocks clk_in]
set_clock_uncertainty 40 [get_clocks clk_in]
create_clock -name clk_out -period $clock_period
set_clock_latency -source $insertion_fast [get_clocks clk_out]
set_clock_uncertainty 40 [get_clocks clk_out]

# Every input port ends in a register within its share of the period (see the port timing section
# of the specification). The neighbouring blocks get 60% of the period, so the ports take 40% here,
# with a small minimum delay for hold.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -clock clk_in -max [expr {0.6 * $clock_period}] $data_inputs
set_input_delay -clock clk_in -min 20 $data_inputs
set_output_delay -clock clk_out -max [expr {0.6 * $clock_period}] [all_outputs]
set_output_delay -clock clk_out -min 20 [all_outputs]

# The reset is asserted asynchronously and released through the synchronizer, so it has no
# single-cycle path to time
set_false_path -from [get_ports rst_ni]

set_load 2 [all_outputs]
