module fbp_eb_buffer #(
    parameter type flit_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  flit_t in_flit_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output flit_t out_flit_o
);

  logic  head_valid_q;
  logic  head_valid_d;
  flit_t head_flit_q;
  logic  spare_valid_q;
  logic  spare_valid_d;
  flit_t spare_flit_q;
  logic  ready_q;

  logic  in_fire;
  logic  load_head;
  logic  load_spare;
  logic  promote;

  assign in_fire = in_valid_i && ready_q;

  // slot control
  always_comb begin
    head_valid_d  = head_valid_q;
    spare_valid_d = spare_valid_q;
    load_head     = 1'b0;
    load_spare    = 1'b0;
    promote       = 1'b0;

    if (spare_valid_q) begin
      if (out_ready_i) begin
        promote       = 1'b1;
        spare_valid_d = 1'b0;
      end
    end else if (in_fire) begin
      if (!head_valid_q || out_ready_i) begin
        load_head    = 1'b1;
        head_valid_d = 1'b1;
      end else begin
        load_spare    = 1'b1;
        spare_valid_d = 1'b1;
      end
    end else if (out_ready_i) begin
      head_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      head_valid_q  <= head_valid_d;
      spare_valid_q <= spare_valid_d;
      ready_q       <= !spare_valid_d;
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    if (load_head) begin
      head_flit_q <= in_flit_i;
    end else if (promote) begin
      head_flit_q <= spare_flit_q;
    end
    if (load_spare) begin
      spare_flit_q <= in_flit_i;
    end
  end

  assign in_ready_o  = ready_q;
  assign out_valid_o = head_valid_q;
  assign out_flit_o  = head_flit_q;

`ifndef SYNTHESIS
  logic out_fire;
  assign out_fire = out_valid_o && out_ready_i;

  // reset
  fbp_reset_check u_reset_quiet (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .quiet_i(!in_ready_o && !out_valid_o)
  );

  // handshake stability
  out_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_flit_o
  ));

  // slot invariants
  spare_behind_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> head_valid_q);

  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o |-> !spare_valid_q);

  full_rate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i && ready_q |=> in_ready_o);

  drain_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_valid_q && out_fire |=> out_flit_o == $past(
      spare_flit_q
  ));
`endif

endmodule
