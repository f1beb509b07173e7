module fbp_reset_check (
    input logic clk_i,
    input logic rst_ni,
    input logic quiet_i
);

`ifndef SYNTHESIS
  // a synchronised reset that starts low has no falling edge, so in simulation the flops take it
  // only at the first clock edge and the check starts after that edge
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) reset_seen <= 1'b1;

  quiet_in_reset_a :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> quiet_i);
`endif

endmodule
