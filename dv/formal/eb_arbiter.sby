[tasks]
prove3 prove
prove4 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove3: read_slang -D FORMAL -D SYNTHESIS -G INPUTS=3 fbp_eb_arbiter.sv fbp_eb_arbiter_check.sv fbp_eb_arbiter_proof.sv --top fbp_eb_arbiter_proof
prove4: read_slang -D FORMAL -D SYNTHESIS -G INPUTS=4 fbp_eb_arbiter.sv fbp_eb_arbiter_check.sv fbp_eb_arbiter_proof.sv --top fbp_eb_arbiter_proof
cover: read_slang -D FORMAL -D SYNTHESIS -G INPUTS=3 fbp_eb_arbiter.sv fbp_eb_arbiter_check.sv fbp_eb_arbiter_proof.sv --top fbp_eb_arbiter_proof
prep -top fbp_eb_arbiter_proof

[files]
../../rtl/fbp_eb_arbiter.sv
fbp_eb_arbiter_check.sv
fbp_eb_arbiter_proof.sv
