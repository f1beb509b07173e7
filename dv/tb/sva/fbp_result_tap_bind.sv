bind fbp_eb_result_net fbp_result_tap u_result_tap (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(commit_valid_o),
    .ready_i(commit_ready_i),
    .flit_i (commit_flit_o)
);
