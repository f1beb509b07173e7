module fbp_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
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

  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned Kinds = 3;

  // register-file macros of the platform; a footprint is in units of 0.01 um2 and
  // includes the 2 um placement halo on every side, which favours few large tiles
  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0, 1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 46474;
      1: return 39552;
      default: return 20966;
    endcase
  endfunction

  function automatic int unsigned tiling_cost(int unsigned kind, int unsigned width,
                                              int unsigned depth);
    return ((width + macro_bits(kind) - 1) / macro_bits(kind)) *
        ((depth + macro_words(kind) - 1) / macro_words(kind)) * macro_footprint(kind);
  endfunction

  function automatic int unsigned cheapest_kind(int unsigned width, int unsigned depth);
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < Kinds; kind++) begin
      if (tiling_cost(kind, width, depth) < tiling_cost(best, width, depth)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = cheapest_kind(WIDTH, DEPTH);
  localparam int unsigned MacroWords = macro_words(Kind);
  localparam int unsigned MacroBits = macro_bits(Kind);
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned Columns = (WIDTH + MacroBits - 1) / MacroBits;
  localparam int unsigned Rows = (DEPTH + MacroWords - 1) / MacroWords;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned SelectRows = 1 << RowW;
  localparam int unsigned TileW = Columns * MacroBits;

  if (WIDTH * DEPTH <= FlopMaxBits) begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[write_addr_i] <= write_data_i;
      end
    end

    // read during write to the same address returns the old data
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_o <= memory_q[read_addr_i];
      end
    end

  end else begin : g_macros
    logic [     TileW-1:0]            write_data;
    logic [MacroAddrW-1:0]            write_word;
    logic [MacroAddrW-1:0]            read_word;
    logic [      RowW-1:0]            write_row;
    logic [      RowW-1:0]            read_row;
    // columns past WIDTH only pad the last tile and are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SelectRows-1:0][TileW-1:0] row_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_data = TileW'(write_data_i);

    if (Rows > 1) begin : g_split
      assign write_word = write_addr_i[MacroAddrW-1:0];
      assign read_word  = read_addr_i[MacroAddrW-1:0];
      assign write_row  = RowW'(write_addr_i >> MacroAddrW);
      assign read_row   = RowW'(read_addr_i >> MacroAddrW);
    end else begin : g_whole
      assign write_word = MacroAddrW'(write_addr_i);
      assign read_word  = MacroAddrW'(read_addr_i);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    // rows past the last tile row read as zero, so the select never leaves the array
    for (genvar r = Rows; r < SelectRows; r++) begin : g_empty_row
      assign row_data[r] = '0;
    end

    // tiles of one row share an address; only the addressed row is enabled
    for (genvar r = 0; r < Rows; r++) begin : g_tile_row
      for (genvar c = 0; c < Columns; c++) begin : g_tile
        fbp_ram_regfile #(
            .WORDS(MacroWords),
            .BITS (MacroBits)
        ) u_tile (
            .clk_i       (clk_i),
            .write_i     (write_i && write_row == RowW'(r)),
            .write_addr_i(write_word),
            .write_data_i(write_data[c*MacroBits+:MacroBits]),
            .read_i      (read_i && read_row == RowW'(r)),
            .read_addr_i (read_word),
            .read_data_o (row_data[r][c*MacroBits+:MacroBits])
        );
      end
    end

    // the tiles hold their output between reads, so the row select does too
    if (Rows > 1) begin : g_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (read_i) begin
          read_row_q <= read_row;
        end
      end

      assign read_data_o = row_data[read_row_q][WIDTH-1:0];
    end else begin : g_single
      assign read_data_o = row_data[0][WIDTH-1:0];
    end
  end

`ifndef SYNTHESIS
  // the wrapper has no reset, so its checks start after the first clock edge, when the
  // users' reset has taken hold even if it was low from time zero
  /* verilator lint_off PROCASSINIT */
  logic checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) checks_on <= 1'b1;

  write_in_range_a :
  assert property (@(posedge clk_i) checks_on && write_i |-> 32'(write_addr_i) < DEPTH);
  read_in_range_a :
  assert property (@(posedge clk_i) checks_on && read_i |-> 32'(read_addr_i) < DEPTH);
`endif

endmodule
