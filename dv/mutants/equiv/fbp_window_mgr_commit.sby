# the window manager at its default size of 8 patches with both RAMs cut out, so that their read data are
# inputs shared by both copies and their ports are compared while they are taken; every register but
# commit_patch_q is compared, and commit_patch_q only inside a result packet, which alone reads it;
# the result stream keeps the commit unit's packet lengths; registers without a reset start at zero
# in both copies
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gate_pkg.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv gate_ram.sv gate_sender.sv gate_window_mgr.sv probe.sv --top fbp_window_mgr --keep-hierarchy
blackbox fbp_ram_1r1w*
hierarchy -top fbp_window_mgr
proc
flatten
expose w:u_probe.patch_open w:u_probe.det_write_fields w:u_probe.det_read_fields w:u_probe.hist_write_fields w:u_probe.hist_read_fields
memory -nomap
memory_map
opt_clean
expose -evert t:fbp_ram_1r1w*
opt_clean
expose -dff w:* w:commit_patch_q %d
delete -port w:u_det_ram.write_addr_i w:u_det_ram.write_data_i w:u_det_ram.read_addr_i w:u_history_ram.write_addr_i w:u_history_ram.write_data_i w:u_history_ram.read_addr_i
rename fbp_window_mgr gate
design -stash gate_design
read_slang -D SYNTHESIS gold_pkg.sv ram_fbp_ram_regfile.sv ram_fbp_ram_sram.sv ram_ram_model_1r1w.sv ram_ram_model_1rw.sv ram_fakeregfile_128x64.sv ram_fakeregfile_64x64.sv ram_fakeregfile_32x46.sv ram_fakeram7_128x64.sv ram_fakeram7_256x32.sv ram_fakeram7_2048x39.sv ram_fakeram_256x64.sv ram_fakeram_256x128.sv gold_ram.sv gold_sender.sv gold_window_mgr.sv probe.sv --top fbp_window_mgr --keep-hierarchy
blackbox fbp_ram_1r1w*
hierarchy -top fbp_window_mgr
proc
flatten
expose w:u_probe.patch_open w:u_probe.det_write_fields w:u_probe.det_read_fields w:u_probe.hist_write_fields w:u_probe.hist_read_fields
memory -nomap
memory_map
opt_clean
expose -evert t:fbp_ram_1r1w*
opt_clean
expose -dff w:* w:commit_patch_q %d
delete -port w:u_det_ram.write_addr_i w:u_det_ram.write_data_i w:u_det_ram.read_addr_i w:u_history_ram.write_addr_i w:u_history_ram.write_data_i w:u_history_ram.read_addr_i
rename fbp_window_mgr gold
design -copy-from gate_design -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
opt_clean

[files]
gold_pkg.sv gold/rtl/fbp_pkg.sv
gold_ram.sv gold/rtl/fbp_ram_1r1w.sv
gold_sender.sv gold/rtl/fbp_window_sender.sv
gold_window_mgr.sv gold/rtl/fbp_window_mgr.sv
gate_pkg.sv gate/rtl/fbp_pkg.sv
gate_ram.sv gate/rtl/fbp_ram_1r1w.sv
gate_sender.sv gate/rtl/fbp_window_sender.sv
gate_window_mgr.sv gate/rtl/fbp_window_mgr.sv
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
probe.sv gold/dv/mutants/equiv/fbp_window_mgr_probe.sv
