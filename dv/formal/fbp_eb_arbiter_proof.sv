module fbp_eb_arbiter_proof #(
    parameter int unsigned INPUTS = 3,
    parameter int unsigned FLIT_W = 8
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [INPUTS-1:0]             in_valid_i,
    input logic [INPUTS-1:0][FLIT_W-1:0] in_flit_i,
    input logic [INPUTS-1:0]             in_last_i,
    input logic                          out_ready_i
);

  typedef logic [FLIT_W-1:0] flit_t;
  localparam int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1;

  logic  [ INPUTS-1:0] in_ready;
  logic                out_valid;
  flit_t               out_flit;
  logic  [INDEX_W-1:0] out_source;

  // reset in the first cycle, free afterwards
  logic                started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // senders hold an offered flit until it is taken
  logic  [INPUTS-1:0] pending_q;
  flit_t [INPUTS-1:0] pending_flit_q;
  logic  [INPUTS-1:0] pending_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= in_valid_i & ~in_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_flit_q <= in_flit_i;
    pending_last_q <= in_last_i;
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_sender
    hold_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !pending_q[i] || (in_valid_i[i] && in_flit_i[i] == pending_flit_q[i] &&
        in_last_i[i] == pending_last_q[i]));
  end

  fbp_eb_arbiter #(
      .flit_t (flit_t),
      .INPUTS (INPUTS),
      .INDEX_W(INDEX_W)
  ) u_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready),
      .in_flit_i   (in_flit_i),
      .in_last_i   (in_last_i),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready_i),
      .out_flit_o  (out_flit),
      .out_source_o(out_source)
  );

  fbp_eb_arbiter_check #(
      .flit_t (flit_t),
      .INPUTS (INPUTS),
      .INDEX_W(INDEX_W)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_i  (in_ready),
      .in_flit_i   (in_flit_i),
      .in_last_i   (in_last_i),
      .out_valid_i (out_valid),
      .out_ready_i (out_ready_i),
      .out_flit_i  (out_flit),
      .out_source_i(out_source)
  );

endmodule
