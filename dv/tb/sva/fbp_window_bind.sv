// records leave through the commit unit, so the window manager's own checker leaves them out
bind fbp_window_mgr fbp_commit_once_check #(
    .CFG          (CFG),
    .CHECK_RECORDS(1'b0)
) u_once_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .det_valid_i   (det_valid_i),
    .det_ready_i   (det_ready_o),
    .det_round_i   (det_round_i),
    .patch_window_i(patch_window_i),
    .patch_commit_i(patch_commit_i),
    .patch_halt_i  (patch_halt_i),
    .flush_i       (flush_i),
    .epoch_i       (epoch_o),
    .job_valid_i   (job_valid_o),
    .job_ready_i   (job_ready_i),
    .job_flit_i    (job_flit_o),
    .commit_valid_i(commit_valid_i),
    .commit_ready_i(commit_ready_o),
    .commit_flit_i (commit_flit_i),
    .frm_req_i     ('0),
    .frm_rsp_i     ('0)
);
