# the ingress at its default size with the share buffer cut out, so that its outputs are inputs
# shared by both copies and its inputs are compared while it takes them; every register but end_q
# and flushed_q is compared, and those two only while a packet is open, which makes the comparison
# inductive
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS gate_pkg.sv gate_ram.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv gate_buffer.sv gate_ingress.sv probe.sv --top fbp_syn_ingress --blackboxed-module fbp_syn_ingress_buffer
hierarchy -top fbp_syn_ingress
proc
flatten
expose w:u_probe.end_open w:u_probe.flushed_open w:u_probe.commit_fields w:u_probe.write_fields
expose -evert t:fbp_syn_ingress_buffer*
opt_clean
expose -dff w:* w:end_q %d w:flushed_q %d
delete -port w:u_buffer.commit_patch_i w:u_buffer.commit_slot_i w:u_buffer.commit_round_i w:u_buffer.commit_start_i w:u_buffer.commit_last_round_i w:u_buffer.write_patch_i w:u_buffer.write_slot_i w:u_buffer.write_beat_i w:u_buffer.write_data_i
rename fbp_syn_ingress gate
design -stash gate_design
read_slang -D SYNTHESIS gold_pkg.sv gold_ram.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv gold_buffer.sv gold_ingress.sv probe.sv --top fbp_syn_ingress --blackboxed-module fbp_syn_ingress_buffer
hierarchy -top fbp_syn_ingress
proc
flatten
expose w:u_probe.end_open w:u_probe.flushed_open w:u_probe.commit_fields w:u_probe.write_fields
expose -evert t:fbp_syn_ingress_buffer*
opt_clean
expose -dff w:* w:end_q %d w:flushed_q %d
delete -port w:u_buffer.commit_patch_i w:u_buffer.commit_slot_i w:u_buffer.commit_round_i w:u_buffer.commit_start_i w:u_buffer.commit_last_round_i w:u_buffer.write_patch_i w:u_buffer.write_slot_i w:u_buffer.write_beat_i w:u_buffer.write_data_i
rename fbp_syn_ingress gold
design -copy-from gate_design -as gate gate
miter -equiv -flatten -make_assert gold gate miter
read_verilog reset.v
hierarchy -top fbp_syn_ingress_reset
proc
flatten

[files]
gold_pkg.sv gold/rtl/fbp_pkg.sv
gold_ram.sv gold/rtl/fbp_ram_1r1w.sv
ram_fbp_ram_regfile.sv gold/rtl/fbp_ram_regfile.sv
ram_fbp_ram_sram.sv gold/rtl/fbp_ram_sram.sv
ram_ram_model_1r1w.sv gold/dv/macros/ram_model_1r1w.sv
ram_ram_model_1rw.sv gold/dv/macros/ram_model_1rw.sv
ram_fakeregfile_128x64.sv gold/dv/macros/fakeregfile_128x64.sv
ram_fakeregfile_64x64.sv gold/dv/macros/fakeregfile_64x64.sv
ram_fakeregfile_32x46.sv gold/dv/macros/fakeregfile_32x46.sv
ram_fakeram7_128x64.sv gold/dv/macros/fakeram7_128x64.sv
ram_fakeram7_256x32.sv gold/dv/macros/fakeram7_256x32.sv
ram_fakeram7_2048x39.sv gold/dv/macros/fakeram7_2048x39.sv
ram_fakeram_256x64.sv gold/dv/macros/fakeram_256x64.sv
ram_fakeram_256x128.sv gold/dv/macros/fakeram_256x128.sv
ram_fbp_ram_regfile.sv gold/rtl/fbp_ram_regfile.sv
ram_fbp_ram_sram.sv gold/rtl/fbp_ram_sram.sv
ram_ram_model_1r1w.sv gold/dv/macros/ram_model_1r1w.sv
ram_ram_model_1rw.sv gold/dv/macros/ram_model_1rw.sv
ram_fakeregfile_128x64.sv gold/dv/macros/fakeregfile_128x64.sv
ram_fakeregfile_64x64.sv gold/dv/macros/fakeregfile_64x64.sv
ram_fakeregfile_32x46.sv gold/dv/macros/fakeregfile_32x46.sv
ram_fakeram7_128x64.sv gold/dv/macros/fakeram7_128x64.sv
ram_fakeram7_256x32.sv gold/dv/macros/fakeram7_256x32.sv
ram_fakeram7_2048x39.sv gold/dv/macros/fakeram7_2048x39.sv
ram_fakeram_256x64.sv gold/dv/macros/fakeram_256x64.sv
ram_fakeram_256x128.sv gold/dv/macros/fakeram_256x128.sv
ram_fbp_ram_regfile.sv gold/rtl/fbp_ram_regfile.sv
ram_fbp_ram_sram.sv gold/rtl/fbp_ram_sram.sv
ram_ram_model_1r1w.sv gold/dv/macros/ram_model_1r1w.sv
ram_ram_model_1rw.sv gold/dv/macros/ram_model_1rw.sv
ram_fakeregfile_128x64.sv gold/dv/macros/fakeregfile_128x64.sv
ram_fakeregfile_64x64.sv gold/dv/macros/fakeregfile_64x64.sv
ram_fakeregfile_32x46.sv gold/dv/macros/fakeregfile_32x46.sv
ram_fakeram7_128x64.sv gold/dv/macros/fakeram7_128x64.sv
ram_fakeram7_256x32.sv gold/dv/macros/fakeram7_256x32.sv
ram_fakeram7_2048x39.sv gold/dv/macros/fakeram7_2048x39.sv
ram_fakeram_256x64.sv gold/dv/macros/fakeram_256x64.sv
ram_fakeram_256x128.sv gold/dv/macros/fakeram_256x128.sv
gold_buffer.sv gold/rtl/fbp_syn_ingress_buffer.sv
gold_ingress.sv gold/rtl/fbp_syn_ingress.sv
gate_pkg.sv gate/rtl/fbp_pkg.sv
gate_ram.sv gate/rtl/fbp_ram_1r1w.sv
gate_buffer.sv gate/rtl/fbp_syn_ingress_buffer.sv
gate_ingress.sv gate/rtl/fbp_syn_ingress.sv
probe.sv gold/dv/mutants/equiv/fbp_syn_ingress_probe.sv
reset.v gold/dv/mutants/equiv/fbp_syn_ingress_reset.v
