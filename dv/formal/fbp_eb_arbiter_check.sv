module fbp_eb_arbiter_check #(
    parameter type flit_t = logic,
    parameter int unsigned INPUTS = 2,
    parameter int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic  [ INPUTS-1:0] in_valid_i,
    input logic  [ INPUTS-1:0] in_ready_i,
    input flit_t [ INPUTS-1:0] in_flit_i,
    input logic  [ INPUTS-1:0] in_last_i,
    input logic                out_valid_i,
    input logic                out_ready_i,
    input flit_t               out_flit_i,
    input logic  [INDEX_W-1:0] out_source_i
);

  localparam int unsigned WAIT_W = $clog2(INPUTS + 1) + 1;

  logic  [ INPUTS-1:0] in_fire;
  logic  [ INPUTS-1:0] tail_fire;
  logic                out_fire;
  logic                open_q;
  logic  [INDEX_W-1:0] owner_q;
  logic  [ INPUTS-1:0] owner_mask;
  logic                offered_q;
  flit_t               offered_flit_q;
  logic  [INDEX_W-1:0] offered_source_q;
  logic                ready_wait;

  assign in_fire    = in_valid_i & in_ready_i;
  assign tail_fire  = in_fire & in_last_i;
  assign out_fire   = out_valid_i && out_ready_i;
  assign owner_mask = open_q ? INPUTS'(1) << owner_q : '0;

  // an input the arbiter may take now
  assign ready_wait = open_q ? (in_valid_i & owner_mask) != '0 : in_valid_i != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      owner_q   <= '0;
      offered_q <= 1'b0;
    end else begin
      offered_q <= out_valid_i && !out_ready_i;
      for (int i = 0; i < INPUTS; i++) begin
        if (in_fire[i]) begin
          open_q  <= !in_last_i[i];
          owner_q <= INDEX_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    offered_flit_q   <= out_flit_i;
    offered_source_q <= out_source_i;
  end

  // packets completed by other inputs while an input waits with its head
  logic [INPUTS-1:0][WAIT_W-1:0] wait_q;

  for (genvar i = 0; i < INPUTS; i++) begin : g_wait
    logic waiting;
    logic passed;

    assign waiting = in_valid_i[i] && !in_fire[i] && !owner_mask[i];
    assign passed  = (tail_fire & ~(INPUTS'(1) << i)) != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!waiting) begin
        wait_q[i] <= '0;
      end else if (passed) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    wait_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[i] <= WAIT_W'(INPUTS - 1));

`ifndef FORMAL
    wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting && passed |-> wait_q[i] < WAIT_W'(INPUTS - 1));
`endif
  end

  // proof form, one expression each
  single_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_fire & (in_fire - 1'b1)) == '0);

  pass_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire == (in_fire != '0) && (!out_fire || (in_fire[out_source_i] &&
      out_flit_i == in_flit_i[out_source_i])));

  held_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_fire & ~owner_mask) == '0 || !open_q);

  progress_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_wait || out_valid_i);

  stable_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !offered_q || (out_valid_i && out_flit_i == offered_flit_q &&
      out_source_i == offered_source_q));

  switch_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wait_q[0] == WAIT_W'(INPUTS - 1) && in_fire[0]);

`ifndef FORMAL
  // simulation form
  single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire != '0 |-> $onehot(in_fire));

  pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire |-> in_fire[out_source_i] && out_flit_i == in_flit_i[out_source_i]);

  held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && in_fire != '0 |-> in_fire == owner_mask);

  progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_wait |-> out_valid_i);

  stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_i && !out_ready_i |=> out_valid_i && $stable(
      out_flit_i
  ) && $stable(
      out_source_i
  ));
`endif

endmodule
