rtl/fbp_pkg.sv
