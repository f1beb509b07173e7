[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_pkg.sv fbp_clock_gate_abstract.sv fbp_osd_eliminate.sv fbp_osd_eliminate_check.sv fbp_osd_eliminate_proof.sv --top fbp_osd_eliminate_proof
prep -top fbp_osd_eliminate_proof

[files]
rtl/fbp_pkg.sv
dv/formal/fbp_clock_gate_abstract.sv
rtl/fbp_osd_eliminate.sv
dv/formal/fbp_osd_eliminate_check.sv
dv/formal/fbp_osd_eliminate_proof.sv
