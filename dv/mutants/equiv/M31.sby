# the wrapper at every size of the builds that takes a single row of tiles, with the register-file
# macros cut out, so that their read data are inputs shared by both copies and every tile's
# enables, addresses and write data are compared; these sizes hold no register in the wrapper
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gate_ram.sv regfile.sv ram_model_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sizes.sv --top fbp_ram_1r1w_sizes --keep-hierarchy
blackbox fakeregfile_*
hierarchy -top fbp_ram_1r1w_sizes
proc
flatten
opt_clean
expose -evert t:fakeregfile_*
opt_clean
rename fbp_ram_1r1w_sizes gate
design -stash gate_design
read_slang -D SYNTHESIS gold_ram.sv regfile.sv ram_model_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sizes.sv --top fbp_ram_1r1w_sizes --keep-hierarchy
blackbox fakeregfile_*
hierarchy -top fbp_ram_1r1w_sizes
proc
flatten
opt_clean
expose -evert t:fakeregfile_*
opt_clean
rename fbp_ram_1r1w_sizes gold
design -copy-from gate_design -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
opt_clean

[files]
gold_ram.sv gold/rtl/fbp_ram_1r1w.sv
gate_ram.sv gate/rtl/fbp_ram_1r1w.sv
regfile.sv gold/rtl/fbp_ram_regfile.sv
ram_model_1r1w.sv gold/dv/macros/ram_model_1r1w.sv
fakeregfile_128x64.sv gold/dv/macros/fakeregfile_128x64.sv
fakeregfile_64x64.sv gold/dv/macros/fakeregfile_64x64.sv
fakeregfile_32x46.sv gold/dv/macros/fakeregfile_32x46.sv
sizes.sv gold/dv/mutants/equiv/fbp_ram_1r1w_sizes.sv
