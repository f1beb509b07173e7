bind fbp_det_former fbp_former_tap u_former_tap (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(round_valid_i),
    .ready_i(round_ready_o),
    .beat_i (round_beat_i)
);
