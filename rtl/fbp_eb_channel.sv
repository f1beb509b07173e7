module fbp_eb_channel #(
    parameter type flit_t = logic,
    parameter int unsigned STAGES = 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  flit_t in_flit_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output flit_t out_flit_o,
    output logic  drain_o
);

  if (STAGES < 1) begin : g_stages_check
    $error("fbp_eb_channel needs at least one stage");
  end

  logic  [STAGES:0] valid;
  logic  [STAGES:0] ready;
  flit_t [STAGES:0] flit;

  assign valid[0]   = in_valid_i;
  assign in_ready_o = ready[0];
  assign flit[0]    = in_flit_i;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    fbp_eb_buffer #(
        .flit_t(flit_t)
    ) u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (valid[s]),
        .in_ready_o (ready[s]),
        .in_flit_i  (flit[s]),
        .out_valid_o(valid[s+1]),
        .out_ready_i(ready[s+1]),
        .out_flit_o (flit[s+1])
    );
  end

  assign out_valid_o   = valid[STAGES];
  assign ready[STAGES] = out_ready_i;
  assign out_flit_o    = flit[STAGES];
  assign drain_o       = out_valid_o && out_ready_i;

`ifndef SYNTHESIS
  localparam int unsigned CAPACITY = 2 * STAGES;

  logic [STAGES-1:0][1:0] stage_count_q;

  // occupancy per stage, from the handshakes
  for (genvar s = 0; s < STAGES; s++) begin : g_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_count_q[s] <= '0;
      end else begin
        stage_count_q[s] <= stage_count_q[s] + 2'(valid[s] && ready[s])
                            - 2'(valid[s+1] && ready[s+1]);
      end
    end

    stage_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_count_q[s] <= 2'd2);

    stage_valid_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid[s+1] == (stage_count_q[s] != 2'd0));

    stage_full_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_count_q[s] == 2'd2 |-> !ready[s]);
  end

  // flits held equal flits accepted minus flits delivered
  int unsigned accepted_q;
  int unsigned delivered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q  <= 0;
      delivered_q <= 0;
    end else begin
      accepted_q  <= accepted_q + 32'(in_valid_i && in_ready_o);
      delivered_q <= delivered_q + 32'(drain_o);
    end
  end

  occupancy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepted_q - delivered_q <= CAPACITY);

  out_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_flit_o
  ));
`endif

endmodule
