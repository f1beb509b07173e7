bind fbp_top fbp_commit_once_check #(
    .CFG(CFG)
) u_once_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .det_valid_i   (det_valid),
    .det_ready_i   (det_ready),
    .det_round_i   (det_round),
    .patch_window_i(patch_window),
    .patch_commit_i(patch_commit),
    .patch_halt_i  (patch_halt),
    .flush_i       (flush),
    .epoch_i       (epoch),
    .job_valid_i   (job_valid[CFG.engines-1:0]),
    .job_ready_i   (job_ready[CFG.engines-1:0]),
    .job_flit_i    (job_flit[CFG.engines-1:0]),
    .commit_valid_i(commit_valid),
    .commit_ready_i(commit_ready),
    .commit_flit_i (commit_flit),
    .frm_req_i     (frm_req),
    .frm_rsp_i     (frm_rsp)
);
bind fbp_top fbp_load_check #(
    .CFG(CFG)
) u_load_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .grant_i       (grant),
    .engine_valid_i(engine_job_valid),
    .engine_ready_i(engine_job_ready),
    .engine_flit_i (engine_job_flit)
);
