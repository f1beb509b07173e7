fbp_syn_ingress_reset.sby