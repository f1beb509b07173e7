bind fbp_top fbp_profile_mirror u_profile_mirror (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .awvalid_i(s_axi_prof_awvalid),
    .awready_i(s_axi_prof_awready),
    .awaddr_i (s_axi_prof_awaddr),
    .awlen_i  (s_axi_prof_awlen),
    .awsize_i (s_axi_prof_awsize),
    .awburst_i(s_axi_prof_awburst),
    .wvalid_i (s_axi_prof_wvalid),
    .wready_i (s_axi_prof_wready),
    .wdata_i  (s_axi_prof_wdata),
    .wstrb_i  (s_axi_prof_wstrb),
    .wlast_i  (s_axi_prof_wlast),
    .bvalid_i (s_axi_prof_bvalid),
    .bready_i (s_axi_prof_bready),
    .bresp_i  (s_axi_prof_bresp)
);
bind fbp_window_mgr fbp_syndrome_check #(
    .CFG(CFG)
) u_syndrome_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_valid_i   (job_valid_o),
    .job_ready_i   (job_ready_i),
    .job_flit_i    (job_flit_o),
    .commit_valid_i(commit_valid_i),
    .commit_ready_i(commit_ready_o),
    .commit_flit_i (commit_flit_i)
);
