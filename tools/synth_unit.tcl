# gatesyn tools/synth_unit.tcl TOP FILE_LIST SDC OUT_DIR
# one unit at the ASAP7 slow corner with its macros, other memories above the register limit cut to one word
lassign $argv top files sdc out
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set vt [expr {[info exists ::env(SYNTH_VT)] ? $::env(SYNTH_VT) : "RVT"}]

foreach group [list AO_${vt}_SS_nldm_211120.lib.gz INVBUF_${vt}_SS_nldm_220122.lib.gz \
    OA_${vt}_SS_nldm_211120.lib.gz SEQ_${vt}_SS_nldm_220123.lib SIMPLE_${vt}_SS_nldm_211120.lib.gz] {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
# the RAM wrappers' macros as cells, after the cell libraries, which set the time unit
if {[info exists ::env(SYNTH_MACROS)]} {
  foreach macro $::env(SYNTH_MACROS) {
    read_liberty $lib_dir/$macro.lib
  }
}
# ICGx1 stays usable, because the clock gate wrapper instantiates it
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICGx2* ICGx3* ICGx4* ICGx5* ICGx6* ICGx8*}

set sources {}
set list [open $files]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list

set_memory_limit -mock 4096
read_rtl -top $top {*}$sources
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]
read_sdc $sdc
synthesize
report_results
report_checks -path_count 40 -format end

write_netlist $out/$top.mock.v
