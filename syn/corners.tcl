# Timing at each corner, run by the flow after a stage's own report

set reports $::env(REPORTS_DIR)

# Reports take the number of the stage: 6 after the final report, or what a hook sets before it
# sources this file (4 after the clock tree)
if {![info exists corner_stage]} {
  set corner_stage 6
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set stem $reports/${corner_stage}_${check}_${corner}

    # Worst endpoint of each path group
    report_checks -corner $corner -path_delay $delay -format end -group_count 1 > ${stem}_worst.rpt

    # Every failing endpoint, for the total
    report_checks -corner $corner -path_delay $delay -format end -slack_max 0 \
      -group_count 1000000 -endpoint_count 1 > ${stem}_failing.rpt

    # Worst paths in full
    report_checks -corner $corner -path_delay $delay -group_count 20 -endpoint_count 1 \
      -fields {slew capacitance fanout} > ${stem}_paths.rpt
  }

  # Worst paths between registers, which the port budgets do not hide
  report_checks -corner $corner -path_delay max -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -group_count 20 -endpoint_count 1 \
    > $reports/${corner_stage}_setup_${corner}_internal.rpt

  # Worst paths from the input ports, which must end in a register within their budget
  report_checks -corner $corner -path_delay max -from [all_inputs] -group_count 40 \
    -endpoint_count 1 > $reports/${corner_stage}_setup_${corner}_inputs.rpt

  # Every hold endpoint near the margin, with its startpoint, so that the routed slack of each can
  # be set against the estimate after the clock tree
  report_checks -corner $corner -path_delay min -format summary -slack_max 200 \
    -group_count 10000000 -endpoint_count 1 > $reports/${corner_stage}_hold_${corner}_endpoints.rpt

  # Earliest and latest clock arrival at the registers, which the port clock's latency follows
  report_clock_latency -corner $corner -clock [get_clocks clk] \
    > $reports/${corner_stage}_clock_latency_${corner}.rpt
}

# Hold through XOR2 and XNOR2 cells. Besides the two conditional arcs from each input, the
# fast-corner Liberty has a default arc that the slow one lacks, and the router drops it when it
# links the corners, so we keep the worst hold paths through these cells in view.
set xor_cells [get_cells -quiet -hier -filter "ref_name =~ XOR2* || ref_name =~ XNOR2*"]
foreach corner $::env(CORNERS) {
  set stem $reports/6_hold_${corner}_xor
  if { [llength $xor_cells] == 0 } {
    set report [open $stem.rpt w]
    puts $report "No paths found."
    close $report
    file copy -force $stem.rpt ${stem}_paths.rpt
    continue
  }
  set xor_inputs [get_pins -of_objects $xor_cells -filter "direction == input"]
  report_checks -corner $corner -path_delay min -through $xor_inputs -format end -group_count 10 \
    -endpoint_count 1 > $stem.rpt
  report_checks -corner $corner -path_delay min -through $xor_inputs -group_count 10 \
    -endpoint_count 1 -fields {slew capacitance} > ${stem}_paths.rpt
}
