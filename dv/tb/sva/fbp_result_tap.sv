module fbp_result_tap
  import fbp_pkg::*;
  import fbp_tb_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input fbp_result_flit_t flit_i
);

  fbp_result_header_t header;
  bit in_packet = 0;

  assign header = fbp_result_header_t'(flit_i.data);

  // sampled between the edges, so a header seen here is taken at the next rising edge
  initial begin
    result_tap_bound = 1;
    forever begin
      @(negedge clk_i);
      #1;
      header_next = rst_ni && valid_i && ready_i && !in_packet;
      header_next_patch = int'(header.patch);
      header_next_epoch = int'(header.epoch);
      header_next_start = int'(header.window_start);
      if (!rst_ni) begin
        in_packet = 0;
      end else if (valid_i && ready_i) begin
        if (!in_packet) result_headers[header.patch]++;
        in_packet = !flit_i.last;
      end
    end
  end

endmodule
