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

  import fbp_det_former_pkg::*;

  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned TERM_W = $bits(fbp_pkg::fbp_det_term_t);
  localparam int unsigned GROUP_DATA_W = GROUP_DETS * fbp_pkg::DET_TERMS * TERM_W;

  // round pipeline
  logic                                                             beat_first;
  logic          [                  PATCHES-1:0]                    round_patch;
  logic                                                             select_commit;
  selection_t                                                       selection;
  logic                                                             handoff;
  logic                                                             handoff_flushed;
  round_meta_t                                                      captured_meta;
  logic          [               DEF_ADDR_W-1:0]                    captured_base;
  logic          [fbp_pkg::CHECKS_PER_ROUND-1:0]                    captured_bits;
  logic          [        fbp_pkg::PROFILES-1:0]                    capture_busy;
  logic                                                             load_free;
  logic                                                             loaded_next;
  logic                                                             loaded_killed;
  round_meta_t                                                      loaded_meta;
  logic          [               DEF_ADDR_W-1:0]                    loaded_base;
  check_window_t                                                    loaded_window;
  logic          [        fbp_pkg::PROFILES-1:0]                    history_busy;
  logic                                                             start;
  logic                                                             slot_free;
  logic                                                             push;
  logic                                                             push_dropped;
  det_round_t                                                       push_round;
  logic                                                             push_selected;
  logic          [        fbp_pkg::PROFILES-1:0]                    forming_busy;
  logic          [        fbp_pkg::PROFILES-1:0]                    output_busy;

  // header tables and definition RAM
  logic                                                             definition_read;
  logic          [               DEF_ADDR_W-1:0]                    definition_addr;
  logic          [             GROUP_DATA_W-1:0]                    definition_data;
  logic          [        fbp_pkg::PROFILES-1:0][PHASE_COUNT_W-1:0] phase_counts;
  logic          [                  HEADERS-1:0][CHECK_COUNT_W-1:0] check_counts;
  logic          [                  HEADERS-1:0][  DET_COUNT_W-1:0] detector_counts;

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

  // capture and profile selection
  fbp_det_former_capture #(
      .CFG         (CFG),
      .round_beat_t(round_beat_t)
  ) u_capture (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .round_valid_i    (round_valid_i),
      .round_ready_o    (round_ready_o),
      .round_beat_i     (round_beat_i),
      .flush_i          (flush_i),
      .beat_first_o     (beat_first),
      .patch_o          (round_patch),
      .commit_o         (select_commit),
      .selection_i      (selection),
      .check_counts_i   (check_counts),
      .detector_counts_i(detector_counts),
      .load_free_i      (load_free),
      .handoff_o        (handoff),
      .flushed_o        (handoff_flushed),
      .meta_o           (captured_meta),
      .base_o           (captured_base),
      .bits_o           (captured_bits),
      .profile_busy_o   (capture_busy)
  );

  fbp_det_former_select #(
      .CFG(CFG)
  ) u_select (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .beat_first_i     (beat_first),
      .beat_round_i     (round_beat_i.round),
      .patch_i          (round_patch),
      .round_i          (captured_meta.round),
      .start_i          (captured_meta.start),
      .commit_i         (select_commit),
      .selection_o      (selection),
      .phase_counts_i   (phase_counts),
      .pending_valid_i  (pending_valid_i),
      .pending_profile_i(pending_profile_i),
      .pending_phase_i  (pending_phase_i),
      .pending_round_i  (pending_round_i),
      .select_taken_o   (select_taken_o),
      .flush_i          (flush_i),
      .active_valid_o   (active_valid_o),
      .active_profile_o (active_profile_o),
      .active_phase_o   (active_phase_o),
      .boundary_round_o (boundary_round_o)
  );

  // history load
  fbp_det_former_history #(
      .CFG(CFG)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .handoff_i     (handoff),
      .flushed_i     (handoff_flushed),
      .meta_i        (captured_meta),
      .base_i        (captured_base),
      .bits_i        (captured_bits),
      .flush_i       (flush_i),
      .start_i       (start),
      .load_free_o   (load_free),
      .loaded_next_o (loaded_next),
      .killed_o      (loaded_killed),
      .meta_o        (loaded_meta),
      .base_o        (loaded_base),
      .window_o      (loaded_window),
      .profile_busy_o(history_busy)
  );

  // forming
  fbp_det_former_terms #(
      .CFG        (CFG),
      .det_round_t(det_round_t)
  ) u_terms (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .loaded_next_i    (loaded_next),
      .killed_i         (loaded_killed),
      .meta_i           (loaded_meta),
      .base_i           (loaded_base),
      .window_i         (loaded_window),
      .slot_free_i      (slot_free),
      .start_o          (start),
      .definition_read_o(definition_read),
      .definition_addr_o(definition_addr),
      .definition_data_i(definition_data),
      .flush_i          (flush_i),
      .push_o           (push),
      .push_dropped_o   (push_dropped),
      .push_round_o     (push_round),
      .push_selected_o  (push_selected),
      .profile_busy_o   (forming_busy)
  );

  // output slots
  fbp_det_former_output #(
      .CFG        (CFG),
      .det_round_t(det_round_t)
  ) u_output (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .slot_free_o    (slot_free),
      .push_i         (push),
      .push_dropped_i (push_dropped),
      .push_round_i   (push_round),
      .push_selected_i(push_selected),
      .flush_i        (flush_i),
      .det_valid_o    (det_valid_o),
      .det_ready_i    (det_ready_i),
      .det_round_o    (det_round_o),
      .profile_busy_o (output_busy)
  );

  // profiles that rounds inside the former were or will be formed from
  assign profile_busy_o = capture_busy | history_busy | forming_busy | output_busy;

`ifndef SYNTHESIS
  initial begin
    assert (PATCHES >= 1 && PATCHES <= fbp_pkg::MAX_PATCHES)
    else $fatal(1, "patch count out of range");
  end

  // formed rounds at the port
  det_patch_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_valid_o |-> 32'(det_round_o.patch) < PATCHES);

  det_phase_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_valid_o |-> 32'(det_round_o.phase) < fbp_pkg::PHASES);

  table_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_valid_i && !table_ready_o |=> table_valid_i && $stable(
      table_flit_i
  ));

  // stage hand-offs
  handoff_into_free_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff |-> load_free);

  start_with_free_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> $past(slot_free));

  // selections per patch
  for (genvar p = 0; p < PATCHES; p++) begin : g_selection_check
    taken_when_pending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_taken_o[p] |-> $past(pending_valid_i[p]));

    // a flush keeps the selection and restarts the phase and boundary
    flush_keeps_selection_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i[p] |=> active_valid_o[p] == $past(active_valid_o[p]) &&
        active_profile_o[p] == $past(active_profile_o[p]) && active_phase_o[p] == '0 &&
        boundary_round_o[p] == '0);
  end
`endif

endmodule
