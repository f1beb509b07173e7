module fbp_det_former_terms
  import fbp_det_former_pkg::*;
#(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type det_round_t = fbp_pkg::fbp_det_round_t,
    localparam int unsigned PATCHES = CFG.patches,
    localparam int unsigned TERM_W = $bits(fbp_pkg::fbp_det_term_t),
    localparam int unsigned GROUP_TERMS = GROUP_DETS * fbp_pkg::DET_TERMS,
    localparam int unsigned GROUP_DATA_W = GROUP_TERMS * TERM_W
) (
    input  logic                                  clk_i,
    // rst_ni also gates the assertions, which verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  loaded_next_i,
    input  logic                                  killed_i,
    input  round_meta_t                           meta_i,
    input  logic          [       DEF_ADDR_W-1:0] base_i,
    input  check_window_t                         window_i,
    input  logic                                  slot_free_i,
    output logic                                  start_o,
    output logic                                  definition_read_o,
    output logic          [       DEF_ADDR_W-1:0] definition_addr_o,
    input  logic          [     GROUP_DATA_W-1:0] definition_data_i,
    input  logic          [          PATCHES-1:0] flush_i,
    output logic                                  push_o,
    output logic                                  push_dropped_o,
    output det_round_t                            push_round_o,
    output logic                                  push_selected_o,
    output logic          [fbp_pkg::PROFILES-1:0] profile_busy_o
);

  localparam int unsigned PATCH_IDX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned PATCH_INDEXES = 2 ** PATCH_IDX_W;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // patch numbers are below CFG.patches, so the high bits never count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PATCH_IDX_W-1:0] patch_index(fbp_pkg::patch_t patch);
    return PATCH_IDX_W'(patch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // flush flags cover every index value, so that no read passes their end
  logic [PATCH_INDEXES-1:0] patch_flush;

  assign patch_flush = PATCH_INDEXES'(flush_i);

  logic                                        start;
  logic                                        start_q;
  logic                                        start_next;
  logic                                        issuing_next;
  logic                                        issuing_q;
  logic                                        issue;
  logic          [                GROUP_W-1:0] group_q;
  logic          [                GROUP_W-1:0] issue_group;
  logic          [             DEF_ADDR_W-1:0] def_addr_q;
  check_window_t                               cur_window_q;
  round_meta_t                                 cur_meta_q;
  logic                                        cur_killed_q;
  logic                                        term_valid_q;
  logic          [                GROUP_W-1:0] term_group_q;
  logic          [           GROUP_DATA_W-1:0] definition_q;
  logic          [            GROUP_TERMS-1:0] term_disable;
  logic                                        parity_valid_q;
  logic          [                GROUP_W-1:0] parity_group_q;
  logic          [            GROUP_TERMS-1:0] parity_disable_q;
  round_meta_t                                 asm_meta_q;
  logic                                        asm_killed_q;
  logic                                        asm_busy_q;
  logic          [fbp_pkg::DETS_PER_ROUND-1:0] asm_detectors_q;
  logic          [fbp_pkg::DETS_PER_ROUND-1:0] asm_enables_q;
  logic          [fbp_pkg::DETS_PER_ROUND-1:0] asm_detectors;
  logic          [fbp_pkg::DETS_PER_ROUND-1:0] asm_enables;
  logic                                        asm_last;
  logic                                        asm_flushed;

  // outcomes of each term by window row
  logic          [            WINDOW_ROWS-1:0] term_rows        [GROUP_TERMS];
  logic          [            WINDOW_ROWS-1:0] parity_rows_q    [GROUP_TERMS];

  // forming, one group of four detectors per cycle
  // start is registered from the next state of its terms, so each definition row is read
  // a cycle before its group issues and reaches the terms from a register
  assign issuing_next = issue && 32'(issue_group) != GROUPS - 1;
  assign start_next = loaded_next_i && !issuing_next && slot_free_i;

  assign start = start_q;
  assign issue = start || issuing_q;
  assign issue_group = start ? '0 : group_q;
  assign definition_read_o = start_next || issuing_next;
  assign definition_addr_o = start_next ? base_i : def_addr_q;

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
        cur_killed_q <= killed_i || patch_flush[patch_index(meta_i.patch)];
      end else if (patch_flush[patch_index(cur_meta_q.patch)]) begin
        cur_killed_q <= 1'b1;
      end
      if (term_valid_q && term_group_q == '0) begin
        asm_killed_q <= cur_killed_q || patch_flush[patch_index(cur_meta_q.patch)];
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
    def_addr_q   <= definition_addr_o + DEF_ADDR_W'(1);
    definition_q <= definition_data_i;
    if (start) begin
      cur_window_q <= window_i;
      cur_meta_q   <= meta_i;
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
  assign asm_flushed = patch_flush[patch_index(asm_meta_q.patch)];
  assign push_o = asm_last && !(asm_killed_q || asm_flushed);
  assign push_dropped_o = asm_last && (asm_killed_q || asm_flushed);

  always_ff @(posedge clk_i) begin
    asm_detectors_q <= asm_detectors;
    asm_enables_q   <= asm_enables;
  end

  always_comb begin
    push_round_o             = '0;
    push_round_o.patch       = asm_meta_q.patch;
    push_round_o.round       = asm_meta_q.round;
    push_round_o.start       = asm_meta_q.start;
    push_round_o.last_round  = asm_meta_q.last_round;
    push_round_o.stamp       = asm_meta_q.stamp;
    push_round_o.profile     = asm_meta_q.profile;
    push_round_o.phase       = asm_meta_q.phase;
    push_round_o.since_start = asm_meta_q.since_start;
    push_round_o.since_swap  = asm_meta_q.since_swap;
    push_round_o.detectors   = asm_detectors;
    push_round_o.enables     = asm_enables;
  end

  assign start_o         = start;
  assign push_selected_o = asm_meta_q.selected;

  always_comb begin
    profile_busy_o = '0;
    if ((issuing_q || term_valid_q) && cur_meta_q.selected) begin
      profile_busy_o[cur_meta_q.profile] = 1'b1;
    end
    if (asm_busy_q && asm_meta_q.selected) begin
      profile_busy_o[asm_meta_q.profile] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (GROUP_DETS * GROUPS == fbp_pkg::DETS_PER_ROUND)
    else $fatal(1, "detector groups do not cover a round");
  end

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !issuing_q);

  // images keep a term's check below the checks of a round, so the window is read in range
  fbp_pkg::fbp_det_term_t [GROUP_TERMS-1:0] group_terms;

  assign group_terms = definition_q;

  for (genvar t = 0; t < GROUP_TERMS; t++) begin : g_term_range
    term_check_in_round_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        term_valid_q && group_terms[t].valid &&
        32'(term_group_q) * GROUP_DETS + t / fbp_pkg::DET_TERMS < 32'(cur_meta_q.detectors) |->
        32'(group_terms[t].check) < fbp_pkg::CHECKS_PER_ROUND);
  end
`endif

endmodule
