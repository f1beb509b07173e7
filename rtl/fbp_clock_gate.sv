module fbp_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_enable_i),
      .GCLK(clk_o)
  );
`else
  // enable latch, open while the clock is low
  logic enable_q;

  always_latch begin
    if (!clk_i) begin
      enable_q = enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_q;

  // The enable must settle before the rising edge, because the latch closes on it. A change
  // seen while the clock is high reaches the gate only in the next low phase.
  /* verilator lint_off PROCASSINIT */
  logic checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) checks_on <= 1'b1;

  enable_known_a :
  assert property (@(posedge clk_i) checks_on |-> !$isunknown(enable_i | test_enable_i));
`endif

endmodule
