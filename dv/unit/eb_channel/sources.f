rtl/fbp_reset_check.sv
rtl/fbp_eb_buffer.sv
rtl/fbp_eb_channel.sv
dv/formal/fbp_eb_channel_check.sv
dv/unit/eb_channel/tb_eb_channel.sv
