`verilator_config

// the package's constants serve every unit, and a unit linted alone reads only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/fbp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fbp_det_former_pkg.sv"

// the reset term of an assertion's disable iff counts as a synchronous use of rst_ni here,
// so every module with an asynchronous reset and assertions would warn
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*'rst_ni'*"
// a testbench reports the same warning on its own reset net, which drives rst_ni
lint_off -rule SYNCASYNCNET -file "*dv/*.sv" -match "*rst_n*"
// the same for the top's synchronised reset, which Verilator names by one of its aliases
lint_off -rule SYNCASYNCNET -file "*rtl/fbp_top.sv" -match "*'s_axis_syn_tready'*"
