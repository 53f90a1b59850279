# Autun-QCU timing constraints, times in picoseconds

set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks clk]

# Every data port is registered inside the block. The neighbouring blocks get 60% of the period, so
# the ports take 40% here, with a small minimum delay for hold.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -clock clk -max [expr {0.6 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.6 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The reset is asserted asynchronously and released through the synchronizer, so it has no
# single-cycle path to time
set_false_path -from [get_ports rst_ni]

set_load 2 [all_outputs]
