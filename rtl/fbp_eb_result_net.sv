module fbp_eb_result_net
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic             [MAX_ENGINES-1:0] engine_valid_i,
    output logic             [MAX_ENGINES-1:0] engine_ready_o,
    input  fbp_result_flit_t [MAX_ENGINES-1:0] engine_flit_i,
    output logic                               commit_valid_o,
    input  logic                               commit_ready_i,
    output fbp_result_flit_t                   commit_flit_o
);

  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  if (ENGINES < 1 || ENGINES > MAX_ENGINES) begin : g_engines_check
    $error("fbp_eb_result_net supports 1 to MAX_ENGINES engines");
  end

  logic             [ENGINES-1:0] merge_valid;
  logic             [ENGINES-1:0] merge_ready;
  fbp_result_flit_t [ENGINES-1:0] merge_flit;
  logic             [ENGINES-1:0] merge_last;

  for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_engine
    if (e < ENGINES) begin : g_live
      fbp_eb_channel #(
          .flit_t(fbp_result_flit_t),
          .STAGES(CFG.result_stages)
      ) u_channel (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (engine_valid_i[e]),
          .in_ready_o (engine_ready_o[e]),
          .in_flit_i  (engine_flit_i[e]),
          .out_valid_o(merge_valid[e]),
          .out_ready_i(merge_ready[e]),
          .out_flit_o (merge_flit[e]),
          // verilator lint_off PINCONNECTEMPTY
          // drain pulses are counted only on the job subnetwork
          .drain_o    ()
          // verilator lint_on PINCONNECTEMPTY
      );
      assign merge_last[e] = merge_flit[e].last;
    end else begin : g_absent
      assign engine_ready_o[e] = 1'b0;

      // verilator lint_off UNUSEDSIGNAL
      // an absent engine's inputs are ignored
      logic unused_input;
      // verilator lint_on UNUSEDSIGNAL
      assign unused_input = engine_valid_i[e] ^ (^engine_flit_i[e]);
    end
  end

  // merge, then one buffer so the commit unit's ready stays off the arbiter
  logic                           arbiter_valid;
  logic                           arbiter_ready;
  fbp_result_flit_t               arbiter_flit;
  logic             [INDEX_W-1:0] arbiter_source;
  fbp_result_flit_t               stamped_flit;

  fbp_eb_arbiter #(
      .flit_t (fbp_result_flit_t),
      .INPUTS (ENGINES),
      .INDEX_W(INDEX_W)
  ) u_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (merge_valid),
      .in_ready_o  (merge_ready),
      .in_flit_i   (merge_flit),
      .in_last_i   (merge_last),
      .out_valid_o (arbiter_valid),
      .out_ready_i (arbiter_ready),
      .out_flit_o  (arbiter_flit),
      .out_source_o(arbiter_source)
  );

  // the source field names the port the packet came in on
  always_comb begin
    stamped_flit        = arbiter_flit;
    stamped_flit.source = engine_t'(arbiter_source);
  end

  fbp_eb_buffer #(
      .flit_t(fbp_result_flit_t)
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (arbiter_valid),
      .in_ready_o (arbiter_ready),
      .in_flit_i  (stamped_flit),
      .out_valid_o(commit_valid_o),
      .out_ready_i(commit_ready_i),
      .out_flit_o (commit_flit_o)
  );

`ifndef SYNTHESIS
  logic packet_open_q;
  engine_t packet_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_open_q   <= 1'b0;
      packet_source_q <= '0;
    end else if (commit_valid_o && commit_ready_i) begin
      packet_open_q   <= !commit_flit_o.last;
      packet_source_q <= commit_flit_o.source;
    end
  end

  // handshake stability
  commit_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      commit_flit_o
  ));

  // packets leave whole
  no_interleave_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      packet_open_q && commit_valid_o |-> commit_flit_o.source == packet_source_q);
`endif

endmodule
