module fbp_eb_router #(
    parameter type flit_t = logic,
    parameter int unsigned OUTPUTS = 2,
    parameter int unsigned DEST_W = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  flit_t               in_flit_i,
    input  logic  [ DEST_W-1:0] in_dest_i,
    input  logic                in_last_i,
    output logic  [OUTPUTS-1:0] out_valid_o,
    input  logic  [OUTPUTS-1:0] out_ready_i,
    output flit_t [OUTPUTS-1:0] out_flit_o
);

  logic              live_q;
  logic              busy_q;
  logic [DEST_W-1:0] route_q;
  logic [DEST_W-1:0] dest;
  logic              in_fire;

  // destination of the head, held to the tail
  assign dest    = busy_q ? route_q : in_dest_i;
  assign in_fire = in_valid_i && in_ready_o;

  // a destination past the last output is accepted and discarded, once out of reset
  always_comb begin
    in_ready_o = live_q;
    for (int o = 0; o < OUTPUTS; o++) begin
      out_valid_o[o] = in_valid_i && (DEST_W'(o) == dest);
      out_flit_o[o]  = in_flit_i;
      if (DEST_W'(o) == dest) begin
        in_ready_o = out_ready_i[o];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      busy_q  <= 1'b0;
      route_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (in_fire) begin
        busy_q  <= !in_last_i;
        route_q <= dest;
      end
    end
  end

`ifndef SYNTHESIS
  // handshake stability, one output at a time
  out_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(out_valid_o));

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_out
    out_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o[o] && !out_ready_i[o] |=> out_valid_o[o] && $stable(
        out_flit_o[o]
    ));
  end

  // route held from head to tail
  route_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire && !in_last_i |=> busy_q && route_q == $past(
      dest
  ));
`endif

endmodule
