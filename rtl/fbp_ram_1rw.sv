module fbp_ram_1rw #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    output logic [ WIDTH-1:0] read_data_o
);

  // behavioural array, mapped to a single-port SRAM macro by the flow
  logic [WIDTH-1:0] memory_q[DEPTH];

  // a write cycle leaves the read data unchanged
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        memory_q[addr_i] <= write_data_i;
      end else begin
        read_data_o <= memory_q[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // the wrapper has no reset, so its check starts after the first clock edge, when the
  // users' reset has taken hold even if it was low from time zero
  /* verilator lint_off PROCASSINIT */
  logic checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) checks_on <= 1'b1;

  addr_in_range_a :
  assert property (@(posedge clk_i) checks_on && enable_i |-> 32'(addr_i) < DEPTH);
`endif

endmodule
