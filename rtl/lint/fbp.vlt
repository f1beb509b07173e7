`verilator_config

// the package's constants serve every unit, and a unit linted alone reads only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/fbp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fbp_det_former_pkg.sv"

// rst_ni is the synchroniser's output, released on a clock edge, so besides the asynchronous
// clears it may be read synchronously: by the assertions' disable iff in every module, and as
// data in the ingress (tready) and the window manager (det_ready, commit_ready)
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*'rst_ni'*"
// a testbench reports the same warning on its own reset net, which drives rst_ni
lint_off -rule SYNCASYNCNET -file "*dv/*.sv" -match "*rst_n*"
// the same for the top's synchronised reset, which Verilator names by one of its aliases
lint_off -rule SYNCASYNCNET -file "*rtl/fbp_top.sv" -match "*'s_axis_syn_tready'*"

// the start's ordered-statistics bit comes ahead of the pass, and no engine reads it yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/fbp_conv_ctrl.sv" -match "*'sched_i'*"
