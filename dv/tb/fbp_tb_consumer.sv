module fbp_tb_consumer (
    input  logic clk_i,
    output logic tready_o
);

  import fbp_tb_pkg::*;

  int unsigned ready_percent = 100;

  // long stalls come in bursts, so a record can wait tens of cycles
  int unsigned stall_percent = 0;
  int unsigned stall_max = 0;
  int unsigned stall_left = 0;

  initial begin
    tready_o = 1'b0;
    forever begin
      @(negedge clk_i);
      if (stall_left != 0) begin
        stall_left--;
        tready_o = 1'b0;
      end else if (stall_percent != 0 && rng_percent(stall_percent)) begin
        stall_left = rng_range(1, stall_max);
        tready_o   = 1'b0;
      end else begin
        tready_o = rng_percent(ready_percent);
      end
    end
  end

endmodule
