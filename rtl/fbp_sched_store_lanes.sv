module fbp_sched_store_lanes
  import fbp_pkg::*;
#(
    localparam int unsigned LANE_WORDS = BEATS_PER_SLICE * LANES / LANES_PER_WORD,
    localparam int unsigned LANE_INDEX_W = $clog2(LANE_WORDS),
    localparam int unsigned GROUP_W = $clog2(PROFILES * PHASES),
    localparam int unsigned PHASE_SLOTS = 1 << PHASE_W,
    localparam int unsigned BEAT_SLOTS = 1 << BEAT_W,
    localparam int unsigned COUNT_W = 16,
    localparam int unsigned LANE_RAM_ADDR_W = $clog2(PROFILES * PHASES * LANE_WORDS)
) (
    input logic clk_i,
    input logic rst_ni,

    // lane table writes
    input logic                           write_i,
    input logic      [       GROUP_W-1:0] write_group_i,
    input logic      [  LANE_INDEX_W-1:0] write_index_i,
    input fbp_lane_t [LANES_PER_WORD-1:0] write_lanes_i,

    // scan of the slot's lane words
    input logic                         read_i,
    input logic   [LANE_RAM_ADDR_W-1:0] read_addr_i,
    input phase_t                       lane_phase_i,
    input logic   [   LANE_INDEX_W-1:0] lane_word_i,
    input logic                         s1_valid_i,
    input logic                         s2_valid_i,
    input logic                         s3_valid_i,
    input logic   [     BEAT_SLOTS-1:0] view_continued_i[PHASE_SLOTS],
    input logic   [        COUNT_W-1:0] view_dets_i     [PHASE_SLOTS],
    input logic   [        COUNT_W-1:0] view_mechs_i    [PHASE_SLOTS],
    input phase_t                       earlier_i       [PHASE_SLOTS][1<<LOOKBACK_W],

    output logic bank_fault_o,
    output logic range_fault_o,
    output logic lookback_fault_o,
    output logic layout_fault_o,
    output logic limit_fault_o
);

  localparam int unsigned LANE_RAM_DEPTH = PROFILES * PHASES * LANE_WORDS;
  localparam int unsigned BEAT_WORD_W = $clog2(LANES / LANES_PER_WORD);
  localparam int unsigned MAX_CHECK_LANES = 12;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned LANE_COUNT_W = $clog2(BEATS_PER_SLICE * LANES + 1);

  typedef struct packed {
    logic [DET_W-1:0]      det;
    logic                  valid;
    logic                  first;
    logic [LOOKBACK_W-1:0] back;
    logic [MECH_W-1:0]     mech;
  } lane_entry_t;

  typedef struct packed {
    logic limit;
    logic layout;
    logic lookback;
    logic range;
    logic bank;
  } lane_faults_t;

  // bank moves of a lookback, 289 back mod 160
  function automatic logic [(1<<LOOKBACK_W)-1:0][BANK_W-1:0] lookback_shifts();
    logic [(1<<LOOKBACK_W)-1:0][BANK_W-1:0] shifts;
    shifts = '0;
    for (int k = 0; k <= MAX_LOOKBACK; k++) begin
      shifts[k] = BANK_W'(slot_bank_offset(k, BANKS));
    end
    return shifts;
  endfunction

  localparam logic [(1<<LOOKBACK_W)-1:0][BANK_W-1:0] LOOKBACK_SHIFT = lookback_shifts();

  // mech mod 160 over the whole field, so that a mech past the mechanisms still gets its key
  function automatic logic [BANK_W-1:0] bank_residue(logic [MECH_W-1:0] mech);
    if (mech >= MECH_W'(3 * BANKS)) begin
      return BANK_W'(mech - MECH_W'(3 * BANKS));
    end else if (mech >= MECH_W'(2 * BANKS)) begin
      return BANK_W'(mech - MECH_W'(2 * BANKS));
    end else if (mech >= MECH_W'(BANKS)) begin
      return BANK_W'(mech - MECH_W'(BANKS));
    end
    return BANK_W'(mech);
  endfunction

  // (mech - 289 back) mod 160, equal for two lanes exactly when they share a bank in any slot
  function automatic logic [BANK_W-1:0] bank_key(logic [BANK_W-1:0] residue,
                                                 logic [LOOKBACK_W-1:0] back);
    logic [BANK_W:0] difference;
    difference = {1'b0, residue} - {1'b0, LOOKBACK_SHIFT[back]};
    if (difference[BANK_W]) begin
      difference = difference + (BANK_W + 1)'(BANKS);
    end
    return difference[BANK_W-1:0];
  endfunction

  // lane table, only the fields the checks read
  lane_entry_t [ LANES_PER_WORD-1:0] write_entries;
  logic                              lane_write_q;
  logic        [LANE_RAM_ADDR_W-1:0] lane_write_addr_q;
  lane_entry_t [ LANES_PER_WORD-1:0] lane_write_data_q;
  lane_entry_t [ LANES_PER_WORD-1:0] read_data;

  always_comb begin
    for (int k = 0; k < LANES_PER_WORD; k++) begin
      write_entries[k].det   = write_lanes_i[k].det;
      write_entries[k].valid = write_lanes_i[k].valid;
      write_entries[k].first = write_lanes_i[k].first;
      write_entries[k].back  = write_lanes_i[k].back;
      write_entries[k].mech  = write_lanes_i[k].mech;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_write_q <= 1'b0;
    end else begin
      lane_write_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_write_addr_q <= LANE_RAM_ADDR_W'(write_group_i) * LANE_RAM_ADDR_W'(LANE_WORDS)
        + LANE_RAM_ADDR_W'(write_index_i);
    lane_write_data_q <= write_entries;
  end

  fbp_ram_1r1w #(
      .WIDTH($bits(lane_entry_t) * LANES_PER_WORD),
      .DEPTH(LANE_RAM_DEPTH)
  ) u_lane_ram (
      .clk_i       (clk_i),
      .write_i     (lane_write_q),
      .write_addr_i(lane_write_addr_q),
      .write_data_i(lane_write_data_q),
      .read_i      (read_i),
      .read_addr_i (read_addr_i),
      .read_data_o (read_data)
  );

  // lane stage 1: the phases the lanes read
  logic [BEAT_W-1:0] lane_beat;
  logic              lane_continued;
  logic              lane_follows;

  assign lane_beat = lane_word_i[LANE_INDEX_W-1:BEAT_WORD_W];
  assign lane_continued = view_continued_i[lane_phase_i][lane_beat];
  assign lane_follows = lane_beat != '0 && view_continued_i[lane_phase_i][lane_beat-1'b1];

  phase_t                           lane_s1_phase_q;
  logic                             lane_s1_first_word_q;
  logic                             lane_s1_last_word_q;
  logic                             lane_s1_phase_start_q;
  logic                             lane_s1_continued_q;
  logic                             lane_s1_follows_q;
  lane_entry_t [LANES_PER_WORD-1:0] lane_s2_q;
  phase_t      [LANES_PER_WORD-1:0] lane_s2_read_phase_q;
  phase_t                           lane_s2_phase_q;
  logic                             lane_s2_first_word_q;
  logic                             lane_s2_last_word_q;
  logic                             lane_s2_phase_start_q;
  logic                             lane_s2_continued_q;
  logic                             lane_s2_follows_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      lane_s1_phase_q <= lane_phase_i;
      lane_s1_first_word_q <= lane_word_i[BEAT_WORD_W-1:0] == '0;
      lane_s1_last_word_q <= lane_word_i[BEAT_WORD_W-1:0] == '1;
      lane_s1_phase_start_q <= lane_word_i == '0;
      lane_s1_continued_q <= lane_continued;
      lane_s1_follows_q <= lane_follows;
    end
    if (s1_valid_i) begin
      lane_s2_q <= read_data;
      lane_s2_phase_q <= lane_s1_phase_q;
      lane_s2_first_word_q <= lane_s1_first_word_q;
      lane_s2_last_word_q <= lane_s1_last_word_q;
      lane_s2_phase_start_q <= lane_s1_phase_start_q;
      lane_s2_continued_q <= lane_s1_continued_q;
      lane_s2_follows_q <= lane_s1_follows_q;
      for (int k = 0; k < LANES_PER_WORD; k++) begin
        lane_s2_read_phase_q[k] <= earlier_i[lane_s1_phase_q][read_data[k].back];
      end
    end
  end

  // lane stage 2: bank keys
  lane_entry_t [LANES_PER_WORD-1:0] lane_s3_q;
  logic        [        BANK_W-1:0] lane_s3_key_q         [LANES_PER_WORD];
  phase_t      [LANES_PER_WORD-1:0] lane_s3_read_phase_q;
  phase_t                           lane_s3_phase_q;
  logic                             lane_s3_first_word_q;
  logic                             lane_s3_last_word_q;
  logic                             lane_s3_phase_start_q;
  logic                             lane_s3_continued_q;
  logic                             lane_s3_follows_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_i) begin
      lane_s3_q <= lane_s2_q;
      lane_s3_read_phase_q <= lane_s2_read_phase_q;
      lane_s3_phase_q <= lane_s2_phase_q;
      lane_s3_first_word_q <= lane_s2_first_word_q;
      lane_s3_last_word_q <= lane_s2_last_word_q;
      lane_s3_phase_start_q <= lane_s2_phase_start_q;
      lane_s3_continued_q <= lane_s2_continued_q;
      lane_s3_follows_q <= lane_s2_follows_q;
      for (int k = 0; k < LANES_PER_WORD; k++) begin
        lane_s3_key_q[k] <= bank_key(bank_residue(lane_s2_q[k].mech), lane_s2_q[k].back);
      end
    end
  end

  // lane stage 3: ranges, layout and bank use within the beat
  // widened to every value of a key, so that no read leaves it
  localparam int unsigned KEY_SPAN = 1 << BANK_W;

  logic         [    KEY_SPAN-1:0] bank_used_q;
  logic         [       RUN_W-1:0] run_q;
  logic                            gap_q;
  logic         [  (1<<DET_W)-1:0] det_seen_q;
  logic         [       DET_W-1:0] check_det_q;
  logic         [LANE_COUNT_W-1:0] lane_count_q;
  logic         [    KEY_SPAN-1:0] bank_used;
  logic         [       RUN_W-1:0] run;
  logic                            gap;
  logic         [  (1<<DET_W)-1:0] det_seen;
  logic         [       DET_W-1:0] check_det;
  logic         [LANE_COUNT_W-1:0] lane_count;
  logic                            split;
  lane_faults_t                    faults;

  always_comb begin
    faults = '0;
    split = lane_s3_first_word_q && lane_s3_follows_q;
    bank_used = bank_used_q;
    run = lane_s3_first_word_q && !lane_s3_follows_q ? '0 : run_q;
    gap = lane_s3_first_word_q ? 1'b0 : gap_q;
    det_seen = lane_s3_phase_start_q ? '0 : det_seen_q;
    check_det = check_det_q;
    lane_count = lane_s3_phase_start_q ? '0 : lane_count_q;

    // lane 0 after a continued beat carries on the open check
    if (split && !(lane_s3_q[0].valid && !lane_s3_q[0].first && lane_s3_q[0].det == check_det_q))
    begin
      faults.layout = 1'b1;
    end
    if (lane_s3_last_word_q && lane_s3_continued_q && !lane_s3_q[LANES_PER_WORD-1].valid) begin
      faults.layout = 1'b1;
    end

    for (int k = 0; k < LANES_PER_WORD; k++) begin
      lane_entry_t lane;
      logic eligible;
      lane = lane_s3_q[k];
      eligible = lane.valid && lane.back <= LOOKBACK_W'(MAX_LOOKBACK);
      if (lane.valid) begin
        lane_count = lane_count + 1'b1;
        if (gap || (k == 0 && lane_s3_first_word_q && !split && !lane.first)) begin
          faults.layout = 1'b1;
        end
        if (lane.first) begin
          run = RUN_W'(1);
          check_det = lane.det;

          // a detector owns at most one check of its phase
          if (det_seen[lane.det]) begin
            faults.layout = 1'b1;
          end
          det_seen[lane.det] = 1'b1;
        end else if (run != '1) begin
          run = run + 1'b1;
        end
        if (run > RUN_W'(MAX_CHECK_LANES)) begin
          faults.layout = 1'b1;
        end
        if (COUNT_W'(lane.det) >= view_dets_i[lane_s3_phase_q]) begin
          faults.range = 1'b1;
        end
        if (!eligible) begin
          faults.lookback = 1'b1;
        end
      end else begin
        gap = 1'b1;
      end
      if (eligible) begin
        if (COUNT_W'(lane.mech) >= view_mechs_i[lane_s3_read_phase_q[k]]) begin
          faults.range = 1'b1;
        end
        if (bank_used[lane_s3_key_q[k]]) begin
          faults.bank = 1'b1;
        end
        bank_used[lane_s3_key_q[k]] = 1'b1;
      end
    end
    if (lane_count > LANE_COUNT_W'(EDGES_PER_ROUND)) begin
      faults.limit = 1'b1;
    end
    if (!s3_valid_i) begin
      faults = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_used_q <= '0;
      run_q <= '0;
      gap_q <= 1'b0;
      det_seen_q <= '0;
      check_det_q <= '0;
      lane_count_q <= '0;
    end else if (s3_valid_i) begin
      // cleared after the last word of a beat rather than at the first, which keeps the wide
      // clear off the path through the key select
      bank_used_q <= lane_s3_last_word_q ? '0 : bank_used;
      run_q <= run;
      gap_q <= gap;
      det_seen_q <= det_seen;
      check_det_q <= check_det;
      lane_count_q <= lane_count;
    end
  end


  assign bank_fault_o = faults.bank;
  assign range_fault_o = faults.range;
  assign lookback_fault_o = faults.lookback;
  assign layout_fault_o = faults.layout;
  assign limit_fault_o = faults.limit;

`ifndef SYNTHESIS
  bank_mask_empty_at_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_i && lane_s3_first_word_q |-> bank_used_q == '0);
`endif

endmodule
