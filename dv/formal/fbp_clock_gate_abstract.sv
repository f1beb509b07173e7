module fbp_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  // The proofs run on one clock, so the gate passes it through. A wrapper that uses this model
  // must hold the enable high, because the gated flops then take every edge.
  assign clk_o = clk_i;

endmodule
