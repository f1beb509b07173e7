module fbp_proof_stall #(
    parameter int unsigned PORTS = 2,
    parameter int unsigned LIMIT = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [PORTS-1:0] ready_i
);

  localparam int unsigned STALL_W = $clog2(LIMIT + 1) + 1;

  // each consumer holds ready low for fewer than LIMIT cycles in a row
  logic [STALL_W-1:0] stall_q[PORTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < PORTS; k++) begin
        stall_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < PORTS; k++) begin
        stall_q[k] <= ready_i[k] ? '0 : stall_q[k] + 1'b1;
      end
    end
  end

  for (genvar k = 0; k < PORTS; k++) begin : g_port
    stall_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni) 32'(stall_q[k]) < LIMIT);
  end

endmodule
