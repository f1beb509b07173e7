module fbp_eb_channel_check #(
    parameter type flit_t = logic,
    parameter int unsigned STAGES = 1,
    parameter int unsigned COUNT_W = $clog2(2 * STAGES + 1) + 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic  [COUNT_W-1:0] watch_i,
    input logic                in_valid_i,
    input logic                in_ready_i,
    input flit_t               in_flit_i,
    input logic                out_valid_i,
    input logic                out_ready_i,
    input flit_t               out_flit_i,
    input logic                drain_i
);

  localparam int unsigned CAPACITY = 2 * STAGES;

  logic                in_fire;
  logic                out_fire;
  logic  [COUNT_W-1:0] accepted_q;
  logic  [COUNT_W-1:0] delivered_q;
  logic  [COUNT_W-1:0] occupancy;
  logic                capture;
  logic                check;
  logic                tracking_q;
  flit_t               watch_flit_q;
  logic                stalled;
  logic  [COUNT_W-1:0] stall_q;
  logic  [COUNT_W-1:0] ready_run_q;

  assign in_fire   = in_valid_i && in_ready_i;
  assign out_fire  = out_valid_i && out_ready_i;
  assign occupancy = accepted_q - delivered_q;

  // the flit with sequence number watch_i, modulo the counter width
  assign capture   = in_fire && accepted_q == watch_i;
  assign check     = out_fire && delivered_q == watch_i;

  // cycles in a row with flits inside and none at the far end
  assign stalled   = occupancy != '0 && !out_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q  <= '0;
      delivered_q <= '0;
      tracking_q  <= 1'b0;
      stall_q     <= '0;
      ready_run_q <= '0;
    end else begin
      accepted_q  <= accepted_q + COUNT_W'(in_fire);
      delivered_q <= delivered_q + COUNT_W'(out_fire);
      if (check) begin
        tracking_q <= 1'b0;
      end
      if (capture) begin
        tracking_q <= 1'b1;
      end
      stall_q <= stalled ? stall_q + 1'b1 : '0;
      if (!out_ready_i) begin
        ready_run_q <= '0;
      end else if (ready_run_q < COUNT_W'(STAGES)) begin
        ready_run_q <= ready_run_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      watch_flit_q <= in_flit_i;
    end
  end

  // proof form, one expression each
  order_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !check || (tracking_q && out_flit_i == watch_flit_q));

  bound_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= COUNT_W'(CAPACITY));

  drain_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_i == out_fire);

  latency_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stalled || int'(stall_q) + 1 < int'(STAGES));

  rate_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_run_q < COUNT_W'(STAGES) || in_ready_i);

  watched_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && occupancy == COUNT_W'(CAPACITY));

`ifndef FORMAL
  // simulation form
  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && delivered_q == watch_i |-> tracking_q && out_flit_i == watch_flit_q);

  bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire && !out_fire |=> occupancy <= COUNT_W'(CAPACITY));

  drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> drain_i);

  no_spurious_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_i |-> out_fire);

  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire && occupancy == '0 |-> ##[1:STAGES] out_valid_i);

  rate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i [* STAGES] |=> in_ready_i);
`endif

endmodule
