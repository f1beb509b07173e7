module fbp_eb_fork #(
    parameter type flit_t = logic,
    parameter int unsigned OUTPUTS = 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  flit_t               in_flit_i,
    output logic  [OUTPUTS-1:0] out_valid_o,
    input  logic  [OUTPUTS-1:0] out_ready_i,
    output flit_t [OUTPUTS-1:0] out_flit_o
);

  logic [OUTPUTS-1:0] taken_q;
  logic [OUTPUTS-1:0] offer;
  logic [OUTPUTS-1:0] accept;
  logic               in_fire;

  // every output takes the flit once, at its own pace
  assign offer      = {OUTPUTS{in_valid_i}} & ~taken_q;
  assign in_ready_o = &(taken_q | accept);
  assign in_fire    = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (in_fire) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q | (offer & accept);
    end
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_out
    fbp_eb_buffer #(
        .flit_t(flit_t)
    ) u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (offer[o]),
        .in_ready_o (accept[o]),
        .in_flit_i  (in_flit_i),
        .out_valid_o(out_valid_o[o]),
        .out_ready_i(out_ready_i[o]),
        .out_flit_o (out_flit_o[o])
    );
  end

`ifndef SYNTHESIS
  // input handshake
  in_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_flit_i
  ));

  // a taken bit only stands while the flit waits for the other outputs
  taken_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken_q != '0 |-> in_valid_i && taken_q != '1);

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_check
    out_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o[o] && !out_ready_i[o] |=> out_valid_o[o] && $stable(
        out_flit_o[o]
    ));

  end

  // exactly once per output
  int unsigned fired_q;
  int unsigned handed_q[OUTPUTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= 0;
      for (int o = 0; o < OUTPUTS; o++) begin
        handed_q[o] <= 0;
      end
    end else begin
      fired_q <= fired_q + 32'(in_fire);
      for (int o = 0; o < OUTPUTS; o++) begin
        handed_q[o] <= handed_q[o] + 32'(offer[o] && accept[o]);
      end
    end
  end

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_once
    once_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        handed_q[o] == fired_q + 32'(taken_q[o]));
  end
`endif

endmodule
