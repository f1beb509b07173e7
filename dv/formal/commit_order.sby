[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_pkg.sv fbp_ram_1r1w.sv fbp_commit.sv fbp_commit_check.sv fbp_proof_control.sv fbp_proof_stall.sv fbp_proof_result_source.sv fbp_commit_proof.sv --top fbp_commit_proof
prep -top fbp_commit_proof

[files]
rtl/fbp_pkg.sv
rtl/fbp_ram_1r1w.sv
rtl/fbp_commit.sv
dv/formal/fbp_commit_check.sv
dv/formal/fbp_proof_control.sv
dv/formal/fbp_proof_stall.sv
dv/formal/fbp_proof_result_source.sv
dv/formal/fbp_commit_proof.sv
