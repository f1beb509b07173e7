module fbp_det_former_select
  import fbp_det_former_pkg::*;
#(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    localparam int unsigned PATCHES = CFG.patches
) (
    input  logic                                                         clk_i,
    // rst_ni also gates the assertions, which verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                         beat_first_i,
    input  fbp_pkg::round_t                                              beat_round_i,
    input  logic              [          PATCHES-1:0]                    patch_i,
    input  fbp_pkg::round_t                                              round_i,
    input  logic                                                         start_i,
    input  logic                                                         commit_i,
    output selection_t                                                   selection_o,
    input  logic              [fbp_pkg::PROFILES-1:0][PHASE_COUNT_W-1:0] phase_counts_i,
    input  logic              [          PATCHES-1:0]                    pending_valid_i,
    input  fbp_pkg::profile_t [          PATCHES-1:0]                    pending_profile_i,
    input  fbp_pkg::phase_t   [          PATCHES-1:0]                    pending_phase_i,
    input  fbp_pkg::round_t   [          PATCHES-1:0]                    pending_round_i,
    output logic              [          PATCHES-1:0]                    select_taken_o,
    input  logic              [          PATCHES-1:0]                    flush_i,
    output logic              [          PATCHES-1:0]                    active_valid_o,
    output fbp_pkg::profile_t [          PATCHES-1:0]                    active_profile_o,
    output fbp_pkg::phase_t   [          PATCHES-1:0]                    active_phase_o,
    output fbp_pkg::round_t   [          PATCHES-1:0]                    boundary_round_o
);

  localparam since_t SINCE_MAX = '1;

  function automatic since_t saturate(fbp_pkg::round_t distance);
    return (distance > fbp_pkg::round_t'(SINCE_MAX)) ? SINCE_MAX : fbp_pkg::SINCE_W'(distance);
  endfunction

  // patch state
  logic                            started_q          [PATCHES];
  logic                            active_q           [PATCHES];
  fbp_pkg::profile_t               profile_q          [PATCHES];
  fbp_pkg::phase_t                 start_phase_q      [PATCHES];
  fbp_pkg::phase_t                 phase_q            [PATCHES];
  fbp_pkg::round_t                 start_round_q      [PATCHES];
  fbp_pkg::round_t                 boundary_q         [PATCHES];
  logic                            start_far_q        [PATCHES];
  logic                            swap_far_q         [PATCHES];
  logic              [PATCHES-1:0] select_taken_q;

  logic                            select_take;
  logic                            select_selected;
  fbp_pkg::profile_t               select_profile;
  fbp_pkg::phase_t                 select_phase;
  since_t                          select_since_start;
  since_t                          select_since_swap;

  // profile and phase of the round, in the cycle after its first beat
  // The outcome is formed for every patch as if the round were its own and then picked
  // with the one-hot patch of the first beat, so no subtraction or compare waits for the
  // patch decode.
  fbp_pkg::round_t                 start_distance_q   [PATCHES];
  fbp_pkg::round_t                 swap_distance_q    [PATCHES];

  // The distances to the stored rounds are taken with the first beat and saturated in
  // the next cycle. The stored rounds change only on a commit or a flush, and neither
  // can fall in that cycle and matter.
  always_ff @(posedge clk_i) begin
    if (beat_first_i) begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        start_distance_q[p] <= beat_round_i - start_round_q[p];
        swap_distance_q[p]  <= beat_round_i - boundary_q[p];
      end
    end
  end

  logic              [PATCHES-1:0] patch_fresh;
  logic              [PATCHES-1:0] patch_take;
  fbp_pkg::profile_t               patch_profile    [PATCHES];
  fbp_pkg::phase_t                 patch_phase      [PATCHES];
  since_t                          patch_since_start[PATCHES];
  since_t                          patch_since_swap [PATCHES];

  always_comb begin
    for (int unsigned p = 0; p < PATCHES; p++) begin
      fbp_pkg::round_t ahead;
      logic [PHASE_COUNT_W-1:0] phase_next;
      ahead = round_i - pending_round_i[p];
      patch_fresh[p] = !started_q[p] || start_i;
      patch_take[p] = pending_valid_i[p] && (patch_fresh[p] || !ahead[fbp_pkg::ROUND_W-1]);
      patch_profile[p] = patch_take[p] ? pending_profile_i[p] : profile_q[p];

      phase_next = PHASE_COUNT_W'(phase_q[p]) + PHASE_COUNT_W'(1);
      if (patch_take[p]) begin
        patch_phase[p] = pending_phase_i[p];
      end else if (patch_fresh[p]) begin
        patch_phase[p] = start_phase_q[p];
      end else if (phase_next >= phase_counts_i[profile_q[p]]) begin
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
    select_take = 1'b0;
    select_selected = 1'b0;
    select_profile = '0;
    select_phase = '0;
    select_since_start = '0;
    select_since_swap = '0;
    for (int unsigned p = 0; p < PATCHES; p++) begin
      if (patch_i[p]) begin
        select_take = select_take | patch_take[p];
        select_selected = select_selected | patch_take[p] | active_q[p];
        select_profile = select_profile | patch_profile[p];
        select_phase = select_phase | patch_phase[p];
        select_since_start = select_since_start | patch_since_start[p];
        select_since_swap = select_since_swap | patch_since_swap[p];
      end
    end
  end

  assign selection_o = '{
          selected: select_selected,
          profile: select_profile,
          phase: select_phase,
          since_start: select_since_start,
          since_swap: select_since_swap
      };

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
        select_taken_q[p] <= commit_i && patch_i[p] && patch_take[p];
        // a flush keeps the profile selection, so the next start round forms with it
        if (flush_i[p]) begin
          started_q[p]     <= 1'b0;
          phase_q[p]       <= '0;
          start_round_q[p] <= '0;
          boundary_q[p]    <= '0;
          start_far_q[p]   <= 1'b0;
          swap_far_q[p]    <= 1'b0;
        end else if (commit_i && patch_i[p]) begin
          started_q[p]   <= 1'b1;
          start_far_q[p] <= patch_since_start[p] == SINCE_MAX;
          swap_far_q[p]  <= patch_since_swap[p] == SINCE_MAX;
          phase_q[p]     <= patch_phase[p];
          if (patch_fresh[p]) begin
            start_round_q[p] <= round_i;
          end
          if (patch_fresh[p] || patch_take[p]) begin
            boundary_q[p] <= round_i;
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

`ifndef SYNTHESIS
  take_needs_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_i && select_take |-> (pending_valid_i & patch_i) != '0);
`endif

endmodule
