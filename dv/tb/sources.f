-f dv/macros/sources.f
dv/tb/fbp_tb_pkg.sv
dv/tb/fbp_syndrome_pkg.sv
dv/tb/fbp_tb_apb_master.sv
dv/tb/fbp_tb_axi_master.sv
dv/tb/fbp_tb_source.sv
dv/tb/fbp_tb_consumer.sv
dv/tb/fbp_tb_scoreboard.sv
dv/tb/fbp_tb_coverage.sv
dv/tb/tb_top.sv
dv/formal/fbp_fair_sched_check.sv
dv/formal/fbp_commit_check.sv
dv/formal/fbp_commit_once_check.sv
dv/tb/sva/fbp_profile_mirror.sv
dv/tb/sva/fbp_syndrome_check.sv
dv/tb/sva/fbp_result_tap.sv
dv/tb/sva/fbp_former_tap.sv
dv/tb/sva/fbp_load_check.sv
dv/tb/sva/fbp_sched_bind.sv
dv/tb/sva/fbp_commit_bind.sv
dv/tb/sva/fbp_window_bind.sv
dv/tb/sva/fbp_top_bind.sv
dv/tb/sva/fbp_syndrome_bind.sv
dv/tb/sva/fbp_result_tap_bind.sv
dv/tb/sva/fbp_former_tap_bind.sv
