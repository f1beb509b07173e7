-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_syn_ingress_buffer.sv
rtl/fbp_syn_ingress.sv
dv/unit/syn_ingress/tb_syn_ingress.sv
