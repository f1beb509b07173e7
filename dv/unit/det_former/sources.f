-f dv/macros/sources.f
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_ram_regfile.sv
rtl/fbp_ram_1rw.sv
rtl/fbp_ram_sram.sv
rtl/fbp_det_former_pkg.sv
rtl/fbp_det_former_table.sv
rtl/fbp_det_former_capture.sv
rtl/fbp_det_former_select.sv
rtl/fbp_det_former_history.sv
rtl/fbp_det_former_terms.sv
rtl/fbp_det_former_output.sv
rtl/fbp_det_former.sv
dv/unit/det_former/tb_det_former.sv
