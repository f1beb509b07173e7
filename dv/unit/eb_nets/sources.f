rtl/fbp_pkg.sv
rtl/fbp_reset_check.sv
rtl/fbp_eb_buffer.sv
rtl/fbp_eb_channel.sv
rtl/fbp_eb_arbiter.sv
rtl/fbp_eb_fork.sv
rtl/fbp_eb_job_net.sv
rtl/fbp_eb_table_net.sv
rtl/fbp_eb_result_net.sv
dv/formal/fbp_eb_channel_check.sv
dv/formal/fbp_eb_arbiter_check.sv
dv/unit/eb_nets/tb_eb_nets.sv
