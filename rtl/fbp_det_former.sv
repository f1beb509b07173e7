module fbp_det_former #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type round_beat_t = fbp_pkg::fbp_round_beat_t,
    parameter type det_round_t = fbp_pkg::fbp_det_round_t,
    parameter type table_flit_t = fbp_pkg::fbp_table_flit_t
) (
    input  logic                                      clk_i,
    // rst_ni also gates the assertions, which verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      round_valid_i,
    output logic                                      round_ready_o,
    input  round_beat_t                               round_beat_i,
    output logic                                      det_valid_o,
    input  logic                                      det_ready_i,
    output det_round_t                                det_round_o,
    input  logic                                      table_valid_i,
    output logic                                      table_ready_o,
    input  table_flit_t                               table_flit_i,
    output logic                                      fence_ack_o,
    input  logic              [      CFG.patches-1:0] pending_valid_i,
    input  fbp_pkg::profile_t [      CFG.patches-1:0] pending_profile_i,
    input  fbp_pkg::phase_t   [      CFG.patches-1:0] pending_phase_i,
    input  fbp_pkg::round_t   [      CFG.patches-1:0] pending_round_i,
    output logic              [      CFG.patches-1:0] select_taken_o,
    input  logic              [      CFG.patches-1:0] flush_i,
    output logic              [      CFG.patches-1:0] active_valid_o,
    output fbp_pkg::profile_t [      CFG.patches-1:0] active_profile_o,
    output fbp_pkg::phase_t   [      CFG.patches-1:0] active_phase_o,
    output fbp_pkg::round_t   [      CFG.patches-1:0] boundary_round_o,
    output logic              [fbp_pkg::PROFILES-1:0] profile_busy_o
);

  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned PATCH_IDX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned WINDOW_ROWS = fbp_pkg::MAX_LOOKBACK + 1;
  localparam int unsigned HIST_SLOTS = 8;
  localparam int unsigned HIST_SLOT_W = $clog2(HIST_SLOTS);
  localparam int unsigned HIST_DEPTH = PATCHES * HIST_SLOTS;
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int unsigned GROUP_DETS = 4;
  localparam int unsigned GROUPS = fbp_pkg::DETS_PER_ROUND / GROUP_DETS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned TERM_W = $bits(fbp_pkg::fbp_det_term_t);
  localparam int unsigned GROUP_TERMS = GROUP_DETS * fbp_pkg::DET_TERMS;
  localparam int unsigned GROUP_DATA_W = GROUP_TERMS * TERM_W;
  localparam int unsigned HEADERS = fbp_pkg::PROFILES * fbp_pkg::PHASES;
  localparam int unsigned HEADER_W = $clog2(HEADERS);
  localparam int unsigned DEF_DEPTH = HEADERS * GROUPS;
  localparam int unsigned DEF_ADDR_W = $clog2(DEF_DEPTH);
  localparam int unsigned PHASE_COUNT_W = 4;
  localparam int unsigned CHECK_COUNT_W = $clog2(fbp_pkg::CHECKS_PER_ROUND + 1);
  localparam int unsigned DET_COUNT_W = $clog2(fbp_pkg::DETS_PER_ROUND + 1);
  localparam int unsigned BEAT_IDX_W = $clog2(fbp_pkg::ROUND_BEATS);
  localparam int unsigned LAST_BEAT = fbp_pkg::ROUND_BEATS - 1;
  localparam int unsigned TAIL_W = fbp_pkg::CHECKS_PER_ROUND - LAST_BEAT * fbp_pkg::AXIS_DATA_W;
  localparam int unsigned STEP_W = $clog2(WINDOW_ROWS + 1);
  localparam int unsigned OUT_SLOTS = 2;
  localparam int unsigned CREDIT_W = $clog2(OUT_SLOTS + 1);
  localparam logic [fbp_pkg::SINCE_W-1:0] SINCE_MAX = '1;

  typedef struct packed {
    fbp_pkg::patch_t             patch;
    fbp_pkg::round_t             round;
    logic                        start;
    logic                        last_round;
    fbp_pkg::stamp_t             stamp;
    logic                        selected;
    fbp_pkg::profile_t           profile;
    fbp_pkg::phase_t             phase;
    logic [fbp_pkg::SINCE_W-1:0] since_start;
    logic [fbp_pkg::SINCE_W-1:0] since_swap;
    logic [DET_COUNT_W-1:0]      detectors;
  } round_meta_t;

  typedef logic [WINDOW_ROWS-1:0][fbp_pkg::CHECKS_PER_ROUND-1:0] check_window_t;

  // patch numbers are below CFG.patches (round_patch_a), so the high bits never count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PATCH_IDX_W-1:0] patch_index(fbp_pkg::patch_t patch);
    return PATCH_IDX_W'(patch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [fbp_pkg::SINCE_W-1:0] saturate(fbp_pkg::round_t distance);
    return (distance > fbp_pkg::round_t'(SINCE_MAX)) ? SINCE_MAX : fbp_pkg::SINCE_W'(distance);
  endfunction

  function automatic logic [HIST_ADDR_W-1:0] history_row(fbp_pkg::patch_t patch,
                                                         logic [HIST_SLOT_W-1:0] slot);
    return HIST_ADDR_W'(int'(patch_index(patch)) * HIST_SLOTS + int'(slot));
  endfunction

  function automatic logic [HEADER_W-1:0] header_index(fbp_pkg::profile_t profile,
                                                       fbp_pkg::phase_t phase);
    return HEADER_W'(profile) * HEADER_W'(fbp_pkg::PHASES) + HEADER_W'(phase);
  endfunction

  // header tables and definition RAM
  logic                                            definition_read;
  logic [       DEF_ADDR_W-1:0]                    definition_addr;
  logic [     GROUP_DATA_W-1:0]                    definition_data;
  logic [fbp_pkg::PROFILES-1:0][PHASE_COUNT_W-1:0] phase_counts;
  logic [          HEADERS-1:0][CHECK_COUNT_W-1:0] check_counts;
  logic [          HEADERS-1:0][  DET_COUNT_W-1:0] detector_counts;

  fbp_det_former_table #(
      .CFG         (CFG),
      .table_flit_t(table_flit_t)
  ) u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .table_valid_i(table_valid_i),
      .table_ready_o(table_ready_o),
      .table_flit_i (table_flit_i),
      .fence_ack_o  (fence_ack_o),
      .read_i       (definition_read),
      .read_addr_i  (definition_addr),
      .read_data_o  (definition_data),
      .phases_o     (phase_counts),
      .checks_o     (check_counts),
      .detectors_o  (detector_counts)
  );

  // patch state
  logic                                              started_q          [    PATCHES];
  logic                                              active_q           [    PATCHES];
  fbp_pkg::profile_t                                 profile_q          [    PATCHES];
  fbp_pkg::phase_t                                   start_phase_q      [    PATCHES];
  fbp_pkg::phase_t                                   phase_q            [    PATCHES];
  fbp_pkg::round_t                                   start_round_q      [    PATCHES];
  fbp_pkg::round_t                                   boundary_q         [    PATCHES];
  logic                                              start_far_q        [    PATCHES];
  logic                                              swap_far_q         [    PATCHES];
  logic              [                  PATCHES-1:0] select_taken_q;

  // capture
  logic                                              cap_active_q;
  logic                                              cap_done_q;
  logic                                              cap_killed_q;
  logic                                              cap_select_q;
  logic                                              cap_lookup_q;
  logic              [               BEAT_IDX_W-1:0] cap_beat_q;
  round_meta_t                                       cap_meta_q;
  logic              [            CHECK_COUNT_W-1:0] cap_checks_q;
  logic              [               DEF_ADDR_W-1:0] cap_base_q;
  logic              [fbp_pkg::CHECKS_PER_ROUND-1:0] cap_bits_q;
  logic                                              cap_flushed;
  logic                                              beat_fire;
  logic                                              beat_first;
  logic                                              beat_next;
  logic                                              beat_last;
  logic                                              handoff;

  // selection
  logic              [                  PATCHES-1:0] cap_patch_q;
  logic                                              select_take;
  logic                                              select_commit;
  logic                                              select_selected;
  fbp_pkg::profile_t                                 select_profile;
  fbp_pkg::phase_t                                   select_phase;
  logic              [         fbp_pkg::SINCE_W-1:0] select_since_start;
  logic              [         fbp_pkg::SINCE_W-1:0] select_since_swap;

  // history load
  logic              [fbp_pkg::CHECKS_PER_ROUND-1:0] check_mask;
  logic                                              hist_write;
  logic              [              HIST_ADDR_W-1:0] hist_write_addr;
  logic                                              hist_read;
  logic              [              HIST_ADDR_W-1:0] hist_read_addr;
  logic              [fbp_pkg::CHECKS_PER_ROUND-1:0] hist_read_data;
  logic                                              next_busy_q;
  logic                                              next_loaded_q;
  logic                                              next_killed_q;
  round_meta_t                                       next_meta_q;
  logic              [               DEF_ADDR_W-1:0] next_base_q;
  check_window_t                                     next_window_q;
  logic              [                   STEP_W-1:0] load_step_q;
  logic                                              load_issue;
  logic                                              landing_q;
  logic                                              landing_last_q;
  logic              [                   STEP_W-1:0] landing_row_q;
  logic                                              load_free;

  // forming
  logic                                              start;
  logic                                              start_q;
  logic                                              start_next;
  logic                                              next_loaded_next;
  logic                                              issuing_next;
  logic                                              issuing_q;
  logic                                              issue;
  logic              [                  GROUP_W-1:0] group_q;
  logic              [                  GROUP_W-1:0] issue_group;
  logic              [               DEF_ADDR_W-1:0] def_addr_q;
  check_window_t                                     cur_window_q;
  round_meta_t                                       cur_meta_q;
  logic                                              cur_killed_q;
  logic                                              term_valid_q;
  logic              [                  GROUP_W-1:0] term_group_q;
  logic              [             GROUP_DATA_W-1:0] definition_q;
  logic              [              GROUP_TERMS-1:0] term_disable;
  logic                                              parity_valid_q;
  logic              [                  GROUP_W-1:0] parity_group_q;
  logic              [              GROUP_TERMS-1:0] parity_disable_q;
  round_meta_t                                       asm_meta_q;
  logic                                              asm_killed_q;
  logic                                              asm_busy_q;
  logic              [  fbp_pkg::DETS_PER_ROUND-1:0] asm_detectors_q;
  logic              [  fbp_pkg::DETS_PER_ROUND-1:0] asm_enables_q;
  logic              [  fbp_pkg::DETS_PER_ROUND-1:0] asm_detectors;
  logic              [  fbp_pkg::DETS_PER_ROUND-1:0] asm_enables;
  logic                                              asm_last;
  logic                                              asm_flushed;
  logic                                              push;
  logic                                              push_dropped;
  det_round_t                                        push_round;

  // output slots
  logic                                              head_valid_q;
  logic                                              head_selected_q;
  det_round_t                                        head_q;
  logic                                              spare_valid_q;
  logic                                              spare_selected_q;
  det_round_t                                        spare_q;
  logic                                              pop;
  logic                                              head_drop;
  logic                                              spare_drop;
  logic                                              head_keep;
  logic                                              spare_keep;
  logic              [                 CREDIT_W-1:0] credits_q;
  logic              [                 CREDIT_W-1:0] credits_released;
  logic              [                 CREDIT_W-1:0] credits_next;

  // outcomes of each term by window row
  logic              [              WINDOW_ROWS-1:0] term_rows          [GROUP_TERMS];
  logic              [              WINDOW_ROWS-1:0] parity_rows_q      [GROUP_TERMS];

  // capture of the five beats
  assign beat_fire   = round_valid_i && round_ready_o;
  assign beat_first  = round_beat_i.beat == '0;
  assign beat_next   = cap_active_q && round_beat_i.beat == cap_beat_q;
  assign beat_last   = round_beat_i.beat == BEAT_IDX_W'(LAST_BEAT);
  assign cap_flushed = (flush_i & cap_patch_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_active_q <= 1'b0;
      cap_done_q   <= 1'b0;
      cap_killed_q <= 1'b0;
      cap_select_q <= 1'b0;
      cap_lookup_q <= 1'b0;
      cap_beat_q   <= '0;
    end else begin
      cap_select_q <= beat_fire && beat_first;
      cap_lookup_q <= cap_select_q;
      if (beat_fire && beat_first) begin
        cap_active_q <= 1'b1;
        cap_done_q   <= 1'b0;
        cap_killed_q <= flush_i[patch_index(round_beat_i.patch)];
        cap_beat_q   <= BEAT_IDX_W'(1);
      end else begin
        if (beat_fire && beat_next) begin
          cap_beat_q <= cap_beat_q + BEAT_IDX_W'(1);
          if (beat_last) begin
            cap_active_q <= 1'b0;
            cap_done_q   <= !(cap_killed_q || cap_flushed);
          end
        end
        if (handoff || (cap_done_q && cap_killed_q)) begin
          cap_done_q <= 1'b0;
        end
        if (cap_flushed && (cap_active_q || cap_done_q)) begin
          cap_killed_q <= 1'b1;
        end
      end
    end
  end

  // one-hot patch of the round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_patch_q <= '0;
    end else if (beat_fire && beat_first) begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        cap_patch_q[p] <= patch_index(round_beat_i.patch) == PATCH_IDX_W'(p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && beat_first) begin
      cap_meta_q.patch      <= round_beat_i.patch;
      cap_meta_q.round      <= round_beat_i.round;
      cap_meta_q.start      <= round_beat_i.start;
      cap_meta_q.last_round <= round_beat_i.last_round;
    end
    if (beat_fire && (beat_first || beat_next)) begin
      for (int unsigned b = 0; b < LAST_BEAT; b++) begin
        if (round_beat_i.beat == BEAT_IDX_W'(b)) begin
          cap_bits_q[b*fbp_pkg::AXIS_DATA_W+:fbp_pkg::AXIS_DATA_W] <= round_beat_i.data;
        end
      end
      if (beat_last) begin
        cap_bits_q[fbp_pkg::CHECKS_PER_ROUND-1:LAST_BEAT*fbp_pkg::AXIS_DATA_W] <= round_beat_i.data[TAIL_W-1:0];
        cap_meta_q.stamp <= round_beat_i.stamp;
      end
    end
    if (cap_select_q) begin
      cap_meta_q.selected    <= select_selected;
      cap_meta_q.profile     <= select_profile;
      cap_meta_q.phase       <= select_phase;
      cap_meta_q.since_start <= select_since_start;
      cap_meta_q.since_swap  <= select_since_swap;
    end
    if (cap_lookup_q) begin
      if (cap_meta_q.selected && 32'(cap_meta_q.phase) < fbp_pkg::PHASES) begin
        cap_meta_q.detectors <= detector_counts[header_index(cap_meta_q.profile, cap_meta_q.phase)];
        cap_checks_q <= check_counts[header_index(cap_meta_q.profile, cap_meta_q.phase)];
        cap_base_q <= DEF_ADDR_W'(header_index(
            cap_meta_q.profile, cap_meta_q.phase
        )) * DEF_ADDR_W'(GROUPS);
      end else begin
        cap_meta_q.detectors <= '0;
        cap_checks_q         <= '0;
        cap_base_q           <= '0;
      end
    end
  end

  // profile and phase of the round, in the cycle after its first beat
  // The outcome is formed for every patch as if the round were its own and then picked
  // with the one-hot patch of the first beat, so no subtraction or compare waits for the
  // patch decode.
  fbp_pkg::round_t start_distance_q[PATCHES];
  fbp_pkg::round_t swap_distance_q [PATCHES];

  // The distances to the stored rounds are taken with the first beat and saturated in
  // the next cycle. The stored rounds change only on a commit or a flush, and neither
  // can fall in that cycle and matter.
  always_ff @(posedge clk_i) begin
    if (beat_fire && beat_first) begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        start_distance_q[p] <= round_beat_i.round - start_round_q[p];
        swap_distance_q[p]  <= round_beat_i.round - boundary_q[p];
      end
    end
  end

  logic [PATCHES-1:0] patch_fresh;
  logic [PATCHES-1:0] patch_take;
  fbp_pkg::profile_t patch_profile[PATCHES];
  fbp_pkg::phase_t patch_phase[PATCHES];
  logic [fbp_pkg::SINCE_W-1:0] patch_since_start[PATCHES];
  logic [fbp_pkg::SINCE_W-1:0] patch_since_swap[PATCHES];

  always_comb begin
    for (int unsigned p = 0; p < PATCHES; p++) begin
      fbp_pkg::round_t ahead;
      logic [PHASE_COUNT_W-1:0] phase_next;
      ahead = cap_meta_q.round - pending_round_i[p];
      patch_fresh[p] = !started_q[p] || cap_meta_q.start;
      patch_take[p] = pending_valid_i[p] && (patch_fresh[p] || !ahead[fbp_pkg::ROUND_W-1]);
      patch_profile[p] = patch_take[p] ? pending_profile_i[p] : profile_q[p];

      phase_next = PHASE_COUNT_W'(phase_q[p]) + PHASE_COUNT_W'(1);
      if (patch_take[p]) begin
        patch_phase[p] = pending_phase_i[p];
      end else if (patch_fresh[p]) begin
        patch_phase[p] = start_phase_q[p];
      end else if (phase_next >= phase_counts[profile_q[p]]) begin
        patch_phase[p] = '0;
      end else begin
        patch_phase[p] = fbp_pkg::PHASE_W'(phase_next);
      end

      // a distance that once reached the maximum stays there, so round numbers may wrap
      if (patch_fresh[p]) begin
        patch_since_start[p] = '0;
      end else begin
        patch_since_start[p] = start_far_q[p] ? SINCE_MAX : saturate(start_distance_q[p]);
      end
      if (patch_fresh[p] || patch_take[p]) begin
        patch_since_swap[p] = '0;
      end else begin
        patch_since_swap[p] = swap_far_q[p] ? SINCE_MAX : saturate(swap_distance_q[p]);
      end
    end
  end

  always_comb begin
    select_commit = cap_select_q && !(cap_killed_q || cap_flushed);
    select_take = 1'b0;
    select_selected = 1'b0;
    select_profile = '0;
    select_phase = '0;
    select_since_start = '0;
    select_since_swap = '0;
    for (int unsigned p = 0; p < PATCHES; p++) begin
      if (cap_patch_q[p]) begin
        select_take = select_take | patch_take[p];
        select_selected = select_selected | patch_take[p] | active_q[p];
        select_profile = select_profile | patch_profile[p];
        select_phase = select_phase | patch_phase[p];
        select_since_start = select_since_start | patch_since_start[p];
        select_since_swap = select_since_swap | patch_since_swap[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        started_q[p]     <= 1'b0;
        active_q[p]      <= 1'b0;
        profile_q[p]     <= '0;
        start_phase_q[p] <= '0;
        phase_q[p]       <= '0;
        start_round_q[p] <= '0;
        boundary_q[p]    <= '0;
        start_far_q[p]   <= 1'b0;
        swap_far_q[p]    <= 1'b0;
      end
      select_taken_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        select_taken_q[p] <= select_commit && cap_patch_q[p] && patch_take[p];
        // a flush keeps the profile selection, so the next start round forms with it
        if (flush_i[p]) begin
          started_q[p]     <= 1'b0;
          phase_q[p]       <= '0;
          start_round_q[p] <= '0;
          boundary_q[p]    <= '0;
          start_far_q[p]   <= 1'b0;
          swap_far_q[p]    <= 1'b0;
        end else if (select_commit && cap_patch_q[p]) begin
          started_q[p]   <= 1'b1;
          start_far_q[p] <= patch_since_start[p] == SINCE_MAX;
          swap_far_q[p]  <= patch_since_swap[p] == SINCE_MAX;
          phase_q[p]     <= patch_phase[p];
          if (patch_fresh[p]) begin
            start_round_q[p] <= cap_meta_q.round;
          end
          if (patch_fresh[p] || patch_take[p]) begin
            boundary_q[p] <= cap_meta_q.round;
          end
          if (patch_take[p]) begin
            active_q[p]      <= 1'b1;
            profile_q[p]     <= pending_profile_i[p];
            start_phase_q[p] <= pending_phase_i[p];
          end
        end
      end
    end
  end

  for (genvar p = 0; p < PATCHES; p++) begin : g_patch_out
    assign select_taken_o[p]   = select_taken_q[p];
    assign active_valid_o[p]   = active_q[p];
    assign active_profile_o[p] = profile_q[p];
    assign active_phase_o[p]   = phase_q[p];
    assign boundary_round_o[p] = boundary_q[p];
  end

  // handoff to the history load, outcomes past the phase's checks read as zero
  assign load_free = !next_busy_q || start;
  assign handoff = cap_done_q && !cap_killed_q && load_free;
  assign round_ready_o = !cap_done_q || handoff || cap_killed_q;

  always_comb begin
    for (int unsigned c = 0; c < fbp_pkg::CHECKS_PER_ROUND; c++) begin
      check_mask[c] = c < 32'(cap_checks_q);
    end
  end

  assign hist_write = handoff && !cap_flushed;
  assign hist_write_addr = history_row(cap_meta_q.patch, cap_meta_q.round[HIST_SLOT_W-1:0]);

  // rows 1 to 6 of the window, rounds before the start are never read
  assign load_issue = next_busy_q && 32'(load_step_q) < WINDOW_ROWS;
  assign hist_read = load_issue && 32'(load_step_q) <= 32'(next_meta_q.since_start);
  assign hist_read_addr = history_row(
      next_meta_q.patch, next_meta_q.round[HIST_SLOT_W-1:0] - HIST_SLOT_W'(load_step_q)
  );

  fbp_ram_1r1w #(
      .WIDTH(fbp_pkg::CHECKS_PER_ROUND),
      .DEPTH(HIST_DEPTH)
  ) u_history (
      .clk_i       (clk_i),
      .write_i     (hist_write),
      .write_addr_i(hist_write_addr),
      .write_data_i(cap_bits_q & check_mask),
      .read_i      (hist_read),
      .read_addr_i (hist_read_addr),
      .read_data_o (hist_read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_busy_q    <= 1'b0;
      next_loaded_q  <= 1'b0;
      next_killed_q  <= 1'b0;
      load_step_q    <= '0;
      landing_q      <= 1'b0;
      landing_last_q <= 1'b0;
    end else begin
      landing_q      <= hist_read;
      landing_last_q <= load_issue && 32'(load_step_q) == WINDOW_ROWS - 1;
      next_loaded_q  <= next_loaded_next;
      if (handoff) begin
        next_busy_q   <= 1'b1;
        next_killed_q <= cap_flushed;
        load_step_q   <= STEP_W'(1);
      end else begin
        if (start) begin
          next_busy_q <= 1'b0;
        end
        if (load_issue) begin
          load_step_q <= load_step_q + STEP_W'(1);
        end
        if (flush_i[patch_index(next_meta_q.patch)]) begin
          next_killed_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    landing_row_q <= load_step_q;
    if (handoff) begin
      next_meta_q      <= cap_meta_q;
      next_base_q      <= cap_base_q;
      next_window_q    <= '0;
      next_window_q[0] <= cap_bits_q & check_mask;
    end else if (landing_q) begin
      next_window_q[landing_row_q] <= hist_read_data;
    end
  end

  // forming, one group of four detectors per cycle
  // start is registered from the next state of its terms, so each definition row is read
  // a cycle before its group issues and reaches the terms from a register
  assign next_loaded_next = !handoff && !start && (landing_last_q || next_loaded_q);
  assign issuing_next = issue && 32'(issue_group) != GROUPS - 1;
  assign credits_next = credits_q + CREDIT_W'(start) - credits_released;
  assign start_next = next_loaded_next && !issuing_next && credits_next < CREDIT_W'(OUT_SLOTS);

  assign start = start_q;
  assign issue = start || issuing_q;
  assign issue_group = start ? '0 : group_q;
  assign definition_read = start_next || issuing_next;
  assign definition_addr = start_next ? next_base_q : def_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q        <= 1'b0;
      issuing_q      <= 1'b0;
      group_q        <= '0;
      cur_killed_q   <= 1'b0;
      term_valid_q   <= 1'b0;
      term_group_q   <= '0;
      parity_valid_q <= 1'b0;
      parity_group_q <= '0;
      asm_killed_q   <= 1'b0;
      asm_busy_q     <= 1'b0;
    end else begin
      start_q        <= start_next;
      issuing_q      <= issuing_next;
      group_q        <= issue_group + GROUP_W'(1);
      term_valid_q   <= issue;
      term_group_q   <= issue_group;
      parity_valid_q <= term_valid_q;
      parity_group_q <= term_group_q;
      if (start) begin
        cur_killed_q <= next_killed_q || flush_i[patch_index(next_meta_q.patch)];
      end else if (flush_i[patch_index(cur_meta_q.patch)]) begin
        cur_killed_q <= 1'b1;
      end
      if (term_valid_q && term_group_q == '0) begin
        asm_killed_q <= cur_killed_q || flush_i[patch_index(cur_meta_q.patch)];
        asm_busy_q   <= 1'b1;
      end else begin
        if (asm_flushed) begin
          asm_killed_q <= 1'b1;
        end
        if (asm_last) begin
          asm_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    def_addr_q   <= definition_addr + DEF_ADDR_W'(1);
    definition_q <= definition_data;
    if (start) begin
      cur_window_q <= next_window_q;
      cur_meta_q   <= next_meta_q;
    end
    if (term_valid_q && term_group_q == '0) begin
      asm_meta_q <= cur_meta_q;
    end
  end

  // term selection and boundary rules, one outcome per window row
  always_comb begin
    for (int unsigned t = 0; t < GROUP_TERMS; t++) begin
      fbp_pkg::fbp_det_term_t term;
      logic                   rule_used;
      logic                   before_start;
      logic                   before_swap;

      term = definition_q[t*TERM_W+:TERM_W];
      before_start = term.offset > cur_meta_q.since_start;
      before_swap = term.offset > cur_meta_q.since_swap;

      rule_used = 1'b0;
      term_disable[t] = 1'b0;
      if (term.valid) begin
        if (before_start) begin
          term_disable[t] = term.start_rule;
        end else if (before_swap) begin
          rule_used = term.swap_rule == fbp_pkg::SWAP_KEEP;
          term_disable[t] = term.swap_rule[1];
        end else begin
          rule_used = 1'b1;
        end
      end

      for (int unsigned r = 0; r < WINDOW_ROWS; r++) begin
        term_rows[t][r] = 1'b0;
        if (32'(term.check) < fbp_pkg::CHECKS_PER_ROUND) begin
          term_rows[t][r] = rule_used && 32'(term.offset) == r && cur_window_q[r][term.check];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    parity_rows_q    <= term_rows;
    parity_disable_q <= term_disable;
  end

  // detector values, merged into the round being assembled
  always_comb begin
    asm_detectors = asm_detectors_q;
    asm_enables   = asm_enables_q;
    for (int unsigned j = 0; j < GROUP_DETS; j++) begin
      logic        [fbp_pkg::DET_TERMS-1:0] used;
      logic        [fbp_pkg::DET_TERMS-1:0] disable_terms;
      logic                                 enable;
      int unsigned                          detector;

      for (int unsigned t = 0; t < fbp_pkg::DET_TERMS; t++) begin
        used[t] = |parity_rows_q[j*fbp_pkg::DET_TERMS+t];
      end
      disable_terms = parity_disable_q[j*fbp_pkg::DET_TERMS+:fbp_pkg::DET_TERMS];
      detector = 32'(parity_group_q) * GROUP_DETS + j;
      enable = detector < 32'(asm_meta_q.detectors) && disable_terms == '0;
      if (parity_valid_q) begin
        asm_detectors[detector] = enable && ^used;
        asm_enables[detector]   = enable;
      end
    end
  end

  assign asm_last = parity_valid_q && 32'(parity_group_q) == GROUPS - 1;
  assign asm_flushed = flush_i[patch_index(asm_meta_q.patch)];
  assign push = asm_last && !(asm_killed_q || asm_flushed);
  assign push_dropped = asm_last && (asm_killed_q || asm_flushed);

  always_ff @(posedge clk_i) begin
    asm_detectors_q <= asm_detectors;
    asm_enables_q   <= asm_enables;
  end

  always_comb begin
    push_round             = '0;
    push_round.patch       = asm_meta_q.patch;
    push_round.round       = asm_meta_q.round;
    push_round.start       = asm_meta_q.start;
    push_round.last_round  = asm_meta_q.last_round;
    push_round.stamp       = asm_meta_q.stamp;
    push_round.profile     = asm_meta_q.profile;
    push_round.phase       = asm_meta_q.phase;
    push_round.since_start = asm_meta_q.since_start;
    push_round.since_swap  = asm_meta_q.since_swap;
    push_round.detectors   = asm_detectors;
    push_round.enables     = asm_enables;
  end

  // two output slots, a round starts only when a slot is reserved for it
  assign pop = head_valid_q && det_ready_i;
  assign head_drop = head_valid_q && !pop && flush_i[patch_index(head_q.patch)];
  assign spare_drop = spare_valid_q && flush_i[patch_index(spare_q.patch)];
  assign head_keep = head_valid_q && !pop && !head_drop;
  assign spare_keep = spare_valid_q && !spare_drop;
  assign credits_released = CREDIT_W'(pop) + CREDIT_W'(head_drop) + CREDIT_W'(spare_drop) +
      CREDIT_W'(push_dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      credits_q     <= '0;
    end else begin
      credits_q <= credits_next;
      if (head_keep) begin
        spare_valid_q <= spare_keep || push;
      end else if (spare_keep) begin
        head_valid_q  <= 1'b1;
        spare_valid_q <= push;
      end else begin
        head_valid_q  <= push;
        spare_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!head_keep) begin
      if (spare_keep) begin
        head_q          <= spare_q;
        head_selected_q <= spare_selected_q;
      end else begin
        head_q          <= push_round;
        head_selected_q <= asm_meta_q.selected;
      end
    end
    if ((head_keep && !spare_keep) || (!head_keep && spare_keep)) begin
      spare_q          <= push_round;
      spare_selected_q <= asm_meta_q.selected;
    end
  end

  assign det_valid_o = head_valid_q;
  assign det_round_o = head_q;

  // profiles that rounds inside the former were or will be formed from
  always_comb begin
    profile_busy_o = '0;
    if ((cap_active_q || cap_done_q) && !cap_select_q && !cap_killed_q && cap_meta_q.selected) begin
      profile_busy_o[cap_meta_q.profile] = 1'b1;
    end
    if (next_busy_q && next_meta_q.selected) begin
      profile_busy_o[next_meta_q.profile] = 1'b1;
    end
    if ((issuing_q || term_valid_q) && cur_meta_q.selected) begin
      profile_busy_o[cur_meta_q.profile] = 1'b1;
    end
    if (asm_busy_q && asm_meta_q.selected) begin
      profile_busy_o[asm_meta_q.profile] = 1'b1;
    end
    if (head_valid_q && head_selected_q) begin
      profile_busy_o[head_q.profile] = 1'b1;
    end
    if (spare_valid_q && spare_selected_q) begin
      profile_busy_o[spare_q.profile] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (PATCHES >= 1 && PATCHES <= fbp_pkg::MAX_PATCHES)
    else $fatal(1, "patch count out of range");
    assert (GROUP_DETS * GROUPS == fbp_pkg::DETS_PER_ROUND)
    else $fatal(1, "detector groups do not cover a round");
  end

  // handshakes
  round_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_i && !round_ready_o |=> round_valid_i && $stable(
      round_beat_i
  ));

  det_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_valid_o && !det_ready_i && !flush_i[patch_index(
      det_round_o.patch
  )] |=> det_valid_o && $stable(
      det_round_o
  ));

  round_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_i |-> 32'(round_beat_i.patch) < PATCHES);

  beat_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && !beat_first |-> beat_next && round_beat_i.patch == cap_meta_q.patch &&
      round_beat_i.round == cap_meta_q.round);

  beat_last_flag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire |-> round_beat_i.last == beat_last);

  no_round_abandoned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && beat_first |-> !cap_active_q || cap_killed_q);

  // history reads stay inside the patch and its experiment
  history_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_read |-> 32'(hist_read_addr) / HIST_SLOTS == 32'(next_meta_q.patch));

  history_after_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_read |-> load_step_q != '0 && 32'(load_step_q) <= 32'(next_meta_q.since_start));

  history_write_own_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_write |-> !hist_read || hist_read_addr != hist_write_addr);

  // pipeline invariants
  credits_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits_q) <= OUT_SLOTS);

  credits_cover_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credits_q) >= 32'(head_valid_q) + 32'(spare_valid_q));

  slot_free_at_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !(head_keep && spare_keep));

  spare_behind_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> head_valid_q);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> !issuing_q && next_busy_q && next_loaded_q);

  window_loaded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_loaded_q |-> !load_issue && !landing_q);

  // the distances taken with the first beat would miss a commit in the same cycle
  first_beat_no_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && beat_first |-> !select_commit);

  logic [PATCH_IDX_W-1:0] select_index;

  assign select_index = patch_index(cap_meta_q.patch);

  patch_one_hot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_select_q |-> cap_patch_q == PATCHES'(1) << select_index);

  take_needs_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_commit && select_take |-> pending_valid_i[select_index]);

  // rounds of a patch leave in order
  fbp_pkg::round_t last_out_q[PATCHES];
  logic out_seen_q[PATCHES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        out_seen_q[p] <= 1'b0;
        last_out_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        if (flush_i[p]) begin
          out_seen_q[p] <= 1'b0;
        end else if (pop && patch_index(det_round_o.patch) == PATCH_IDX_W'(p)) begin
          out_seen_q[p] <= 1'b1;
          last_out_q[p] <= det_round_o.round;
        end
      end
    end
  end

  round_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && !det_round_o.start && out_seen_q[patch_index(
      det_round_o.patch
  )] |-> det_round_o.round == last_out_q[patch_index(
      det_round_o.patch
  )] + fbp_pkg::round_t'(1));
`endif

endmodule
