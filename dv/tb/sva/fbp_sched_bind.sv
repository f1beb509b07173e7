bind fbp_fair_sched fbp_fair_sched_check #(
    .CFG(CFG)
) u_sched_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .stamp_i     (stamp_i),
    .request_i   (request_i),
    .grant_i     (grant_o),
    .drain_i     (drain_i),
    .engine_i    (engine_i),
    .engine_o    (engine_o),
    .guaranteed_i(guaranteed_i),
    .maximum_i   (maximum_i),
    .flush_i     (flush_i),
    .occupancy_i (occupancy_o)
);
