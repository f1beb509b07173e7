rtl/fbp_pkg.sv
rtl/fbp_clock_gate.sv
rtl/fbp_osd_rank.sv
rtl/fbp_osd_gather.sv
rtl/fbp_osd_eliminate.sv
rtl/fbp_osd.sv
dv/unit/osd/lint.vlt
dv/unit/osd/tb_osd.sv
