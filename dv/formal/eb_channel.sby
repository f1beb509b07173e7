[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_eb_buffer.sv fbp_eb_channel.sv fbp_eb_channel_check.sv fbp_eb_channel_proof.sv --top fbp_eb_channel_proof
prep -top fbp_eb_channel_proof

[files]
../../rtl/fbp_eb_buffer.sv
../../rtl/fbp_eb_channel.sv
fbp_eb_channel_check.sv
fbp_eb_channel_proof.sv
