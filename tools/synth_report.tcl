# times a synthesized netlist as written and reports its paths, cells and memories
#   gatesyn tools/synth_report.tcl TOP NETLIST SDC PATHS LIBERTY..
lassign $argv top netlist sdc paths
set libraries [lrange $argv 4 end]

foreach library $libraries {
  read_liberty $library
}
read_verilog -top $top $netlist
link_design -as_written $top
read_sdc $sdc

puts "== results"
report_results
puts "== worst setup slack"
report_worst_slack -max -digits 1
report_tns -max -digits 1
puts "== endpoints"
report_checks -path_count $paths -format end -digits 1
puts "== paths"
report_checks -path_count 10 -digits 1
puts "== cells"
report_design_area
