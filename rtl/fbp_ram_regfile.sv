module fbp_ram_regfile #(
    parameter  int unsigned WORDS  = 128,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [  BITS-1:0] write_data_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [  BITS-1:0] read_data_o
);

  // every tile writes whole words, so the write mask is tied high
  if (WORDS == 128 && BITS == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in ('1)
    );
  end else if (WORDS == 64 && BITS == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in ('1)
    );
  end else if (WORDS == 32 && BITS == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in ('1)
    );
  end else begin : g_none
    $error("no register-file macro of %0d words of %0d bits", WORDS, BITS);
  end

`ifndef SYNTHESIS
  // The macro returns the old word for a read of the row written on the same edge, so a read
  // and a write of one row in a cycle are allowed. An unknown enable or address would corrupt
  // the macro's contents.
  /* verilator lint_off PROCASSINIT */
  logic checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) checks_on <= 1'b1;

  enables_known_a :
  assert property (@(posedge clk_i) checks_on |-> !$isunknown({write_i, read_i}));

  write_addr_in_range_a :
  assert property (@(posedge clk_i)
      checks_on && write_i |-> !$isunknown(write_addr_i) && 32'(write_addr_i) < WORDS);

  read_addr_in_range_a :
  assert property (@(posedge clk_i)
      checks_on && read_i |-> !$isunknown(read_addr_i) && 32'(read_addr_i) < WORDS);
`endif

endmodule
