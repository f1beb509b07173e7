module fbp_det_former_table #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type table_flit_t = fbp_pkg::fbp_table_flit_t,
    localparam int unsigned GROUP_DETS = 4,
    localparam int unsigned GROUPS = fbp_pkg::DETS_PER_ROUND / GROUP_DETS,
    localparam int unsigned TERM_W = $bits(fbp_pkg::fbp_det_term_t),
    localparam int unsigned GROUP_DATA_W = GROUP_DETS * fbp_pkg::DET_TERMS * TERM_W,
    localparam int unsigned HEADERS = fbp_pkg::PROFILES * fbp_pkg::PHASES,
    localparam int unsigned DEF_DEPTH = HEADERS * GROUPS,
    localparam int unsigned DEF_ADDR_W = $clog2(DEF_DEPTH),
    localparam int unsigned PHASE_COUNT_W = 4,
    localparam int unsigned CHECK_COUNT_W = $clog2(fbp_pkg::CHECKS_PER_ROUND + 1),
    localparam int unsigned DET_COUNT_W = $clog2(fbp_pkg::DETS_PER_ROUND + 1)
) (
    input  logic                                                   clk_i,
    // rst_ni also gates the assertions, which verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                   table_valid_i,
    output logic                                                   table_ready_o,
    input  table_flit_t                                            table_flit_i,
    output logic                                                   fence_ack_o,
    input  logic                                                   read_i,
    input  logic        [       DEF_ADDR_W-1:0]                    read_addr_i,
    output logic        [     GROUP_DATA_W-1:0]                    read_data_o,
    output logic        [fbp_pkg::PROFILES-1:0][PHASE_COUNT_W-1:0] phases_o,
    output logic        [          HEADERS-1:0][CHECK_COUNT_W-1:0] checks_o,
    output logic        [          HEADERS-1:0][  DET_COUNT_W-1:0] detectors_o
);

  localparam int unsigned WORD_W = fbp_pkg::TABLE_DATA_W;
  localparam int unsigned DET_WORDS = fbp_pkg::WORDS_PER_DET;
  localparam int unsigned BANKS = GROUP_DETS * DET_WORDS;
  localparam int unsigned BANK_IDX_W = $clog2(BANKS);
  localparam int unsigned TABLE_WORDS = fbp_pkg::DETS_PER_ROUND * DET_WORDS;
  localparam int unsigned HEADER_W = $clog2(HEADERS);
  localparam int unsigned INDEX_W = $clog2(TABLE_WORDS);
  localparam int unsigned HEADER_FIELD_W = 16;

  // index / 3 as (index * 171) >> 9, exact below 512
  localparam int unsigned THIRD_MUL = 171;
  localparam int unsigned THIRD_SHIFT = 9;
  localparam int unsigned SCALED_W = INDEX_W + 8;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_DETECTORS,
    OP_PHASE_HEADER,
    OP_SLOT_HEADER,
    OP_FENCE
  } op_e;

  logic                                  flit_valid_q;
  table_flit_t                           flit_q;
  logic                                  flit_advance;

  logic                                  write_valid_q;
  op_e                                   write_op_q;
  logic              [   BANK_IDX_W-1:0] write_bank_q;
  logic              [   DEF_ADDR_W-1:0] write_addr_q;
  logic              [       WORD_W-1:0] write_data_q;
  logic              [     HEADER_W-1:0] write_header_q;
  fbp_pkg::profile_t                     write_profile_q;
  logic                                  write_retire;
  logic                                  write_definition;

  op_e                                   decode_op;
  logic              [   BANK_IDX_W-1:0] decode_bank;
  logic              [   DEF_ADDR_W-1:0] decode_addr;
  logic              [     HEADER_W-1:0] decode_header;

  logic              [PHASE_COUNT_W-1:0] phases_q         [fbp_pkg::PROFILES];
  logic              [CHECK_COUNT_W-1:0] checks_q         [          HEADERS];
  logic              [  DET_COUNT_W-1:0] detectors_q      [          HEADERS];
  logic                                  fence_ack_q;

  // input register
  assign flit_advance  = flit_valid_q && (!write_valid_q || write_retire);
  assign table_ready_o = !flit_valid_q || flit_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
    end else if (table_ready_o) begin
      flit_valid_q <= table_valid_i;
    end
  end

  // detector and word of the index, divided on the way into the input register
  logic [fbp_pkg::DET_W-1:0] flit_detector;
  logic [               1:0] flit_word;
  logic [fbp_pkg::DET_W-1:0] flit_detector_q;
  logic [               1:0] flit_word_q;

  always_comb begin
    logic [ INDEX_W-1:0] index;
    logic [SCALED_W-1:0] scaled;

    index = INDEX_W'(table_flit_i.index);
    scaled = SCALED_W'(index) * SCALED_W'(THIRD_MUL);
    flit_detector = fbp_pkg::DET_W'(scaled >> THIRD_SHIFT);
    flit_word = 2'(index - INDEX_W'(flit_detector) * INDEX_W'(DET_WORDS));
  end

  always_ff @(posedge clk_i) begin
    if (table_ready_o && table_valid_i) begin
      flit_q          <= table_flit_i;
      flit_detector_q <= flit_detector;
      flit_word_q     <= flit_word;
    end
  end

  // decode
  always_comb begin
    logic                      phase_ok;
    logic                      index_ok;
    logic [fbp_pkg::DET_W-1:0] detector;
    logic [    BANK_IDX_W-1:0] bank;

    phase_ok = 32'(flit_q.phase) < fbp_pkg::PHASES;
    index_ok = 32'(flit_q.index) < TABLE_WORDS;
    detector = flit_detector_q;
    bank = BANK_IDX_W'(detector[1:0]) * BANK_IDX_W'(DET_WORDS) + BANK_IDX_W'(flit_word_q);

    decode_header = HEADER_W'(flit_q.profile) * HEADER_W'(fbp_pkg::PHASES) + HEADER_W'(flit_q.phase);
    decode_addr = DEF_ADDR_W'(decode_header) * DEF_ADDR_W'(GROUPS) +
        DEF_ADDR_W'(detector >> $clog2(GROUP_DETS));
    decode_bank = bank;

    unique case (flit_q.kind)
      fbp_pkg::TABLE_DETECTORS:    decode_op = (phase_ok && index_ok) ? OP_DETECTORS : OP_NONE;
      fbp_pkg::TABLE_PHASE_HEADER: decode_op = phase_ok ? OP_PHASE_HEADER : OP_NONE;
      fbp_pkg::TABLE_SLOT_HEADER:  decode_op = OP_SLOT_HEADER;
      fbp_pkg::TABLE_FENCE:        decode_op = OP_FENCE;
      default:                     decode_op = OP_NONE;
    endcase
  end

  // write register, definitions wait for a cycle without a read
  assign write_definition = write_valid_q && write_op_q == OP_DETECTORS && !read_i;
  assign write_retire = write_valid_q && (write_op_q != OP_DETECTORS || !read_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_op_q    <= OP_NONE;
    end else if (!write_valid_q || write_retire) begin
      write_valid_q <= flit_advance;
      write_op_q    <= decode_op;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_advance) begin
      write_bank_q    <= decode_bank;
      write_addr_q    <= decode_addr;
      write_data_q    <= flit_q.data;
      write_header_q  <= decode_header;
      write_profile_q <= flit_q.profile;
    end
  end

  // header tables
  function automatic logic [HEADER_FIELD_W-1:0] clamp(logic [HEADER_FIELD_W-1:0] value,
                                                      int unsigned limit);
    return (32'(value) > limit) ? HEADER_FIELD_W'(limit) : value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < fbp_pkg::PROFILES; p++) begin
        phases_q[p] <= '0;
      end
      for (int unsigned h = 0; h < HEADERS; h++) begin
        checks_q[h]    <= '0;
        detectors_q[h] <= '0;
      end
      fence_ack_q <= 1'b0;
    end else begin
      fence_ack_q <= write_retire && write_op_q == OP_FENCE;
      if (write_retire && write_op_q == OP_SLOT_HEADER) begin
        phases_q[write_profile_q] <= write_data_q[PHASE_COUNT_W-1:0];
      end
      if (write_retire && write_op_q == OP_PHASE_HEADER) begin
        checks_q[write_header_q] <= CHECK_COUNT_W'(clamp(
            write_data_q[HEADER_FIELD_W-1:0], fbp_pkg::CHECKS_PER_ROUND
        ));
        detectors_q[write_header_q] <= DET_COUNT_W'(clamp(
            write_data_q[2*HEADER_FIELD_W-1:HEADER_FIELD_W], fbp_pkg::DETS_PER_ROUND
        ));
      end
    end
  end

  assign fence_ack_o = fence_ack_q;

  for (genvar p = 0; p < fbp_pkg::PROFILES; p++) begin : g_phases
    assign phases_o[p] = phases_q[p];
  end

  for (genvar h = 0; h < HEADERS; h++) begin : g_headers
    assign checks_o[h]    = checks_q[h];
    assign detectors_o[h] = detectors_q[h];
  end

  // definition banks, bank 3 j + w holds word w of detector j of each group
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_write;

    assign bank_write = write_definition && write_bank_q == BANK_IDX_W'(b);

    fbp_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(DEF_DEPTH)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (read_i || bank_write),
        .write_i     (bank_write),
        .addr_i      (read_i ? read_addr_i : write_addr_q),
        .write_data_i(write_data_q),
        .read_data_o (read_data_o[b*WORD_W+:WORD_W])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.patches >= 1 && CFG.patches <= fbp_pkg::MAX_PATCHES)
    else $fatal(1, "patch count out of range");
    assert (BANKS * WORD_W == GROUP_DATA_W)
    else $fatal(1, "definition banks do not cover a group");
  end

  table_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_valid_i && !table_ready_o |=> table_valid_i && $stable(
      table_flit_i
  ));

  no_write_under_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !write_definition);

  write_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_definition |-> 32'(write_bank_q) < BANKS && 32'(write_addr_q) < DEF_DEPTH);
`endif

endmodule
