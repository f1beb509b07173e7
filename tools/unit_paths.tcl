# gatesyn tools/unit_paths.tcl TOP NETLIST SDC PATHS_FILE
# times a written netlist and reports the worst path to each endpoint group
lassign $argv top netlist sdc paths
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set vt [expr {[info exists ::env(SYNTH_VT)] ? $::env(SYNTH_VT) : "RVT"}]

foreach group [list AO_${vt}_SS_nldm_211120.lib.gz INVBUF_${vt}_SS_nldm_220122.lib.gz \
    OA_${vt}_SS_nldm_211120.lib.gz SEQ_${vt}_SS_nldm_220123.lib SIMPLE_${vt}_SS_nldm_211120.lib.gz] {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
# a netlist that holds macros needs their models, after the cells
if {[info exists ::env(SYNTH_MACROS)]} {
  foreach macro $::env(SYNTH_MACROS) {
    read_liberty $lib_dir/$macro.lib
  }
}
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc
report_wns

set missing 0
set groups [open $paths]
foreach pattern [split [read $groups] "\n"] {
  set pattern [string trim $pattern]
  if {$pattern eq "" || [string match "#*" $pattern]} {
    continue
  }
  puts "== to $pattern"
  set pins [get_pins -quiet $pattern]
  if {[llength $pins] == 0} {
    puts "no pins"
    incr missing
    continue
  }
  report_checks -to $pins -path_count 1
}
close $groups

if {$missing > 0} {
  puts "unit_paths: $missing endpoint groups match no pin"
  exit 1
}
