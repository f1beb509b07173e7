# times in ps, as in the ASAP7 libraries
set clock_period 1667
set input_max 400
set input_min 50
set output_max 400
set output_min 50

# the registers beyond the ports hang on the same clock tree as the unit's own,
# so the port delays are taken from a virtual clock whose source latency stands
# for that tree (a unit laid out alone gets a tree of about 110 ps or more);
# against an ideal clock the 50 ps minimum input delay missed hold by the whole
# depth of the tree
set tree_latency 110

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]
# ideal latency until the tree is built, so that port paths keep their budget
set_clock_latency $tree_latency [get_clocks clk]

create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [get_clocks clk_port]
set_clock_latency -source $tree_latency [get_clocks clk_port]

# Each engine's datapath runs on a clock taken through an integrated clock gate. The gate's
# enable is a register on the free-running clock, so the margins below apply to a full cycle
# path into the gate. The setup margin covers the skew between the gate and the registers.
set_clock_gating_check -setup 50 -hold 20

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk_port $data_inputs
set_input_delay -min $input_min -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]

# At the tops (fbp_top and its size builds fbp_top_*) rst_ni is asserted asynchronously and
# released through the reset synchroniser, so the port carries no single-cycle path. A unit laid
# out alone gets the synchroniser's output on rst_ni, which is released on a clock edge, so there
# it keeps the input delays above, with recovery and removal at its clears and its data uses timed.
# current_design gives an object in synthesis and a name in layout.
set design [current_design]
if { ![string match fbp_* $design] } {
  set design [get_name $design]
}
if { [regexp {^fbp_top(_.+)?$} $design] } {
  set_false_path -from [get_ports rst_ni]
}
