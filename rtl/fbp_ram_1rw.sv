module fbp_ram_1rw #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    output logic [ WIDTH-1:0] read_data_o
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned Kinds = 5;

  // single-port macros of the platform; a footprint is in units of 0.01 um2 and
  // includes the 2 um placement halo on every side, which favours few large tiles
  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 256;
      2: return 256;
      3: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      2: return 32;
      3: return 128;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 53043;
      1: return 95312;
      2: return 56856;
      3: return 182336;
      default: return 415070;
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

    // a write cycle leaves the read data unchanged
    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_i) begin
          memory_q[addr_i] <= write_data_i;
        end else begin
          read_data_o <= memory_q[addr_i];
        end
      end
    end

  end else begin : g_macros
    logic [     TileW-1:0]            write_data;
    logic [MacroAddrW-1:0]            word;
    logic [      RowW-1:0]            row;
    // columns past WIDTH only pad the last tile and are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SelectRows-1:0][TileW-1:0] row_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write_data = TileW'(write_data_i);

    if (Rows > 1) begin : g_split
      assign word = addr_i[MacroAddrW-1:0];
      assign row  = RowW'(addr_i >> MacroAddrW);
    end else begin : g_whole
      assign word = MacroAddrW'(addr_i);
      assign row  = '0;
    end

    // rows past the last tile row read as zero, so the select never leaves the array
    for (genvar r = Rows; r < SelectRows; r++) begin : g_empty_row
      assign row_data[r] = '0;
    end

    // tiles of one row share an address; only the addressed row is enabled
    for (genvar r = 0; r < Rows; r++) begin : g_tile_row
      for (genvar c = 0; c < Columns; c++) begin : g_tile
        fbp_ram_sram #(
            .WORDS(MacroWords),
            .BITS (MacroBits)
        ) u_tile (
            .clk_i       (clk_i),
            .enable_i    (enable_i && row == RowW'(r)),
            .write_i     (write_i),
            .addr_i      (word),
            .write_data_i(write_data[c*MacroBits+:MacroBits]),
            .read_data_o (row_data[r][c*MacroBits+:MacroBits])
        );
      end
    end

    // the tiles keep their output through writes and idle cycles, so the row select does too
    if (Rows > 1) begin : g_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (enable_i && !write_i) begin
          read_row_q <= row;
        end
      end

      assign read_data_o = row_data[read_row_q][WIDTH-1:0];
    end else begin : g_single
      assign read_data_o = row_data[0][WIDTH-1:0];
    end
  end

`ifndef SYNTHESIS
  // the wrapper has no reset, so its check starts after the first clock edge, when the
  // users' reset has taken hold even if it was low from time zero
  /* verilator lint_off PROCASSINIT */
  logic checks_on = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) checks_on <= 1'b1;

  addr_in_range_a :
  assert property (@(posedge clk_i) checks_on && enable_i |-> 32'(addr_i) < DEPTH);
`endif

endmodule
