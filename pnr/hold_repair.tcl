# hold repair on the global routes, past the buffer cap of the stock repair
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose

# The hold buffers come after the stock repair of slew and capacitance, and one that drives
# several macro pins can pass the slew limit (463 ps against 320 ps on eight register-file
# write-data pins of the schedule store), so that repair runs again. Its larger cells can make
# a path fast again, so one more hold pass follows.
repair_design -verbose
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose

global_route -start_incremental
detailed_placement
global_route -end_incremental -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold_repair.rpt
estimate_parasitics -global_routing
