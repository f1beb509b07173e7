source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  set parasitics "6_final.spef"
} else {
  estimate_parasitics -global_routing
  set parasitics "global routing estimate"
}

# signal nets with two or more pins, and those without a wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
puts $report "parasitics $parasitics"
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
close $report
