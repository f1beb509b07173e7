-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_1rw.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_ram_sram.sv
rtl/fbp_reset_sync.sv
rtl/fbp_reset_check.sv
rtl/fbp_eb_buffer.sv
rtl/fbp_eb_channel.sv
rtl/fbp_eb_arbiter.sv
rtl/fbp_eb_fork.sv
rtl/fbp_eb_job_net.sv
rtl/fbp_eb_table_net.sv
rtl/fbp_eb_result_net.sv
rtl/fbp_csr.sv
rtl/fbp_syn_ingress_buffer.sv
rtl/fbp_syn_ingress.sv
rtl/fbp_det_former_pkg.sv
rtl/fbp_det_former_table.sv
rtl/fbp_det_former_capture.sv
rtl/fbp_det_former_select.sv
rtl/fbp_det_former_history.sv
rtl/fbp_det_former_terms.sv
rtl/fbp_det_former_output.sv
rtl/fbp_det_former.sv
rtl/fbp_sched_store_lanes.sv
rtl/fbp_sched_store_check.sv
rtl/fbp_sched_store.sv
rtl/fbp_window_sender.sv
rtl/fbp_window_mgr.sv
rtl/fbp_fair_sched_order.sv
rtl/fbp_fair_sched_choice.sv
rtl/fbp_fair_sched_timetable.sv
rtl/fbp_fair_sched.sv
rtl/fbp_graph_walker_table.sv
rtl/fbp_graph_walker.sv
rtl/fbp_bp_bank.sv
rtl/fbp_bp_check_tree.sv
rtl/fbp_bp_engine.sv
rtl/fbp_conv_ctrl.sv
rtl/fbp_engine.sv
rtl/fbp_commit.sv
rtl/fbp_top.sv
dv/lint/fbp_top_p1_e1_w2_m5.sv
dv/unit/top_reset/tb_top_reset.sv
dv/unit/top_reset/lint.vlt
