module fbp_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [ WIDTH-1:0] read_data_o
);

  // behavioural array, mapped to a register file or SRAM macro by the flow
  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      memory_q[write_addr_i] <= write_data_i;
    end
  end

  // read during write to the same address returns the old data
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_o <= memory_q[read_addr_i];
    end
  end

`ifndef SYNTHESIS
  // the wrapper has no reset, so its checks start after the first clock edge, when the
  // users' reset has taken hold even if it was low from time zero
  /* verilator lint_off PROCASSINIT */
  logic checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) checks_on <= 1'b1;

  write_in_range_a :
  assert property (@(posedge clk_i) checks_on && write_i |-> 32'(write_addr_i) < DEPTH);
  read_in_range_a :
  assert property (@(posedge clk_i) checks_on && read_i |-> 32'(read_addr_i) < DEPTH);
`endif

endmodule
