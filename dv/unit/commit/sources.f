-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_reset_check.sv
rtl/fbp_commit.sv
dv/unit/commit/tb_commit.sv
dv/formal/fbp_commit_check.sv
dv/tb/sva/fbp_commit_bind.sv
