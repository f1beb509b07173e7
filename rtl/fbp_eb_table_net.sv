module fbp_eb_table_net
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              store_valid_i,
    output logic                              store_ready_o,
    input  fbp_table_flit_t                   store_flit_i,
    output logic            [MAX_ENGINES-1:0] walker_valid_o,
    input  logic            [MAX_ENGINES-1:0] walker_ready_i,
    output fbp_table_flit_t [MAX_ENGINES-1:0] walker_flit_o,
    output logic                              former_valid_o,
    input  logic                              former_ready_i,
    output fbp_table_flit_t                   former_flit_o,
    output logic                              commit_valid_o,
    input  logic                              commit_ready_i,
    output fbp_table_flit_t                   commit_flit_o
);

  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned OUTPUTS = ENGINES + 2;
  localparam int unsigned FORMER = ENGINES;
  localparam int unsigned COMMIT = ENGINES + 1;

  if (ENGINES < 1 || ENGINES > MAX_ENGINES) begin : g_engines_check
    $error("fbp_eb_table_net supports 1 to MAX_ENGINES engines");
  end

  logic            [OUTPUTS-1:0] copy_valid;
  logic            [OUTPUTS-1:0] copy_ready;
  fbp_table_flit_t [OUTPUTS-1:0] copy_flit;
  logic            [OUTPUTS-1:0] sink_valid;
  logic            [OUTPUTS-1:0] sink_ready;
  fbp_table_flit_t [OUTPUTS-1:0] sink_flit;

  fbp_eb_fork #(
      .flit_t (fbp_table_flit_t),
      .OUTPUTS(OUTPUTS)
  ) u_fork (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (store_valid_i),
      .in_ready_o (store_ready_o),
      .in_flit_i  (store_flit_i),
      .out_valid_o(copy_valid),
      .out_ready_i(copy_ready),
      .out_flit_o (copy_flit)
  );

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_copy
    fbp_eb_channel #(
        .flit_t(fbp_table_flit_t),
        .STAGES(CFG.table_stages)
    ) u_channel (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (copy_valid[o]),
        .in_ready_o (copy_ready[o]),
        .in_flit_i  (copy_flit[o]),
        .out_valid_o(sink_valid[o]),
        .out_ready_i(sink_ready[o]),
        .out_flit_o (sink_flit[o]),
        // verilator lint_off PINCONNECTEMPTY
        // drain pulses are counted only on the job subnetwork
        .drain_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  // sinks
  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_walker
    if (e < ENGINES) begin : g_live
      assign walker_valid_o[e] = sink_valid[e];
      assign walker_flit_o[e]  = sink_flit[e];
      assign sink_ready[e]     = walker_ready_i[e];
    end else begin : g_absent
      assign walker_valid_o[e] = 1'b0;
      assign walker_flit_o[e]  = '0;

      // verilator lint_off UNUSEDSIGNAL
      // an absent walker's ready is ignored
      logic unused_ready;
      // verilator lint_on UNUSEDSIGNAL
      assign unused_ready = walker_ready_i[e];
    end
  end

  assign former_valid_o     = sink_valid[FORMER];
  assign former_flit_o      = sink_flit[FORMER];
  assign sink_ready[FORMER] = former_ready_i;
  assign commit_valid_o     = sink_valid[COMMIT];
  assign commit_flit_o      = sink_flit[COMMIT];
  assign sink_ready[COMMIT] = commit_ready_i;

`ifndef SYNTHESIS
  // handshake stability at the sinks
  for (genvar o = 0; o < OUTPUTS; o++) begin : g_check
    sink_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sink_valid[o] && !sink_ready[o] |=> sink_valid[o] && $stable(
        sink_flit[o]
    ));
  end
`endif

endmodule
