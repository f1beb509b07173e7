source $::env(SCRIPTS_DIR)/load.tcl

# a report of an earlier run must not stand for this one
set report_file $::env(REPORTS_DIR)/6_corner_slack.rpt
file delete -force $report_file
set report [open $report_file w]

# Sign-off times the extracted parasitics only. Without the final SPEF the report says so and the
# step fails, rather than falling back to an estimate from the global routes.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] || [file size $spef] == 0 } {
  puts $report "parasitics missing 6_final.spef"
  close $report
  error "corner_slack: $spef is missing or empty, so the corners cannot be timed on extracted parasitics"
}
load_design 6_final.odb 6_final.sdc
if { !$::sta_recovery_removal_checks_enabled } {
  close $report
  error "corner_slack: recovery and removal checks are off"
}
read_spef $spef
puts $report "parasitics extracted 6_final.spef"

# Drivers left without parasitics. Outputs that drive no load (unused macro read bits, carry
# outputs) have no wire and so no parasitics, and only drivers with a load are counted.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
if { ![regexp {Found (\d+) unannotated drivers} $annotation -> listed]
     || ![regexp {Found (\d+) partially unannotated drivers} $annotation -> partial] } {
  close $report
  error "corner_slack: the parasitic annotation report cannot be read: $annotation"
}
set names {}
foreach line [split $annotation "\n"] {
  set name [string trim $line]
  if { $name ne "" && ![string match "Found *" $name] } {
    lappend names $name
  }
}
set unannotated 0
set unloaded 0
foreach name [lrange $names 0 [expr { $listed - 1 }]] {
  set driver [get_pins -quiet $name]
  if { [llength $driver] == 0 } {
    set driver [get_ports -quiet $name]
  }
  if { [llength $driver] != 1 } {
    close $report
    error "corner_slack: the unannotated driver $name cannot be found"
  }
  set net [get_nets -quiet -of_objects $driver]
  if { [llength $net] == 0
       || [llength [get_pins -quiet -of_objects $net]] + [llength [get_ports -quiet -of_objects $net]] < 2 } {
    incr unloaded
  } else {
    incr unannotated
  }
}
puts $report "unannotated $unannotated partial $partial unloaded $unloaded"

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
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted"

# worst recovery (max) or removal (min) slack of a corner, none where no such check exists
proc async_slack { delay corner } {
  set paths [find_timing_paths -path_delay $delay -corner $corner -path_group asynchronous \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $paths] == 0 } {
    return none
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f recovery %s removal %s" $corner $setup $hold \
    [async_slack max $corner] [async_slack min $corner]]
}
close $report
