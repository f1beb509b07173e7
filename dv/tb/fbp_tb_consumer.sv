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

  // Holds alternate with open stretches when hold_max is set. A hold longer than a job's charge
  // lets the engines finish while their results cannot leave.
  int unsigned hold_min = 0;
  int unsigned hold_max = 0;
  int unsigned open_min = 0;
  int unsigned open_max = 0;
  int unsigned hold_left = 0;
  int unsigned open_left = 0;
  int unsigned holds = 0;
  int unsigned longest_hold = 0;

  function automatic void clear_holds();
    hold_max = 0;
    hold_left = 0;
    open_left = 0;
    holds = 0;
    longest_hold = 0;
  endfunction

  initial begin
    tready_o = 1'b0;
    forever begin
      @(negedge clk_i);
      if (hold_max != 0 && hold_left == 0 && open_left == 0) begin
        hold_left = rng_range(hold_min, hold_max);
        open_left = rng_range(open_min, open_max);
        holds++;
        if (hold_left > longest_hold) longest_hold = hold_left;
      end
      if (hold_left != 0) begin
        hold_left--;
        tready_o = 1'b0;
      end else if (stall_left != 0) begin
        stall_left--;
        tready_o = 1'b0;
      end else if (stall_percent != 0 && rng_percent(stall_percent)) begin
        stall_left = rng_range(1, stall_max);
        tready_o   = 1'b0;
      end else begin
        if (open_left != 0) open_left--;
        tready_o = rng_percent(ready_percent);
      end
    end
  end

endmodule
