bind fbp_commit fbp_commit_check #(
    .CFG           (CFG),
    .RESPONSE_BOUND(4096)
) u_commit_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .result_valid_i(result_valid_i),
    .result_ready_i(result_ready_o),
    .result_flit_i (result_flit_i),
    .epoch_i       (epoch_i),
    .patch_halt_i  (patch_halt_i),
    .flush_i       (flush_i),
    .frm_req_i     (frm_req_o),
    .frm_rsp_i     (frm_rsp_i),
    .wm_valid_i    (wm_valid_o),
    .wm_ready_i    (wm_ready_i),
    .wm_flit_i     (wm_flit_o)
);
