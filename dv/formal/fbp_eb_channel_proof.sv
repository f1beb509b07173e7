module fbp_eb_channel_proof #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned FLIT_W = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_valid_i,
    input logic [FLIT_W-1:0] in_flit_i,
    input logic              out_ready_i
);

  typedef logic [FLIT_W-1:0] flit_t;
  localparam int unsigned COUNT_W = $clog2(2 * STAGES + 1) + 1;

  // a register with no reset and no load holds the solver's choice throughout
  logic [COUNT_W-1:0] watch;
  always_ff @(posedge clk_i) watch <= watch;

  logic  in_ready;
  logic  out_valid;
  flit_t out_flit;
  logic  drain;

  // reset in the first cycle, free afterwards
  logic  started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  fbp_eb_channel #(
      .flit_t(flit_t),
      .STAGES(STAGES)
  ) u_channel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_flit_i  (in_flit_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_flit_o (out_flit),
      .drain_o    (drain)
  );

  fbp_eb_channel_check #(
      .flit_t(flit_t),
      .STAGES(STAGES)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .watch_i    (watch),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready),
      .in_flit_i  (in_flit_i),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready_i),
      .out_flit_i (out_flit),
      .drain_i    (drain)
  );

endmodule
