-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_bp_bank.sv
rtl/fbp_bp_check_tree.sv
rtl/fbp_bp_engine.sv
rtl/fbp_graph_walker_table.sv
rtl/fbp_graph_walker.sv
rtl/fbp_conv_ctrl.sv
rtl/fbp_engine.sv
dv/unit/engine/lint.vlt
dv/unit/engine/tb_engine.sv
