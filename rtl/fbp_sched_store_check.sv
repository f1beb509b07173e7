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
  localparam int unsigned PHASE_SLOTS = 1 << PHASE_W;
  localparam int unsigned BEAT_SLOTS = 1 << BEAT_W;

  localparam logic [CODE_W-1:0] CODE_NONE = 4'd0;
  localparam logic [CODE_W-1:0] CODE_BANK = 4'd1;
  localparam logic [CODE_W-1:0] CODE_RANGE = 4'd2;
  localparam logic [CODE_W-1:0] CODE_COUNT = 4'd3;
  localparam logic [CODE_W-1:0] CODE_LOOKBACK = 4'd4;
  localparam logic [CODE_W-1:0] CODE_LAYOUT = 4'd5;
  localparam logic [CODE_W-1:0] CODE_LIMIT = 4'd6;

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

  // table copy writes
  // verilator lint_off UNUSEDSIGNAL
  // keep, the boundary rules and reserved bits take no part in the checks
  fbp_lane_t     [LANES_PER_WORD-1:0] write_lanes;
  fbp_det_term_t [TERMS_PER_WORD-1:0] write_terms;
  // verilator lint_on UNUSEDSIGNAL
  term_entry_t   [TERMS_PER_WORD-1:0] write_term_entries;
  logic          [       GROUP_W-1:0] write_group;

  assign write_lanes = write_data_i;
  assign write_terms = write_data_i;
  assign write_group = group_of(write_slot_i, write_phase_i);

  always_comb begin
    for (int k = 0; k < TERMS_PER_WORD; k++) begin
      write_term_entries[k].valid  = write_terms[k].valid;
      write_term_entries[k].offset = write_terms[k].offset;
      write_term_entries[k].check  = write_terms[k].check;
    end
  end

  logic                              term_write_q;
  logic        [TERM_RAM_ADDR_W-1:0] term_write_addr_q;
  term_entry_t [ TERMS_PER_WORD-1:0] term_write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_write_q <= 1'b0;
    end else begin
      term_write_q <= write_valid_i && write_kind_i == TABLE_DETECTORS;
    end
  end

  always_ff @(posedge clk_i) begin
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

  // term table
  term_entry_t [TERMS_PER_WORD-1:0] term_read_data;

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

  // lane checks, behind their own copy of the lane words
  fbp_sched_store_lanes u_lanes (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .write_i         (write_valid_i && write_kind_i == TABLE_BEATS),
      .write_group_i   (write_group),
      .write_index_i   (write_index_i),
      .write_lanes_i   (write_lanes),
      .read_i          (lane_read),
      .read_addr_i     (lane_read_addr),
      .lane_phase_i    (lane_phase_q),
      .lane_word_i     (lane_word_q),
      .s1_valid_i      (lane_s1_valid_q),
      .s2_valid_i      (lane_s2_valid_q),
      .s3_valid_i      (lane_s3_valid_q),
      .view_continued_i(view_continued),
      .view_dets_i     (view_dets),
      .view_mechs_i    (view_mechs),
      .earlier_i       (earlier),
      .bank_fault_o    (lane_faults.bank),
      .range_fault_o   (lane_faults.range),
      .lookback_fault_o(lane_faults.lookback),
      .layout_fault_o  (lane_faults.layout),
      .limit_fault_o   (lane_faults.limit)
  );

  assign lane_faults.count = 1'b0;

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

  no_clear_while_scanning_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_valid_i && busy_o |-> clear_slot_i != scan_slot_q);
`endif

endmodule
