module fbp_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [ WIDTH-1:0] read_data_o
);

  import fbp_pkg::*;

  // only the round field of the detector memory is stored; every other bit reads as a free value
  localparam int unsigned DET_ROW_W = ROUND_W + 2 * DETS_PER_ROUND;
  localparam int unsigned KEEP_W = (WIDTH == DET_ROW_W) ? ROUND_W : 0;
  localparam int unsigned FREE_W = WIDTH - KEEP_W;

  // left undriven, so that the proof script's setundef gives a free value in every cycle
  logic [FREE_W-1:0] free;

  if (KEEP_W > 0) begin : g_keep
    logic [DEPTH-1:0][KEEP_W-1:0] memory_q;
    logic [KEEP_W-1:0] kept_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[write_addr_i] <= write_data_i[WIDTH-1-:KEEP_W];
      end
      if (read_i) begin
        kept_q <= memory_q[read_addr_i];
      end
    end

    assign read_data_o = {kept_q, free};
  end else begin : g_free
    logic unused_port;

    assign unused_port = clk_i ^ write_i ^ (^write_addr_i) ^ (^write_data_i) ^ read_i ^ (^read_addr_i);
    assign read_data_o = free;
  end

endmodule
