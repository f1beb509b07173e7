module fbp_ram_sram #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [  BITS-1:0] write_data_i,
    output logic [  BITS-1:0] read_data_o
);

  if (WORDS == 128 && BITS == 64) begin : g_7_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else if (WORDS == 256 && BITS == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else if (WORDS == 256 && BITS == 32) begin : g_7_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else if (WORDS == 256 && BITS == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else if (WORDS == 2048 && BITS == 39) begin : g_7_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (write_data_i),
        .rd_out (read_data_o)
    );
  end else begin : g_none
    $error("no single-port macro of %0d words of %0d bits", WORDS, BITS);
  end

`ifndef SYNTHESIS
  // The macro has one port, so a cycle reads or writes one row and never both. An unknown
  // enable, write or address would corrupt the macro's contents.
  /* verilator lint_off PROCASSINIT */
  logic checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) checks_on <= 1'b1;

  enable_known_a :
  assert property (@(posedge clk_i) checks_on |-> !$isunknown(enable_i));

  access_in_range_a :
  assert property (@(posedge clk_i)
      checks_on && enable_i |-> !$isunknown({write_i, addr_i}) && 32'(addr_i) < WORDS);
`endif

endmodule
