module fbp_eb_arbiter_sizes (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [3:0][3:0]      in_valid_i,
    output logic [3:0][3:0]      in_ready_o,
    input  logic [3:0][3:0][3:0] in_flit_i,
    input  logic [3:0][3:0]      in_last_i,
    output logic [3:0]           out_valid_o,
    input  logic [3:0]           out_ready_i,
    output logic [3:0][3:0]      out_flit_o,
    output logic [3:0][1:0]      out_source_o
);

  typedef logic [3:0] flit_t;

  // one arbiter for each engine count
  for (genvar s = 0; s < 4; s++) begin : g_size
    localparam int unsigned INPUTS = s + 1;
    localparam int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1;

    logic [INDEX_W-1:0] source;

    fbp_eb_arbiter #(
        .flit_t(flit_t),
        .INPUTS(INPUTS)
    ) u_arbiter (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (in_valid_i[s][INPUTS-1:0]),
        .in_ready_o  (in_ready_o[s][INPUTS-1:0]),
        .in_flit_i   (in_flit_i[s][INPUTS-1:0]),
        .in_last_i   (in_last_i[s][INPUTS-1:0]),
        .out_valid_o (out_valid_o[s]),
        .out_ready_i (out_ready_i[s]),
        .out_flit_o  (out_flit_o[s]),
        .out_source_o(source)
    );

    assign out_source_o[s] = 2'(source);
    if (INPUTS < 4) begin : g_unused
      assign in_ready_o[s][3:INPUTS] = '0;
    end
  end

endmodule
