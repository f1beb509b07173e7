[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_eb_buffer.sv fbp_eb_channel.sv fbp_eb_channel_check.sv fbp_eb_channel_proof.sv --top fbp_eb_channel_proof
prep -top fbp_eb_channel_proof

[files]
rtl/fbp_eb_buffer.sv
rtl/fbp_eb_channel.sv
dv/formal/fbp_eb_channel_check.sv
dv/formal/fbp_eb_channel_proof.sv
