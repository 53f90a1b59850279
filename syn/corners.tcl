# Routed timing at each corner, run by the flow after its final report

set reports $::env(REPORTS_DIR)

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set stem $reports/6_${check}_${corner}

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
    -to [all_registers -data_pins] -group_count 20 -endpoint_count 1 > $reports/6_setup_${corner}_internal.rpt
}
