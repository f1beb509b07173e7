module fbp_ram_1r1w_sizes #(
    localparam int unsigned SIZES = 13,
    localparam int unsigned MAX_WIDTH = 1024,
    localparam int unsigned MAX_ADDR_W = 7
) (
    input  logic                             clk_i,
    input  logic [SIZES-1:0]                 write_i,
    input  logic [SIZES-1:0][MAX_ADDR_W-1:0] write_addr_i,
    input  logic [SIZES-1:0][ MAX_WIDTH-1:0] write_data_i,
    input  logic [SIZES-1:0]                 read_i,
    input  logic [SIZES-1:0][MAX_ADDR_W-1:0] read_addr_i,
    output logic [SIZES-1:0][ MAX_WIDTH-1:0] read_data_o
);

  // single-row tiled sizes of the builds at 7 and 8 beats a round, but 640 x 14 and 640 x 16,
  // whose address is narrower than the tile word address, so the changed select does not elaborate
  localparam int unsigned WIDTHS[SIZES] = '{
      1024,
      1024,
      208,
      208,
      288,
      288,
      288,
      288,
      64,
      768,
      768,
      896,
      896
  };
  localparam int unsigned DEPTHS[SIZES] = '{35, 40, 128, 48, 18, 24, 48, 64, 80, 56, 64, 56, 64};

  for (genvar s = 0; s < SIZES; s++) begin : g_size
    localparam int unsigned WIDTH = WIDTHS[s];
    localparam int unsigned DEPTH = DEPTHS[s];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    fbp_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i       (clk_i),
        .write_i     (write_i[s]),
        .write_addr_i(write_addr_i[s][ADDR_W-1:0]),
        .write_data_i(write_data_i[s][WIDTH-1:0]),
        .read_i      (read_i[s]),
        .read_addr_i (read_addr_i[s][ADDR_W-1:0]),
        .read_data_o (read_data_o[s][WIDTH-1:0])
    );

    if (WIDTH < MAX_WIDTH) begin : g_pad
      assign read_data_o[s][MAX_WIDTH-1:WIDTH] = '0;
    end
  end

endmodule
