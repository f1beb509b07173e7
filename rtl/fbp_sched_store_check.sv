module fbp_sched_store_check
  import fbp_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // the table sizes are fixed by the package, CFG is taken for uniformity
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned CODE_W = 4,
    localparam int unsigned PHASE_COUNT_W = PHASE_W + 1,
    localparam int unsigned WRITE_INDEX_W = $clog2(BEATS_PER_SLICE * LANES / LANES_PER_WORD)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                write_valid_i,
    input fbp_table_kind_e                     write_kind_i,
    input profile_t                            write_slot_i,
    input phase_t                              write_phase_i,
    input logic            [WRITE_INDEX_W-1:0] write_index_i,
    input logic            [ TABLE_DATA_W-1:0] write_data_i,

    input logic     clear_valid_i,
    input profile_t clear_slot_i,

    input  logic                  start_i,
    input  profile_t              start_slot_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic     [CODE_W-1:0] code_o,

    output logic [PROFILES-1:0][PHASE_COUNT_W-1:0] slot_phases_o
);

  localparam int unsigned GROUPS = PROFILES * PHASES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned WORDS_PER_BEAT = LANES / LANES_PER_WORD;
  localparam int unsigned BEAT_WORD_W = $clog2(WORDS_PER_BEAT);
  localparam int unsigned LANE_WORDS = BEATS_PER_SLICE * WORDS_PER_BEAT;
  localparam int unsigned LANE_INDEX_W = $clog2(LANE_WORDS);
  localparam int unsigned TERM_WORDS = DETS_PER_ROUND * WORDS_PER_DET;
  localparam int unsigned TERM_INDEX_W = $clog2(TERM_WORDS);
  localparam int unsigned LANE_RAM_DEPTH = GROUPS * LANE_WORDS;
  localparam int unsigned TERM_RAM_DEPTH = GROUPS * TERM_WORDS;
  localparam int unsigned LANE_RAM_ADDR_W = $clog2(LANE_RAM_DEPTH);
  localparam int unsigned TERM_RAM_ADDR_W = $clog2(TERM_RAM_DEPTH);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned BEAT_COUNT_W = 8;
  localparam int unsigned MAX_CHECK_LANES = 12;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned PHASE_SLOTS = 1 << PHASE_W;
  localparam int unsigned LANE_COUNT_W = $clog2(BEATS_PER_SLICE * LANES + 1);
  localparam int unsigned BEAT_SLOTS = 1 << BEAT_W;

  localparam logic [CODE_W-1:0] CODE_NONE = 4'd0;
  localparam logic [CODE_W-1:0] CODE_BANK = 4'd1;
  localparam logic [CODE_W-1:0] CODE_RANGE = 4'd2;
  localparam logic [CODE_W-1:0] CODE_COUNT = 4'd3;
  localparam logic [CODE_W-1:0] CODE_LOOKBACK = 4'd4;
  localparam logic [CODE_W-1:0] CODE_LAYOUT = 4'd5;
  localparam logic [CODE_W-1:0] CODE_LIMIT = 4'd6;

  typedef struct packed {
    logic [DET_W-1:0]      det;
    logic                  valid;
    logic                  first;
    logic [LOOKBACK_W-1:0] back;
    logic [MECH_W-1:0]     mech;
  } lane_entry_t;

  typedef struct packed {
    logic                  valid;
    logic [LOOKBACK_W-1:0] offset;
    logic [CHECK_W-1:0]    check;
  } term_entry_t;

  typedef struct packed {
    logic limit;
    logic layout;
    logic lookback;
    logic count;
    logic range;
    logic bank;
  } faults_t;

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_SETUP,
    SCAN_RUN,
    SCAN_DRAIN,
    SCAN_DONE
  } scan_state_e;

  function automatic logic [GROUP_W-1:0] group_of(profile_t slot, phase_t phase);
    return GROUP_W'(slot) * GROUP_W'(PHASES) + GROUP_W'(phase);
  endfunction

  // phase read by a term or lane that reaches steps rounds back
  function automatic phase_t earlier_phase(phase_t phase, logic [LOOKBACK_W-1:0] steps,
                                           logic [PHASE_COUNT_W-1:0] phases);
    logic signed [PHASE_COUNT_W:0] value;
    value = $signed({2'b00, phase}) - $signed({2'b00, steps});
    for (int i = 0; i < MAX_LOOKBACK; i++) begin
      if (value < 0) begin
        value = value + $signed({1'b0, phases});
      end
    end
    return value[PHASE_W-1:0];
  endfunction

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

  // table copy writes
  // verilator lint_off UNUSEDSIGNAL
  // keep, the boundary rules and reserved bits take no part in the checks
  fbp_lane_t     [LANES_PER_WORD-1:0] write_lanes;
  fbp_det_term_t [TERMS_PER_WORD-1:0] write_terms;
  // verilator lint_on UNUSEDSIGNAL
  lane_entry_t   [LANES_PER_WORD-1:0] write_lane_entries;
  term_entry_t   [TERMS_PER_WORD-1:0] write_term_entries;
  logic          [       GROUP_W-1:0] write_group;

  assign write_lanes = write_data_i;
  assign write_terms = write_data_i;
  assign write_group = group_of(write_slot_i, write_phase_i);

  always_comb begin
    for (int k = 0; k < LANES_PER_WORD; k++) begin
      write_lane_entries[k].det   = write_lanes[k].det;
      write_lane_entries[k].valid = write_lanes[k].valid;
      write_lane_entries[k].first = write_lanes[k].first;
      write_lane_entries[k].back  = write_lanes[k].back;
      write_lane_entries[k].mech  = write_lanes[k].mech;
    end
    for (int k = 0; k < TERMS_PER_WORD; k++) begin
      write_term_entries[k].valid  = write_terms[k].valid;
      write_term_entries[k].offset = write_terms[k].offset;
      write_term_entries[k].check  = write_terms[k].check;
    end
  end

  logic                              lane_write_q;
  logic        [LANE_RAM_ADDR_W-1:0] lane_write_addr_q;
  lane_entry_t [ LANES_PER_WORD-1:0] lane_write_data_q;
  logic                              term_write_q;
  logic        [TERM_RAM_ADDR_W-1:0] term_write_addr_q;
  term_entry_t [ TERMS_PER_WORD-1:0] term_write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_write_q <= 1'b0;
      term_write_q <= 1'b0;
    end else begin
      lane_write_q <= write_valid_i && write_kind_i == TABLE_BEATS;
      term_write_q <= write_valid_i && write_kind_i == TABLE_DETECTORS;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_write_addr_q <= LANE_RAM_ADDR_W'(write_group) * LANE_RAM_ADDR_W'(LANE_WORDS)
        + LANE_RAM_ADDR_W'(write_index_i);
    lane_write_data_q <= write_lane_entries;
    term_write_addr_q <= TERM_RAM_ADDR_W'(write_group) * TERM_RAM_ADDR_W'(TERM_WORDS)
        + TERM_RAM_ADDR_W'(write_index_i);
    term_write_data_q <= write_term_entries;
  end

  // headers in flops, unwritten ones read as zero
  logic              [       PROFILES-1:0] slot_written_q;
  logic              [  PHASE_COUNT_W-1:0] slot_phases_q      [PROFILES];
  logic              [         PHASES-1:0] phase_written_q    [PROFILES];
  logic              [        COUNT_W-1:0] checks_q           [PROFILES] [PHASES];
  logic              [        COUNT_W-1:0] dets_q             [PROFILES] [PHASES];
  logic              [        COUNT_W-1:0] mechs_q            [PROFILES] [PHASES];
  logic              [   BEAT_COUNT_W-1:0] beats_q            [PROFILES] [PHASES];
  logic              [    IMAGE_BEATS-1:0] continued_q        [PROFILES] [PHASES];

  // verilator lint_off UNUSEDSIGNAL
  // only the phase count of the slot header is checked here
  fbp_slot_header_t                        write_slot_header;
  fbp_phase_header_t                       write_phase_header;
  // verilator lint_on UNUSEDSIGNAL

  assign write_slot_header  = write_data_i;
  assign write_phase_header = write_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_written_q <= '0;
      for (int s = 0; s < PROFILES; s++) begin
        phase_written_q[s] <= '0;
      end
    end else begin
      if (write_valid_i && write_kind_i == TABLE_SLOT_HEADER) begin
        slot_written_q[write_slot_i] <= 1'b1;
      end
      if (write_valid_i && write_kind_i == TABLE_PHASE_HEADER) begin
        phase_written_q[write_slot_i][write_phase_i] <= 1'b1;
      end
      if (clear_valid_i) begin
        slot_written_q[clear_slot_i]  <= 1'b0;
        phase_written_q[clear_slot_i] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_i && write_kind_i == TABLE_SLOT_HEADER) begin
      slot_phases_q[write_slot_i] <= write_slot_header.phases;
    end
    if (write_valid_i && write_kind_i == TABLE_PHASE_HEADER) begin
      checks_q[write_slot_i][write_phase_i] <= write_phase_header.checks;
      dets_q[write_slot_i][write_phase_i] <= write_phase_header.detectors;
      mechs_q[write_slot_i][write_phase_i] <= write_phase_header.mechanisms;
      beats_q[write_slot_i][write_phase_i] <= write_phase_header.beats;
      continued_q[write_slot_i][write_phase_i] <= write_phase_header.continued;
    end
  end

  // phase counts for the register unit, zero for a slot without a header
  always_comb begin
    for (int s = 0; s < PROFILES; s++) begin
      slot_phases_o[s] = slot_written_q[s] ? slot_phases_q[s] : '0;
    end
  end

  // scan control
  scan_state_e                     scan_state_q;
  profile_t                        scan_slot_q;
  phase_t                          scan_last_phase_q;
  faults_t                         faults_q;
  phase_t                          earlier_q         [     PHASES] [1<<LOOKBACK_W];
  phase_t                          earlier           [PHASE_SLOTS] [1<<LOOKBACK_W];
  faults_t                         lane_faults;
  faults_t                         term_faults;

  // view of the scanned slot, with a phase index past the last phase reading zero
  logic        [PHASE_COUNT_W-1:0] view_phases;
  logic                            view_phases_ok;
  logic        [      COUNT_W-1:0] view_checks       [PHASE_SLOTS];
  logic        [      COUNT_W-1:0] view_dets         [PHASE_SLOTS];
  logic        [      COUNT_W-1:0] view_mechs        [PHASE_SLOTS];
  logic        [  PHASE_SLOTS-1:0] view_beats_ok;
  logic        [       BEAT_W-1:0] view_last_beat    [PHASE_SLOTS];
  logic        [   BEAT_SLOTS-1:0] view_continued    [PHASE_SLOTS];
  logic        [ TERM_INDEX_W-1:0] view_term_words   [PHASE_SLOTS];
  logic                            view_count_fault;
  logic                            view_layout_fault;
  logic                            view_limit_fault;

  always_comb begin
    view_phases = slot_written_q[scan_slot_q] ? slot_phases_q[scan_slot_q] : '0;
    view_phases_ok = view_phases != '0 && view_phases <= PHASE_COUNT_W'(PHASES);
    view_count_fault = !view_phases_ok;
    view_layout_fault = 1'b0;
    view_limit_fault = 1'b0;
    view_beats_ok = '0;
    for (int p = 0; p < PHASE_SLOTS; p++) begin
      view_checks[p] = '0;
      view_dets[p] = '0;
      view_mechs[p] = '0;
      view_last_beat[p] = '0;
      view_continued[p] = '0;
      view_term_words[p] = '0;
    end
    for (int p = 0; p < PHASES; p++) begin
      logic written;
      logic used;
      logic [BEAT_COUNT_W-1:0] beats;
      written = phase_written_q[scan_slot_q][p];
      used = PHASE_COUNT_W'(p) < view_phases;
      view_checks[p] = written ? checks_q[scan_slot_q][p] : '0;
      view_dets[p] = written ? dets_q[scan_slot_q][p] : '0;
      view_mechs[p] = written ? mechs_q[scan_slot_q][p] : '0;
      view_continued[p] = written ? BEAT_SLOTS'(continued_q[scan_slot_q][p]) : '0;
      beats = written ? beats_q[scan_slot_q][p] : '0;
      view_beats_ok[p] = beats != '0 && beats <= BEAT_COUNT_W'(BEATS_PER_SLICE);
      view_last_beat[p] = BEAT_W'(beats - 1'b1);

      // the last beat has no beat to continue into, and flags past it are not allowed either
      if (used && view_beats_ok[p] && (view_continued[p] >> view_last_beat[p]) != '0) begin
        view_layout_fault = 1'b1;
      end
      if (used && (view_checks[p] > COUNT_W'(CHECKS_PER_ROUND) ||
                   view_dets[p] > COUNT_W'(DETS_PER_ROUND) ||
                   view_mechs[p] > COUNT_W'(MECHS_PER_ROUND))) begin
        view_limit_fault = 1'b1;
      end
      if (view_dets[p] >= COUNT_W'(DETS_PER_ROUND)) begin
        view_term_words[p] = TERM_INDEX_W'(TERM_WORDS);
      end else begin
        view_term_words[p] = TERM_INDEX_W'(view_dets[p]) * TERM_INDEX_W'(WORDS_PER_DET);
      end
      if (used && !view_beats_ok[p]) begin
        view_count_fault = 1'b1;
      end
    end
  end

  // phases read k rounds back, fixed for the whole scan
  always_ff @(posedge clk_i) begin
    if (scan_state_q == SCAN_SETUP) begin
      for (int p = 0; p < PHASES; p++) begin
        for (int k = 0; k < (1 << LOOKBACK_W); k++) begin
          earlier_q[p][k] <= earlier_phase(phase_t'(p), LOOKBACK_W'(k), view_phases);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PHASE_SLOTS; p++) begin
      for (int k = 0; k < (1 << LOOKBACK_W); k++) begin
        earlier[p][k] = (p < PHASES) ? earlier_q[p%PHASES][k] : '0;
      end
    end
  end

  // lane address generator
  logic                         lane_run_q;
  phase_t                       lane_phase_q;
  logic   [   LANE_INDEX_W-1:0] lane_word_q;
  logic                         lane_skip;
  logic                         lane_read;
  logic                         lane_phase_end;
  logic   [LANE_RAM_ADDR_W-1:0] lane_read_addr;

  assign lane_skip = !view_beats_ok[lane_phase_q];
  assign lane_read = scan_state_q == SCAN_RUN && lane_run_q && !lane_skip;
  assign lane_phase_end = lane_skip ||
      lane_word_q == {view_last_beat[lane_phase_q], {BEAT_WORD_W{1'b1}}};
  assign lane_read_addr = LANE_RAM_ADDR_W'(group_of(
      scan_slot_q, lane_phase_q
  )) * LANE_RAM_ADDR_W'(LANE_WORDS) + LANE_RAM_ADDR_W'(lane_word_q);

  // term address generator
  logic                         term_run_q;
  phase_t                       term_phase_q;
  logic   [   TERM_INDEX_W-1:0] term_word_q;
  logic                         term_skip;
  logic                         term_read;
  logic                         term_phase_end;
  logic   [TERM_RAM_ADDR_W-1:0] term_read_addr;

  assign term_skip = view_term_words[term_phase_q] == '0;
  assign term_read = scan_state_q == SCAN_RUN && term_run_q && !term_skip;
  assign term_phase_end = term_skip || term_word_q == view_term_words[term_phase_q] - 1'b1;
  assign term_read_addr = TERM_RAM_ADDR_W'(group_of(
      scan_slot_q, term_phase_q
  )) * TERM_RAM_ADDR_W'(TERM_WORDS) + TERM_RAM_ADDR_W'(term_word_q);

  // pipeline valids
  logic lane_s1_valid_q;
  logic lane_s2_valid_q;
  logic lane_s3_valid_q;
  logic term_s1_valid_q;
  logic term_s2_valid_q;
  logic pipe_busy;

  assign pipe_busy = lane_s1_valid_q || lane_s2_valid_q || lane_s3_valid_q || term_s1_valid_q ||
      term_s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_state_q <= SCAN_IDLE;
      scan_slot_q <= '0;
      scan_last_phase_q <= '0;
      faults_q <= '0;
      lane_run_q <= 1'b0;
      lane_phase_q <= '0;
      lane_word_q <= '0;
      term_run_q <= 1'b0;
      term_phase_q <= '0;
      term_word_q <= '0;
      lane_s1_valid_q <= 1'b0;
      lane_s2_valid_q <= 1'b0;
      lane_s3_valid_q <= 1'b0;
      term_s1_valid_q <= 1'b0;
      term_s2_valid_q <= 1'b0;
    end else begin
      lane_s1_valid_q <= lane_read;
      lane_s2_valid_q <= lane_s1_valid_q;
      lane_s3_valid_q <= lane_s2_valid_q;
      term_s1_valid_q <= term_read;
      term_s2_valid_q <= term_s1_valid_q;
      faults_q <= faults_q | lane_faults | term_faults;

      unique case (scan_state_q)
        SCAN_IDLE: begin
          if (start_i) begin
            scan_slot_q  <= start_slot_i;
            scan_state_q <= SCAN_SETUP;
          end
        end
        SCAN_SETUP: begin
          faults_q <= '{
              count: view_count_fault,
              layout: view_phases_ok && view_layout_fault,
              limit: view_phases_ok && view_limit_fault,
              default: 1'b0
          };
          scan_last_phase_q <= phase_t'(view_phases - 1'b1);
          lane_phase_q <= '0;
          lane_word_q <= '0;
          term_phase_q <= '0;
          term_word_q <= '0;
          lane_run_q <= view_phases_ok;
          term_run_q <= view_phases_ok;
          scan_state_q <= view_phases_ok ? SCAN_RUN : SCAN_DRAIN;
        end
        SCAN_RUN: begin
          if (lane_run_q) begin
            if (lane_phase_end) begin
              lane_word_q <= '0;
              if (lane_phase_q == scan_last_phase_q) begin
                lane_run_q <= 1'b0;
              end else begin
                lane_phase_q <= lane_phase_q + 1'b1;
              end
            end else begin
              lane_word_q <= lane_word_q + 1'b1;
            end
          end
          if (term_run_q) begin
            if (term_phase_end) begin
              term_word_q <= '0;
              if (term_phase_q == scan_last_phase_q) begin
                term_run_q <= 1'b0;
              end else begin
                term_phase_q <= term_phase_q + 1'b1;
              end
            end else begin
              term_word_q <= term_word_q + 1'b1;
            end
          end
          if (!lane_run_q && !term_run_q) begin
            scan_state_q <= SCAN_DRAIN;
          end
        end
        SCAN_DRAIN: begin
          if (!pipe_busy) begin
            scan_state_q <= SCAN_DONE;
          end
        end
        SCAN_DONE: begin
          scan_state_q <= SCAN_IDLE;
        end
        default: begin
          scan_state_q <= SCAN_IDLE;
        end
      endcase
    end
  end

  // table copy RAMs
  lane_entry_t [LANES_PER_WORD-1:0] lane_read_data;
  term_entry_t [TERMS_PER_WORD-1:0] term_read_data;

  fbp_ram_1r1w #(
      .WIDTH($bits(lane_entry_t) * LANES_PER_WORD),
      .DEPTH(LANE_RAM_DEPTH)
  ) u_lane_ram (
      .clk_i       (clk_i),
      .write_i     (lane_write_q),
      .write_addr_i(lane_write_addr_q),
      .write_data_i(lane_write_data_q),
      .read_i      (lane_read),
      .read_addr_i (lane_read_addr),
      .read_data_o (lane_read_data)
  );

  fbp_ram_1r1w #(
      .WIDTH($bits(term_entry_t) * TERMS_PER_WORD),
      .DEPTH(TERM_RAM_DEPTH)
  ) u_term_ram (
      .clk_i       (clk_i),
      .write_i     (term_write_q),
      .write_addr_i(term_write_addr_q),
      .write_data_i(term_write_data_q),
      .read_i      (term_read),
      .read_addr_i (term_read_addr),
      .read_data_o (term_read_data)
  );

  // lane stage 1: the phases the lanes read
  logic [BEAT_W-1:0] lane_beat;
  logic              lane_continued;
  logic              lane_follows;

  assign lane_beat = lane_word_q[LANE_INDEX_W-1:BEAT_WORD_W];
  assign lane_continued = view_continued[lane_phase_q][lane_beat];
  assign lane_follows = lane_beat != '0 && view_continued[lane_phase_q][lane_beat-1'b1];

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
    if (lane_read) begin
      lane_s1_phase_q <= lane_phase_q;
      lane_s1_first_word_q <= lane_word_q[BEAT_WORD_W-1:0] == '0;
      lane_s1_last_word_q <= lane_word_q[BEAT_WORD_W-1:0] == '1;
      lane_s1_phase_start_q <= lane_word_q == '0;
      lane_s1_continued_q <= lane_continued;
      lane_s1_follows_q <= lane_follows;
    end
    if (lane_s1_valid_q) begin
      lane_s2_q <= lane_read_data;
      lane_s2_phase_q <= lane_s1_phase_q;
      lane_s2_first_word_q <= lane_s1_first_word_q;
      lane_s2_last_word_q <= lane_s1_last_word_q;
      lane_s2_phase_start_q <= lane_s1_phase_start_q;
      lane_s2_continued_q <= lane_s1_continued_q;
      lane_s2_follows_q <= lane_s1_follows_q;
      for (int k = 0; k < LANES_PER_WORD; k++) begin
        lane_s2_read_phase_q[k] <= earlier[lane_s1_phase_q][lane_read_data[k].back];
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
    if (lane_s2_valid_q) begin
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

  logic [    KEY_SPAN-1:0] bank_used_q;
  logic [       RUN_W-1:0] run_q;
  logic                    gap_q;
  logic [  (1<<DET_W)-1:0] det_seen_q;
  logic [       DET_W-1:0] check_det_q;
  logic [LANE_COUNT_W-1:0] lane_count_q;
  logic [    KEY_SPAN-1:0] bank_used;
  logic [       RUN_W-1:0] run;
  logic                    gap;
  logic [  (1<<DET_W)-1:0] det_seen;
  logic [       DET_W-1:0] check_det;
  logic [LANE_COUNT_W-1:0] lane_count;
  logic                    split;

  always_comb begin
    lane_faults = '0;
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
      lane_faults.layout = 1'b1;
    end
    if (lane_s3_last_word_q && lane_s3_continued_q && !lane_s3_q[LANES_PER_WORD-1].valid) begin
      lane_faults.layout = 1'b1;
    end

    for (int k = 0; k < LANES_PER_WORD; k++) begin
      lane_entry_t lane;
      logic eligible;
      lane = lane_s3_q[k];
      eligible = lane.valid && lane.back <= LOOKBACK_W'(MAX_LOOKBACK);
      if (lane.valid) begin
        lane_count = lane_count + 1'b1;
        if (gap || (k == 0 && lane_s3_first_word_q && !split && !lane.first)) begin
          lane_faults.layout = 1'b1;
        end
        if (lane.first) begin
          run = RUN_W'(1);
          check_det = lane.det;

          // a detector owns at most one check of its phase
          if (det_seen[lane.det]) begin
            lane_faults.layout = 1'b1;
          end
          det_seen[lane.det] = 1'b1;
        end else if (run != '1) begin
          run = run + 1'b1;
        end
        if (run > RUN_W'(MAX_CHECK_LANES)) begin
          lane_faults.layout = 1'b1;
        end
        if (COUNT_W'(lane.det) >= view_dets[lane_s3_phase_q]) begin
          lane_faults.range = 1'b1;
        end
        if (!eligible) begin
          lane_faults.lookback = 1'b1;
        end
      end else begin
        gap = 1'b1;
      end
      if (eligible) begin
        if (COUNT_W'(lane.mech) >= view_mechs[lane_s3_read_phase_q[k]]) begin
          lane_faults.range = 1'b1;
        end
        if (bank_used[lane_s3_key_q[k]]) begin
          lane_faults.bank = 1'b1;
        end
        bank_used[lane_s3_key_q[k]] = 1'b1;
      end
    end
    if (lane_count > LANE_COUNT_W'(EDGES_PER_ROUND)) begin
      lane_faults.limit = 1'b1;
    end
    if (!lane_s3_valid_q) begin
      lane_faults = '0;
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
    end else if (lane_s3_valid_q) begin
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

  // term stage 1: the phases the terms read
  phase_t                           term_s1_phase_q;
  term_entry_t [TERMS_PER_WORD-1:0] term_s2_q;
  phase_t      [TERMS_PER_WORD-1:0] term_s2_read_phase_q;

  always_ff @(posedge clk_i) begin
    if (term_read) begin
      term_s1_phase_q <= term_phase_q;
    end
    if (term_s1_valid_q) begin
      term_s2_q <= term_read_data;
      for (int k = 0; k < TERMS_PER_WORD; k++) begin
        term_s2_read_phase_q[k] <= earlier[term_s1_phase_q][term_read_data[k].offset];
      end
    end
  end

  // term stage 2: offsets and check ranges
  always_comb begin
    term_faults = '0;
    for (int k = 0; k < TERMS_PER_WORD; k++) begin
      if (term_s2_q[k].valid) begin
        if (term_s2_q[k].offset > LOOKBACK_W'(MAX_LOOKBACK)) begin
          term_faults.lookback = 1'b1;
        end else if (COUNT_W'(term_s2_q[k].check) >= view_checks[term_s2_read_phase_q[k]]) begin
          term_faults.range = 1'b1;
        end
      end
    end
    if (!term_s2_valid_q) begin
      term_faults = '0;
    end
  end

  // result, lowest failed code
  always_comb begin
    if (faults_q.bank) begin
      code_o = CODE_BANK;
    end else if (faults_q.range) begin
      code_o = CODE_RANGE;
    end else if (faults_q.count) begin
      code_o = CODE_COUNT;
    end else if (faults_q.lookback) begin
      code_o = CODE_LOOKBACK;
    end else if (faults_q.layout) begin
      code_o = CODE_LAYOUT;
    end else if (faults_q.limit) begin
      code_o = CODE_LIMIT;
    end else begin
      code_o = CODE_NONE;
    end
  end

  assign busy_o = scan_state_q != SCAN_IDLE;
  assign done_o = scan_state_q == SCAN_DONE;

`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> scan_state_q == SCAN_IDLE);

  pipe_follows_reads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lane_read || term_read) |-> scan_state_q == SCAN_RUN);

  done_after_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !pipe_busy);

  bank_mask_empty_at_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_s3_valid_q && lane_s3_first_word_q |-> bank_used_q == '0);

  no_clear_while_scanning_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_valid_i && busy_o |-> clear_slot_i != scan_slot_q);
`endif

endmodule
