module fbp_eb_arbiter #(
    parameter type flit_t = logic,
    parameter int unsigned INPUTS = 2,
    parameter int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned SLOTS = 1 << INDEX_W
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic  [ INPUTS-1:0] in_valid_i,
    output logic  [ INPUTS-1:0] in_ready_o,
    input  flit_t [ INPUTS-1:0] in_flit_i,
    input  logic  [ INPUTS-1:0] in_last_i,
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output flit_t               out_flit_o,
    output logic  [INDEX_W-1:0] out_source_o
);

  logic  [  SLOTS-1:0] valid_slots;
  flit_t [  SLOTS-1:0] flit_slots;
  logic  [  SLOTS-1:0] last_slots;

  logic               locked_q;
  logic               stalled_q;
  logic [INDEX_W-1:0] owner_q;
  logic [INDEX_W-1:0] pointer_q;

  logic               hold;
  logic               found;
  logic [INDEX_W-1:0] winner;
  logic [INDEX_W-1:0] select;
  logic [  INDEX_W:0] candidate;
  logic               out_last;
  logic               out_fire;

  // inputs padded to a power of two, so that no index passes the end
  always_comb begin
    valid_slots = '0;
    flit_slots = '0;
    last_slots = '0;
    valid_slots[INPUTS-1:0] = in_valid_i;
    flit_slots[INPUTS-1:0] = in_flit_i;
    last_slots[INPUTS-1:0] = in_last_i;
  end

  // round robin from the input after the last packet's owner
  always_comb begin
    found  = 1'b0;
    winner = pointer_q;
    for (int offset = 0; offset < INPUTS; offset++) begin
      candidate = {1'b0, pointer_q} + (INDEX_W + 1)'(offset);
      if (candidate >= (INDEX_W + 1)'(INPUTS)) begin
        candidate = candidate - (INDEX_W + 1)'(INPUTS);
      end
      if (!found && valid_slots[candidate[INDEX_W-1:0]]) begin
        found  = 1'b1;
        winner = candidate[INDEX_W-1:0];
      end
    end
  end

  // the owner keeps the output inside a packet and while an offered flit waits
  assign hold   = locked_q || stalled_q;
  assign select = hold ? owner_q : winner;

  always_comb begin
    out_valid_o = valid_slots[select];
    out_flit_o = flit_slots[select];
    in_ready_o = '0;
    in_ready_o[select] = out_ready_i;
  end

  assign out_last     = last_slots[select];
  assign out_source_o = select;
  assign out_fire     = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q  <= 1'b0;
      stalled_q <= 1'b0;
      owner_q   <= '0;
      pointer_q <= '0;
    end else begin
      owner_q   <= select;
      stalled_q <= out_valid_o && !out_ready_i;
      if (out_fire) begin
        locked_q <= !out_last;
        if (out_last) begin
          pointer_q <= (select == INDEX_W'(INPUTS - 1)) ? '0 : select + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // handshake stability
  out_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_flit_o
  ) && $stable(
      out_source_o
  ));

  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_ready_o & in_valid_i));

  // grant held from head to tail
  grant_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && !out_last |=> locked_q && out_source_o == $past(
      out_source_o
  ));

  // no idle output while a free input waits
  work_conserving_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold && (in_valid_i != '0) |-> out_valid_o);
`endif

endmodule
