module fbp_graph_walker_table
  import fbp_pkg::*;
#(
    parameter type table_flit_t = fbp_table_flit_t,
    parameter int unsigned LANE_COUNT = LANES,
    parameter int unsigned BANK_COUNT = BANKS,
    localparam int unsigned BankW = $clog2(BANK_COUNT),
    localparam int unsigned QuotientW = $clog2(history_entries(BANK_COUNT)) + 1,
    // the walker passes its own lane type, which decodes what is written here
    parameter type lane_store_t = struct packed {
      logic [QuotientW-1:0]  quotient;
      logic [BankW-1:0]      key;
      logic [DET_W-1:0]      det;
      logic                  valid;
      logic                  keep;
      logic                  first;
      logic [LOOKBACK_W-1:0] back;
      logic [MECH_W-1:0]     mech;
    },
    localparam int unsigned PhaseSlots = 1 << PHASE_W,
    localparam int unsigned BeatAddrW = PROFILE_W + PHASE_W + BEAT_W,
    localparam int unsigned PriorAddrW = PROFILE_W + PHASE_W,
    localparam int unsigned PriorWordW = PRIORS_PER_WORD * PRIOR_W
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        table_valid_i,
    output logic        table_ready_o,
    input  table_flit_t table_flit_i,
    output logic        fence_ack_o,

    // headers, read by the layout and the initialisation
    output fbp_slot_header_t [PROFILES-1:0]                                      slot_header_o,
    output logic             [PROFILES-1:0][PhaseSlots-1:0][               15:0] phase_mechs_o,
    output logic             [PROFILES-1:0][PhaseSlots-1:0][           BEAT_W:0] phase_beats_o,
    output logic             [PROFILES-1:0][PhaseSlots-1:0][BEATS_PER_SLICE-1:0] phase_continued_o,

    // beat and prior reads
    input  logic                                         beat_read_i,
    input  logic        [  BeatAddrW-1:0]                beat_read_addr_i,
    output lane_store_t [ LANE_COUNT-1:0]                beat_lanes_o,
    input  logic                                         prior_read_i,
    input  logic        [ PriorAddrW-1:0]                prior_addr_i,
    output logic        [PRIOR_WORDS-1:0][PriorWordW-1:0] prior_words_o
);

  localparam int unsigned Lanes = LANE_COUNT;
  localparam int unsigned Banks = BANK_COUNT;
  localparam int unsigned Profiles = PROFILES;
  localparam int unsigned Phases = PHASES;
  // the table's beat words keep the package's layout, and the columns past the lanes of
  // the build are not stored
  localparam int unsigned BeatWords = LANES / LANES_PER_WORD;
  localparam int unsigned LaneWords = Lanes / LANES_PER_WORD;
  localparam int unsigned ColumnW = $clog2(BeatWords);
  localparam int unsigned Lookbacks = 1 << LOOKBACK_W;
  localparam int unsigned MechQuotientW = $clog2(((1 << MECH_W) - 1) / Banks + 1);
  localparam int unsigned LaneStoreW = $bits(lane_store_t);

  // 289 back as a bank and a whole number of bank rows, for every lookback
  typedef logic [Lookbacks-1:0][BankW-1:0] back_keys_t;
  typedef logic [Lookbacks-1:0][QuotientW-1:0] back_rows_t;

  function automatic back_keys_t back_keys();
    back_keys_t keys;
    for (int unsigned b = 0; b < Lookbacks; b++) begin
      keys[b] = BankW'(slot_bank_offset(b, Banks));
    end
    return keys;
  endfunction

  function automatic back_rows_t back_rows();
    back_rows_t rows;
    for (int unsigned b = 0; b < Lookbacks; b++) begin
      rows[b] = QuotientW'(slot_entry_offset(b, Banks));
    end
    return rows;
  endfunction

  localparam back_keys_t BackKeys = back_keys();
  localparam back_rows_t BackRows = back_rows();

  // The reserved bits of a lane word are not stored. The key and quotient of
  // mech - 289 back are formed here on the write path, so that the lane decode only
  // selects them: mech is reduced by compare and subtract, the lookback's part is a
  // constant, and one borrow joins the two.
  function automatic lane_store_t pack_lane(logic [LANE_WORD_W-1:0] word);
    /* verilator lint_off UNUSEDSIGNAL */
    fbp_lane_t lane;
    /* verilator lint_on UNUSEDSIGNAL */
    lane_store_t stored;
    logic [MECH_W-1:0] remainder;
    logic [MechQuotientW-1:0] whole;
    logic borrow;
    lane = fbp_lane_t'(word);
    remainder = lane.mech;
    for (int j = MechQuotientW - 1; j >= 0; j--) begin
      whole[j] = 32'(remainder) >= (Banks << j);
      if (whole[j]) remainder = remainder - MECH_W'(Banks << j);
    end
    borrow = remainder < MECH_W'(BackKeys[lane.back]);
    stored.key = BankW'(remainder) - BackKeys[lane.back] + (borrow ? BankW'(Banks) : '0);
    stored.quotient = QuotientW'(whole) - BackRows[lane.back] - QuotientW'(borrow);
    stored.det = lane.det;
    stored.valid = lane.valid;
    stored.keep = lane.keep;
    stored.first = lane.first;
    stored.back = lane.back;
    stored.mech = lane.mech;
    return stored;
  endfunction

  // Every table flit is registered as it enters, so that no logic of the replica hangs on
  // the ports. Ready is high in every cycle after reset, so the register needs no stall.
  logic ready_q;
  logic table_valid_q;
  table_flit_t table_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      table_valid_q <= 1'b0;
    end else begin
      ready_q       <= 1'b1;
      table_valid_q <= table_valid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    table_flit_q <= table_flit_i;
  end

  // table writes, the read ports of the replica never contend with them
  fbp_table_kind_e table_kind;
  logic table_fire;
  logic phase_ok;
  logic fence_q;

  assign table_kind = table_flit_q.kind;
  assign table_fire = table_valid_q;
  assign phase_ok   = 32'(table_flit_q.phase) < Phases;

  // The acknowledgement leaves its register two cycles after the fence is accepted, which
  // is the first cycle in which a read sees a beat accepted in the cycle before the fence.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= table_fire && table_kind == TABLE_FENCE;
    end
  end

  assign table_ready_o = ready_q;
  assign fence_ack_o   = fence_q;

  // the engine takes only the mechanism and beat counts and the continued flags of a phase header
  /* verilator lint_off UNUSEDSIGNAL */
  fbp_phase_header_t table_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_W:0] header_beats;
  logic [BEATS_PER_SLICE-1:0] header_continued;

  assign table_header = fbp_phase_header_t'(table_flit_q.data);
  assign header_beats = (table_header.beats > 8'(IMAGE_BEATS)) ? (BEAT_W + 1)'(IMAGE_BEATS)
                                                               : table_header.beats[BEAT_W:0];

  // The store refuses a continued flag on the last beat of a phase. It is dropped here as
  // well, so that no check can run into the next slice.
  always_comb begin
    for (int b = 0; b < BEATS_PER_SLICE; b++) begin
      header_continued[b] = table_header.continued[b] && (b + 1) < 32'(header_beats);
    end
  end

  // the phase tables cover every value of the phase field, so that no read leaves them
  fbp_slot_header_t slot_header_q[Profiles];
  logic [15:0] phase_mechs_q[Profiles][PhaseSlots];
  logic [BEAT_W:0] phase_beats_q[Profiles][PhaseSlots];
  logic [BEATS_PER_SLICE-1:0] phase_continued_q[Profiles][PhaseSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < Profiles; p++) begin
        slot_header_q[p] <= '0;
        for (int f = 0; f < PhaseSlots; f++) begin
          phase_mechs_q[p][f] <= '0;
          phase_beats_q[p][f] <= '0;
          phase_continued_q[p][f] <= '0;
        end
      end
    end else if (table_fire) begin
      if (table_kind == TABLE_SLOT_HEADER) begin
        slot_header_q[table_flit_q.profile] <= fbp_slot_header_t'(table_flit_q.data);
      end
      if (table_kind == TABLE_PHASE_HEADER && phase_ok) begin
        phase_mechs_q[table_flit_q.profile][table_flit_q.phase] <= table_header.mechanisms;
        phase_beats_q[table_flit_q.profile][table_flit_q.phase] <= header_beats;
        phase_continued_q[table_flit_q.profile][table_flit_q.phase] <= header_continued;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < Profiles; p++) begin
      slot_header_o[p] = slot_header_q[p];
      for (int f = 0; f < PhaseSlots; f++) begin
        phase_mechs_o[p][f] = phase_mechs_q[p][f];
        phase_beats_o[p][f] = phase_beats_q[p][f];
        phase_continued_o[p][f] = phase_continued_q[p][f];
      end
    end
  end

  // beat writes, lanes registered with their keys and quotients
  logic beat_write;
  logic write_q;
  logic [BeatAddrW-1:0] write_addr_q;
  logic [ColumnW-1:0] write_column_q;
  logic [2*LaneStoreW-1:0] write_data_q;

  assign beat_write = table_fire && table_kind == TABLE_BEATS && phase_ok
      && table_flit_q.index < TABLE_INDEX_W'(IMAGE_BEATS * BeatWords);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= beat_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_write) begin
      write_addr_q <= {
        table_flit_q.profile, table_flit_q.phase, table_flit_q.index[ColumnW+:BEAT_W]
      };
      write_column_q <= table_flit_q.index[ColumnW-1:0];
      write_data_q <= {
        pack_lane(table_flit_q.data[2*LANE_WORD_W-1:LANE_WORD_W]),
        pack_lane(table_flit_q.data[LANE_WORD_W-1:0])
      };
    end
  end

  // beat tables, one RAM per word column because the RAMs have no write mask
  logic [LaneWords-1:0][2*LaneStoreW-1:0] beat_words;

  for (genvar c = 0; c < LaneWords; c++) begin : g_beat_ram
    logic write;
    assign write = write_q && 32'(write_column_q) == c;

    fbp_ram_1r1w #(
        .WIDTH(2 * LaneStoreW),
        .DEPTH(1 << BeatAddrW)
    ) u_ram (
        .clk_i       (clk_i),
        .write_i     (write),
        .write_addr_i(write_addr_q),
        .write_data_i(write_data_q),
        .read_i      (beat_read_i),
        .read_addr_i (beat_read_addr_i),
        .read_data_o (beat_words[c])
    );
  end

  assign beat_lanes_o = beat_words;

  // prior tables, one RAM per word column
  for (genvar c = 0; c < PRIOR_WORDS; c++) begin : g_prior_ram
    logic write;
    assign write = table_fire && table_kind == TABLE_PRIORS && phase_ok
        && 32'(table_flit_q.index) == c;

    fbp_ram_1r1w #(
        .WIDTH(PriorWordW),
        .DEPTH(1 << PriorAddrW)
    ) u_ram (
        .clk_i       (clk_i),
        .write_i     (write),
        .write_addr_i({table_flit_q.profile, table_flit_q.phase}),
        .write_data_i(table_flit_q.data[PriorWordW-1:0]),
        .read_i      (prior_read_i),
        .read_addr_i (prior_addr_i),
        .read_data_o (prior_words_o[c])
    );
  end

`ifndef SYNTHESIS
  initial begin
    if (Lanes > LANES || Lanes % LANES_PER_WORD != 0) begin
      $fatal(1, "fbp_graph_walker_table: lane count out of range");
    end
    // the quotient holds every mechanism field less every lookback
    if (Banks >= (1 << MECH_W) || MechQuotientW >= QuotientW
        || ((1 << MECH_W) - 1) / Banks >= (1 << (QuotientW - 1))
        || slot_entry_offset(Lookbacks - 1, Banks) + 1 > (1 << (QuotientW - 1))) begin
      $fatal(1, "fbp_graph_walker_table: bank count out of range");
    end
  end

  // a phase may hold up to IMAGE_BEATS beats in the table, but the store activates none
  // of more than BEATS_PER_SLICE, so no running window has one
  beat_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_fire && table_kind == TABLE_BEATS
      |-> table_flit_q.index < TABLE_INDEX_W'(IMAGE_BEATS * BeatWords));
`endif

endmodule
