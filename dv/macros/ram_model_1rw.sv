module ram_model_1rw #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] memory_q[WORDS];

  // read data appears one clock after the read and holds through write and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end else begin
        rd_out <= memory_q[addr_in];
      end
    end
  end

endmodule
