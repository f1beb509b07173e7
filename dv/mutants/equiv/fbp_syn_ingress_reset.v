// reset in the first cycle, free afterwards
module fbp_syn_ingress_reset (
    input          clk_i,
    input          rst_ni,
    input  [ 89:0] syn_req_i,
    input  [ 15:0] stamp_i,
    input          global_enable_i,
    input  [  7:0] patch_enable_i,
    input  [  7:0] patch_halt_i,
    input  [  7:0] flush_i,
    input  [  7:0] final_done_i,
    input          round_ready_i,
    input  [105:0] round_beat,
    input          round_valid,
    input  [  7:0] share_head,
    input  [ 15:0] share_count
);

  reg started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  miter u_miter (
      .in_clk_i                   (clk_i),
      .in_rst_ni                  (rst_ni && started),
      .in_syn_req_i               (syn_req_i),
      .in_stamp_i                 (stamp_i),
      .in_global_enable_i         (global_enable_i),
      .in_patch_enable_i          (patch_enable_i),
      .in_patch_halt_i            (patch_halt_i),
      .in_flush_i                 (flush_i),
      .in_final_done_i            (final_done_i),
      .in_round_ready_i           (round_ready_i),
      .\in_u_buffer.round_beat_o  (round_beat),
      .\in_u_buffer.round_valid_o (round_valid),
      .\in_u_buffer.share_head_o  (share_head),
      .\in_u_buffer.share_count_o (share_count),
      .trigger                    ()
  );

endmodule
