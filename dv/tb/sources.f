dv/tb/fbp_tb_pkg.sv
dv/tb/fbp_tb_apb_master.sv
dv/tb/fbp_tb_axi_master.sv
dv/tb/fbp_tb_source.sv
dv/tb/fbp_tb_consumer.sv
dv/tb/fbp_tb_scoreboard.sv
dv/tb/fbp_tb_coverage.sv
dv/tb/tb_top.sv
