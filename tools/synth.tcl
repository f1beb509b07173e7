# synthesis at the ASAP7 slow corner, with its own reports
#   gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS PATHS KEEP LIBERTY..
lassign $argv top file_list sdc out threads paths keep
set libraries [lrange $argv 7 end]

set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}
# ICGx1 stays usable, because the clock gate wrapper instantiates it
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICGx2* ICGx3* ICGx4* ICGx5* ICGx6* ICGx8*}

# sources of the file list, one path a line
set files {}
set list [open $file_list]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if { $line ne "" && ![string match "#*" $line] && ![string match "//*" $line] } {
    lappend files $line
  }
}
close $list

read_rtl -top $top {*}$files
set_reset_inputs rst_ni
set_design_rules -same_polarity
if { [llength $keep] > 0 } {
  set_keep_hierarchy -ports {*}$keep
}
link_design $top
read_sdc $sdc

synthesize -stages $out/stages
write_netlist $out/$top.v

puts "== results"
report_results
puts "== worst setup slack"
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "== endpoints"
report_checks -path_count $paths -format end -digits 1
puts "== paths"
report_checks -path_count 10 -digits 1
puts "== estimate"
report_estimate -path_count 4
puts "== memories"
report_memories
puts "== cells"
report_cell_usage
