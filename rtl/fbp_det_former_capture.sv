module fbp_det_former_capture
  import fbp_det_former_pkg::*;
#(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type round_beat_t = fbp_pkg::fbp_round_beat_t,
    localparam int unsigned PATCHES = CFG.patches
) (
    input  logic                                                           clk_i,
    // rst_ni also gates the assertions, which verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                           round_valid_i,
    output logic                                                           round_ready_o,
    input  round_beat_t                                                    round_beat_i,
    input  logic        [                  PATCHES-1:0]                    flush_i,
    output logic                                                           beat_first_o,
    output logic        [                  PATCHES-1:0]                    patch_o,
    output logic                                                           commit_o,
    input  selection_t                                                     selection_i,
    input  logic        [                  HEADERS-1:0][CHECK_COUNT_W-1:0] check_counts_i,
    input  logic        [                  HEADERS-1:0][  DET_COUNT_W-1:0] detector_counts_i,
    input  logic                                                           load_free_i,
    output logic                                                           handoff_o,
    output logic                                                           flushed_o,
    output round_meta_t                                                    meta_o,
    output logic        [               DEF_ADDR_W-1:0]                    base_o,
    output logic        [fbp_pkg::CHECKS_PER_ROUND-1:0]                    bits_o,
    output logic        [        fbp_pkg::PROFILES-1:0]                    profile_busy_o
);

  localparam int unsigned PATCH_IDX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned PATCH_INDEXES = 2 ** PATCH_IDX_W;
  localparam int unsigned HEADER_W = $clog2(HEADERS);
  localparam int unsigned BEAT_IDX_W = $clog2(fbp_pkg::ROUND_BEATS);
  localparam int unsigned LAST_BEAT = fbp_pkg::ROUND_BEATS - 1;
  localparam int unsigned TAIL_W = fbp_pkg::CHECKS_PER_ROUND - LAST_BEAT * fbp_pkg::AXIS_DATA_W;

  // patch numbers are below CFG.patches (round_patch_a), so the high bits never count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PATCH_IDX_W-1:0] patch_index(fbp_pkg::patch_t patch);
    return PATCH_IDX_W'(patch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // flush flags cover every index value, so that no read passes their end
  logic [PATCH_INDEXES-1:0] patch_flush;

  assign patch_flush = PATCH_INDEXES'(flush_i);

  function automatic logic [HEADER_W-1:0] header_index(fbp_pkg::profile_t profile,
                                                       fbp_pkg::phase_t phase);
    return HEADER_W'(profile) * HEADER_W'(fbp_pkg::PHASES) + HEADER_W'(phase);
  endfunction

  logic                                        cap_active_q;
  logic                                        cap_done_q;
  logic                                        cap_killed_q;
  logic                                        cap_select_q;
  logic                                        cap_lookup_q;
  logic        [               BEAT_IDX_W-1:0] cap_beat_q;
  logic        [                  PATCHES-1:0] cap_patch_q;
  round_meta_t                                 cap_meta_q;
  logic        [            CHECK_COUNT_W-1:0] cap_checks_q;
  logic        [               DEF_ADDR_W-1:0] cap_base_q;
  logic        [fbp_pkg::CHECKS_PER_ROUND-1:0] cap_bits_q;
  logic                                        cap_flushed;
  logic                                        beat_fire;
  logic                                        beat_first;
  logic                                        beat_next;
  logic                                        beat_last;
  logic                                        handoff;
  logic                                        select_commit;
  logic        [fbp_pkg::CHECKS_PER_ROUND-1:0] check_mask;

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
        cap_killed_q <= patch_flush[patch_index(round_beat_i.patch)];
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
      cap_meta_q.selected    <= selection_i.selected;
      cap_meta_q.profile     <= selection_i.profile;
      cap_meta_q.phase       <= selection_i.phase;
      cap_meta_q.since_start <= selection_i.since_start;
      cap_meta_q.since_swap  <= selection_i.since_swap;
    end
    if (cap_lookup_q) begin
      if (cap_meta_q.selected && 32'(cap_meta_q.phase) < fbp_pkg::PHASES) begin
        cap_meta_q.detectors <= detector_counts_i[header_index(
            cap_meta_q.profile, cap_meta_q.phase
        )];
        cap_checks_q <= check_counts_i[header_index(cap_meta_q.profile, cap_meta_q.phase)];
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

  // the selection is applied in the cycle after the first beat
  assign select_commit = cap_select_q && !(cap_killed_q || cap_flushed);

  // handoff to the history load, outcomes past the phase's checks read as zero
  assign handoff = cap_done_q && !cap_killed_q && load_free_i;
  assign round_ready_o = !cap_done_q || handoff || cap_killed_q;

  always_comb begin
    for (int unsigned c = 0; c < fbp_pkg::CHECKS_PER_ROUND; c++) begin
      check_mask[c] = c < 32'(cap_checks_q);
    end
  end

  assign beat_first_o = beat_fire && beat_first;
  assign patch_o      = cap_patch_q;
  assign commit_o     = select_commit;
  assign handoff_o    = handoff;
  assign flushed_o    = cap_flushed;
  assign meta_o       = cap_meta_q;
  assign base_o       = cap_base_q;
  assign bits_o       = cap_bits_q & check_mask;

  always_comb begin
    profile_busy_o = '0;
    if ((cap_active_q || cap_done_q) && !cap_select_q && !cap_killed_q && cap_meta_q.selected) begin
      profile_busy_o[cap_meta_q.profile] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // handshakes
  round_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_i && !round_ready_o |=> round_valid_i && $stable(
      round_beat_i
  ));

  round_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_i |-> 32'(round_beat_i.patch) < PATCHES);

  // the register unit refuses a starting phase past the phase count, and activation a count
  // above PHASES, so the header tables are read inside their range
  lookup_phase_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_lookup_q && cap_meta_q.selected |-> 32'(cap_meta_q.phase) < fbp_pkg::PHASES);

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

  // the distances taken with the first beat would miss a commit in the same cycle
  first_beat_no_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && beat_first |-> !select_commit);

  patch_one_hot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_select_q |-> cap_patch_q == PATCHES'(1) << patch_index(
      cap_meta_q.patch
  ));
`endif

endmodule
