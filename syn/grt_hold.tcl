# Hold repaired once more after global route, with a higher buffer limit

# The stock repair after global route stops adding hold buffers at a fifth of the instance count.
# The 1 x 4 build reaches that limit with some ends still short of the hold margin, and detailed
# routing then takes the rest of their slack, so hold is repaired again with twice the limit, the
# new cells are placed legally and their nets are routed.
global_route -start_incremental
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 40 -verbose
detailed_placement
global_route -end_incremental -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_repair.rpt

# Parasitics and guides for the detailed route
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
