module fbp_former_tap
  import fbp_pkg::*;
  import fbp_tb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            valid_i,
    input logic            ready_i,
    input fbp_round_beat_t beat_i
);

  // The count moves at the falling edge and the beat is sampled after it, so a test that samples a
  // port in the same way sees the same count for a transfer at the same rising edge.
  initial begin
    former_tap_bound = 1;
    forever begin
      @(negedge clk_i);
      former_cycle++;
      #1;
      if (former_tap_on && rst_ni && valid_i && ready_i && beat_i.last)
        former_takes.push_back('{patch: int'(beat_i.patch), round: int'(beat_i.round), cycle: former_cycle});
    end
  end

endmodule
