-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_window_sender.sv
rtl/fbp_window_mgr.sv
dv/unit/window_mgr/tb_window_mgr.sv
dv/formal/fbp_commit_once_check.sv
dv/tb/sva/fbp_window_bind.sv
