-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_ram_1rw.sv
rtl/fbp_ram_sram.sv
rtl/fbp_det_former_table.sv
rtl/fbp_det_former.sv
dv/unit/det_former/tb_det_former.sv
