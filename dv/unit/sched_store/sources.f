// verilator's gate pass spent over seven minutes of CPU time on this testbench and inlined only a few
// expressions, so it is left out. The same coverage points are generated without it.
-fno-gate
-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_reset_check.sv
rtl/fbp_eb_buffer.sv
rtl/fbp_sched_store_lanes.sv
rtl/fbp_sched_store_check.sv
rtl/fbp_sched_store.sv
dv/unit/sched_store/lint.vlt
dv/unit/sched_store/tb_sched_store_pkg.sv
dv/unit/sched_store/tb_sched_store.sv
