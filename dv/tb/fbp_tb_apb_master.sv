module fbp_tb_apb_master
  import fbp_pkg::*;
(
    input  logic                    clk_i,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [  APB_ADDR_W-1:0] paddr_o,
    output logic [  APB_DATA_W-1:0] pwdata_o,
    output logic [APB_DATA_W/8-1:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic                    pready_i,
    input  logic [  APB_DATA_W-1:0] prdata_i,
    input  logic                    pslverr_i
);

  localparam int unsigned WaitLimit = 400;

  bit busy = 0;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // one access, setup then access phase until pready
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    int unsigned waited;
    if (busy) $fatal(1, "apb: two accesses at once");
    busy = 1;
    @(negedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? wdata : 32'hDEAD_BEEF;
    pstrb_o <= write ? strb : 4'h0;
    pprot_o <= 3'b000;
    @(negedge clk_i);
    penable_o <= 1'b1;
    waited = 0;
    forever begin
      #1;
      if (pready_i) break;
      waited++;
      if (waited > WaitLimit)
        $fatal(1, "apb: no pready within %0d cycles at %04h", WaitLimit, addr);
      @(negedge clk_i);
    end
    rdata = prdata_i;
    error = pslverr_i;
    @(negedge clk_i);
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    busy = 0;
  endtask


endmodule
