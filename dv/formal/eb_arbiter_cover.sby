[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_eb_arbiter.sv fbp_eb_arbiter_check.sv fbp_eb_arbiter_proof.sv --top fbp_eb_arbiter_proof
prep -top fbp_eb_arbiter_proof

[files]
rtl/fbp_eb_arbiter.sv
dv/formal/fbp_eb_arbiter_check.sv
dv/formal/fbp_eb_arbiter_proof.sv
