module fbp_eb_job_net
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [MAX_ENGINES-1:0] job_valid_i,
    output logic          [MAX_ENGINES-1:0] job_ready_o,
    input  fbp_job_flit_t [MAX_ENGINES-1:0] job_flit_i,
    output logic          [MAX_ENGINES-1:0] engine_valid_o,
    input  logic          [MAX_ENGINES-1:0] engine_ready_i,
    output fbp_job_flit_t [MAX_ENGINES-1:0] engine_flit_o,
    output logic          [MAX_ENGINES-1:0] drain_o
);

  localparam int unsigned ENGINES = CFG.engines;

  if (ENGINES < 1 || ENGINES > MAX_ENGINES) begin : g_engines_check
    $error("fbp_eb_job_net supports 1 to MAX_ENGINES engines");
  end

  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_engine
    if (e < ENGINES) begin : g_live
      fbp_eb_channel #(
          .flit_t(fbp_job_flit_t),
          .STAGES(CFG.job_stages)
      ) u_channel (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (job_valid_i[e]),
          .in_ready_o (job_ready_o[e]),
          .in_flit_i  (job_flit_i[e]),
          .out_valid_o(engine_valid_o[e]),
          .out_ready_i(engine_ready_i[e]),
          .out_flit_o (engine_flit_o[e]),
          .drain_o    (drain_o[e])
      );
    end else begin : g_absent
      assign job_ready_o[e]    = 1'b0;
      assign engine_valid_o[e] = 1'b0;
      assign engine_flit_o[e]  = '0;
      assign drain_o[e]        = 1'b0;

      // verilator lint_off UNUSEDSIGNAL
      // an absent engine's inputs are ignored
      logic unused_inputs;
      // verilator lint_on UNUSEDSIGNAL
      assign unused_inputs = job_valid_i[e] ^ (^job_flit_i[e]) ^ engine_ready_i[e];
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_check
    engine_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        engine_valid_o[e] && !engine_ready_i[e] |=> engine_valid_o[e] && $stable(
        engine_flit_o[e]
    ));

    drain_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_o[e] == (engine_valid_o[e] && engine_ready_i[e]));

    // a stream holds its flit until taken, and carries its own engine's packets only
    if (e < ENGINES) begin : g_live
      job_held_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          job_valid_i[e] && !job_ready_o[e] |=> job_valid_i[e] && $stable(
          job_flit_i[e]
      ));

      own_channel_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          job_valid_i[e] |-> 32'(job_flit_i[e].dest) == e);
    end
  end
`endif

endmodule
