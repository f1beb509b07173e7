module fbp_fair_sched
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input logic   clk_i,
    input logic   rst_ni,
    input stamp_t stamp_i,

    input  fbp_job_request_t [CFG.patches-1:0] request_i,
    output fbp_job_grant_t                     grant_o,

    input logic [CFG.engines-1:0] drain_i,

    input  fbp_engine_to_sched_t [CFG.engines-1:0] engine_i,
    output fbp_sched_to_engine_t [CFG.engines-1:0] engine_o,

    input iter_t                                    guaranteed_i,
    input iter_t                                    maximum_i,
    input iter_t            [CFG.patches-1:0]       weight_i,
    input logic             [CFG.patches-1:0]       osd_enable_i,
    input iter_t            [CFG.patches-1:0]       osd_extras_i,
    input window_t          [CFG.patches-1:0]       commit_i,
    input window_t          [CFG.patches-1:0]       window_i,
    input logic             [CFG.patches-1:0][15:0] period_i,
    input logic             [CFG.patches-1:0]       flush_i,
    input logic             [CFG.patches-1:0]       halt_i,
    input fbp_round_event_t                         round_event_i,

    output logic [CFG.engines-1:0][JOB_LEN_W+1:0] occupancy_o,
    output logic [CFG.patches-1:0]                due_o
);

  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned ENGINE_INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int unsigned CREDIT_W = $clog2(MAX_EXTRA + 1);
  localparam int unsigned MARGIN = 8;
  localparam int unsigned SETTLE = 8;
  localparam int unsigned CHARGE_W = $clog2((2 ** ITER_W - 1) * iteration_slots(MAX_WINDOW) + 1);

  typedef logic signed [STAMP_W-1:0] distance_t;
  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;
  typedef logic [ENGINE_INDEX_W-1:0] engine_index_t;

  // timetable
  logic [PATCHES-1:0] request_valid;
  logic [ENGINES-1:0] engine_idle;
  logic [ENGINES-1:0] engine_stored;
  logic [ENGINES-1:0] engine_ending;
  logic [ENGINES-1:0] eligible;
  logic engine_found;
  engine_index_t engine_pick;
  stamp_t [ENGINES-1:0] reserved;
  logic [ENGINES-1:0] ended;
  stamp_t [ENGINES-1:0] guaranteed_end;
  logic [ENGINES-1:0] has_extra;
  logic [ENGINES-1:0] pending;
  logic halted_found;
  engine_index_t halted_engine;
  logic halted_late;
  stamp_t halted_floor;
  stamp_t halted_job_end;
  logic [PATCHES-1:0] granted;
  patch_index_t round_robin;
  stamp_t [PATCHES-1:0] job_end;
  logic [PATCHES-1:0] job_end_passed;
  logic [PATCHES-1:0] predicted;
  logic [PATCHES-1:0] prediction_passed;
  stamp_t [PATCHES-1:0] prediction;
  stamp_t [PATCHES-1:0] first_lead;
  logic [PATCHES-1:0] first_predict;
  logic [PATCHES-1:0][CREDIT_W-1:0] credit;
  logic [PATCHES-1:0] ending;
  stamp_t [PATCHES-1:0] end_round;

  logic grant;
  logic revoke;
  logic halted_revoke;
  logic cut;
  logic [ENGINES-1:0] cut_mask;
  iter_t grant_extra;
  logic grant_osd;
  logic [CREDIT_W-1:0] grant_spent;
  stamp_t grant_reserved;
  stamp_t grant_job_end;
  stamp_t revoke_reserved_q;
  stamp_t revoke_job_end_q;
  stamp_t cut_reserved;
  stamp_t cut_job_end;
  logic settled;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      request_valid[patch] = request_i[patch].valid;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_idle[engine]   = engine_i[engine].idle;
      engine_stored[engine] = engine_i[engine].stored;
      engine_ending[engine] = engine_i[engine].ending;
    end
  end

  // stages 1 and 2
  logic [PATCHES-1:0] entered;
  logic [PATCHES-1:0][PATCHES-1:0] predicted_before;
  logic chosen_valid;
  logic [PATCHES-1:0] chosen;
  patch_index_t chosen_patch;
  stamp_t chosen_deadline;
  window_t chosen_window;
  logic [JOB_LEN_W-1:0] chosen_flits;
  logic chosen_final;
  logic chosen_overdue;
  logic [PATCHES-1:0] uncovered;
  logic pinned_uncovered;
  logic [ENGINES-1:0] chosen_revoke_mask;
  logic chosen_revoke_need;
  logic [CHARGE_W-1:0] guaranteed_time[MAX_WINDOW+1];

  fbp_fair_sched_order #(
      .CFG(CFG)
  ) u_order (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .stamp_i            (stamp_i),
      .request_i          (request_i),
      .granted_i          (granted),
      .job_end_i          (job_end),
      .job_end_passed_i   (job_end_passed),
      .predicted_i        (predicted),
      .prediction_passed_i(prediction_passed),
      .prediction_i       (prediction),
      .round_robin_i      (round_robin),
      .reserved_i         (reserved),
      .ended_i            (ended),
      .has_extra_i        (has_extra),
      .guaranteed_end_i   (guaranteed_end),
      .stored_i           (engine_stored),
      .pending_i          (pending),
      .guaranteed_time_i  (guaranteed_time),
      .entered_o          (entered),
      .predicted_before_o (predicted_before),
      .chosen_valid_o     (chosen_valid),
      .chosen_o           (chosen),
      .chosen_patch_o     (chosen_patch),
      .chosen_deadline_o  (chosen_deadline),
      .chosen_window_o    (chosen_window),
      .chosen_flits_o     (chosen_flits),
      .chosen_final_o     (chosen_final),
      .chosen_overdue_o   (chosen_overdue),
      .uncovered_o        (uncovered),
      .pinned_uncovered_o (pinned_uncovered),
      .revoke_mask_o      (chosen_revoke_mask),
      .revoke_need_o      (chosen_revoke_need)
  );

  // stages 3 to 7
  logic staged_valid;
  patch_index_t staged_patch;
  stamp_t staged_deadline;
  window_t staged_window;
  logic [JOB_LEN_W-1:0] staged_flits;
  iter_t staged_extra;
  logic staged_osd;
  logic [CREDIT_W-1:0] staged_spent;
  iter_t staged_guaranteed;
  iter_t staged_maximum;
  logic [PATCHES-1:0] staged_chosen;
  logic staged_match;
  logic staged_final;
  stamp_t base_reserved;
  stamp_t full_reserved;
  stamp_t base_job_end;
  stamp_t full_job_end;
  stamp_t staged_guaranteed_end;
  logic [CREDIT_W-1:0] available;
  logic predict;
  stamp_t predicted_round;
  logic urgent;
  logic [ENGINES-1:0] revoke_mask;
  logic revoke_need;

  fbp_fair_sched_choice #(
      .CFG(CFG)
  ) u_choice (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .stamp_i            (stamp_i),
      .guaranteed_i       (guaranteed_i),
      .maximum_i          (maximum_i),
      .weight_i           (weight_i),
      .osd_enable_i       (osd_enable_i),
      .osd_extras_i       (osd_extras_i),
      .commit_i           (commit_i),
      .window_i           (window_i),
      .period_i           (period_i),
      .prediction_i       (prediction),
      .credit_i           (credit),
      .predicted_before_i (predicted_before),
      .request_i          (request_i),
      .ending_i           (ending),
      .end_round_i        (end_round),
      .chosen_valid_i     (chosen_valid),
      .chosen_i           (chosen),
      .chosen_patch_i     (chosen_patch),
      .chosen_deadline_i  (chosen_deadline),
      .chosen_window_i    (chosen_window),
      .chosen_flits_i     (chosen_flits),
      .chosen_final_i     (chosen_final),
      .chosen_overdue_i   (chosen_overdue),
      .uncovered_i        (uncovered),
      .pinned_uncovered_i (pinned_uncovered),
      .revoke_mask_i      (chosen_revoke_mask),
      .revoke_need_i      (chosen_revoke_need),
      .staged_valid_o     (staged_valid),
      .staged_patch_o     (staged_patch),
      .staged_deadline_o  (staged_deadline),
      .staged_window_o    (staged_window),
      .staged_flits_o     (staged_flits),
      .staged_extra_o     (staged_extra),
      .staged_osd_o       (staged_osd),
      .staged_spent_o     (staged_spent),
      .staged_guaranteed_o(staged_guaranteed),
      .staged_maximum_o   (staged_maximum),
      .staged_chosen_o    (staged_chosen),
      .staged_match_o     (staged_match),
      .staged_final_o     (staged_final),
      .base_reserved_o    (base_reserved),
      .full_reserved_o    (full_reserved),
      .base_job_end_o     (base_job_end),
      .full_job_end_o     (full_job_end),
      .guaranteed_end_o   (staged_guaranteed_end),
      .available_o        (available),
      .predict_o          (predict),
      .predicted_round_o  (predicted_round),
      .urgent_o           (urgent),
      .revoke_mask_o      (revoke_mask),
      .revoke_need_o      (revoke_need),
      .guaranteed_time_o  (guaranteed_time),
      .first_lead_o       (first_lead),
      .first_predict_o    (first_predict)
  );

  fbp_fair_sched_timetable #(
      .CFG(CFG)
  ) u_timetable (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .stamp_i                (stamp_i),
      .request_valid_i        (request_valid),
      .flush_i                (flush_i),
      .halt_i                 (halt_i),
      .round_event_i          (round_event_i),
      .first_lead_i           (first_lead),
      .first_predict_i        (first_predict),
      .drain_i                (drain_i),
      .idle_i                 (engine_idle),
      .stored_i               (engine_stored),
      .ending_i               (engine_ending),
      .settled_i              (settled),
      .grant_i                (grant),
      .grant_patch_i          (staged_patch),
      .grant_flits_i          (staged_flits),
      .grant_extra_i          (grant_extra),
      .grant_osd_i            (grant_osd),
      .grant_spent_i          (grant_spent),
      .grant_chosen_i         (staged_chosen),
      .grant_final_i          (staged_final),
      .grant_reserved_i       (grant_reserved),
      .grant_job_end_i        (grant_job_end),
      .grant_guaranteed_end_i (staged_guaranteed_end),
      .grant_available_i      (available),
      .grant_predict_i        (predict),
      .grant_predicted_round_i(predicted_round),
      .revoke_i               (cut),
      .revoke_mask_i          (cut_mask),
      .revoke_reserved_i      (cut_reserved),
      .revoke_job_end_i       (cut_job_end),
      .eligible_o             (eligible),
      .engine_found_o         (engine_found),
      .engine_pick_o          (engine_pick),
      .reserved_o             (reserved),
      .ended_o                (ended),
      .guaranteed_end_o       (guaranteed_end),
      .has_extra_o            (has_extra),
      .pending_o              (pending),
      .occupancy_o            (occupancy_o),
      .granted_o              (granted),
      .round_robin_o          (round_robin),
      .job_end_o              (job_end),
      .job_end_passed_o       (job_end_passed),
      .predicted_o            (predicted),
      .prediction_passed_o    (prediction_passed),
      .prediction_o           (prediction),
      .credit_o               (credit),
      .ending_o               (ending),
      .end_round_o            (end_round),
      .halted_found_o         (halted_found),
      .halted_engine_o        (halted_engine),
      .halted_late_o          (halted_late),
      .halted_floor_o         (halted_floor),
      .halted_job_end_o       (halted_job_end)
  );

  // The staged job still stands only while its request is unchanged. The payload was compared
  // a cycle ahead, and a request keeps its payload while it is raised.
  logic staged_current;
  logic others_waiting;
  logic [3:0] settle_q;

  assign settled = settle_q == '0;

  assign staged_current = staged_match && |(staged_chosen & request_valid & ~granted);

  // A halted patch's revocation goes first, so that it follows the halt within a settling time,
  // and so does that of an ending patch's job which holds back its own final job.
  assign grant = settled && !halted_found && staged_valid && staged_current && engine_found;
  assign revoke = settled && !halted_found && staged_valid && staged_current && !engine_found &&
      urgent && revoke_need && (revoke_mask != '0);

  assign others_waiting = |(entered & ~staged_chosen);
  assign grant_extra = others_waiting ? '0 : staged_extra;
  assign grant_osd = !others_waiting && staged_osd;
  assign grant_spent = others_waiting ? '0 : staged_spent;
  assign grant_reserved = others_waiting ? base_reserved : full_reserved;
  assign grant_job_end = others_waiting ? base_job_end : full_job_end;

  // reservation and job end of a revocation in this cycle, from last cycle's stamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revoke_reserved_q <= '0;
      revoke_job_end_q  <= '0;
    end else begin
      revoke_reserved_q <= stamp_i + stamp_t'(REVOKE_CYCLES + 1);
      revoke_job_end_q  <= stamp_i + stamp_t'(REVOKE_CYCLES + WIND_DOWN + 1);
    end
  end

  // The engine still runs the guaranteed iterations of a job cut on this path, so the cut never
  // ends before them.
  assign halted_revoke = settled && halted_found;
  assign cut = revoke || halted_revoke;
  assign cut_mask = halted_revoke ? ENGINES'(1) << halted_engine : revoke_mask;
  assign cut_reserved = (revoke || halted_late) ? revoke_reserved_q : halted_floor;
  assign cut_job_end = (revoke || halted_late) ? revoke_job_end_q : halted_job_end;

  always_comb begin
    grant_o        = '0;
    grant_o.valid  = grant;
    grant_o.patch  = patch_t'(staged_patch);
    grant_o.engine = engine_t'(engine_pick);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (grant || cut) begin
      settle_q <= 4'(SETTLE);
    end else if (!settled) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  // engine sideband, a start flips the engine's job tag and a revoke names the latest job
  logic [ENGINES-1:0] tag_q;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_sideband
    logic engine_start;

    assign engine_start = grant && (engine_pick == engine_index_t'(engine));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q[engine]    <= 1'b0;
        engine_o[engine] <= '0;
      end else begin
        tag_q[engine]               <= tag_q[engine] ^ engine_start;
        engine_o[engine]            <= '0;
        engine_o[engine].start      <= engine_start;
        engine_o[engine].tag        <= tag_q[engine] ^ engine_start;
        engine_o[engine].guaranteed <= staged_guaranteed;
        engine_o[engine].extra      <= grant_extra;
        engine_o[engine].osd        <= grant_osd;
        engine_o[engine].revoke     <= cut && cut_mask[engine];
      end
    end
  end

  assign due_o = job_end_passed;

  // the other progress reports stay unused, so no decision follows an engine's actual progress
  logic unused_engine;

  always_comb begin
    unused_engine = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      unused_engine ^= engine_i[engine].iteration_done ^
          (^engine_i[engine].iterations) ^ (^engine_i[engine].patch);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (SETTLE + 1 >= GRANT_SPACING)
    else $fatal(1, "settling time shorter than the packet reader's job time");
  end

  iter_t headroom;

  assign headroom = (staged_maximum > staged_guaranteed) ? staged_maximum - staged_guaranteed : '0;

  grant_to_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> request_i[grant_o.patch[PATCH_INDEX_W-1:0]].valid);

  grant_to_entered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> entered[staged_patch]);

  grant_to_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> eligible[grant_o.engine[ENGINE_INDEX_W-1:0]]);

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_request_check
    request_holds_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) request_i[patch].valid && $past(
        request_i[patch].valid
    ) && $past(
        rst_ni
    ) |-> $stable(
        request_i[patch]
    ));
  end

  grant_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> (grant_job_end == grant_reserved + stamp_t'(WIND_DOWN)) &&
      (grant_reserved - staged_guaranteed_end == stamp_t'(CHARGE_UNLOAD) +
       stamp_t'(extra_time(32'(grant_extra), 32'(staged_window))) +
       (grant_osd ? stamp_t'(osd_time(32'(staged_window))) : '0)));

  revoke_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut |-> (cut_job_end == cut_reserved + stamp_t'(WIND_DOWN)) &&
      ((!revoke && !halted_late) || (cut_reserved == stamp_i + stamp_t'(REVOKE_CYCLES))));

  no_start_while_stored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> !pending[engine_pick] && !engine_stored[engine_pick]);

  // tag of each engine's latest start, taken from the sideband itself
  logic [ENGINES-1:0] started_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_tag_q <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_o[engine].start) begin
          started_tag_q[engine] <= engine_o[engine].tag;
        end
      end
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_tag_check
    start_flips_tag_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        engine_o[engine].start |-> engine_o[engine].tag != started_tag_q[engine]);

    revoke_names_latest_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (engine_o[engine].revoke || engine_o[engine].grant_extra) |->
        !engine_o[engine].start && (engine_o[engine].tag == started_tag_q[engine]));
  end

  one_grant_per_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |=> !(grant_o.valid && (grant_o.patch == $past(
      grant_o.patch
  ))));

  settle_after_decision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant || cut) |=> !(grant || cut) [* SETTLE]);

  // the load term holds only while no grant waits for the packet streams' shared reader
  grant_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |=> !grant_o.valid [* GRANT_SPACING - 1]);

  grant_or_revoke_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant && cut));

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_revoke_check
    logic revoked_past_guaranteed;

    assign revoked_past_guaranteed = distance_t'(stamp_i - guaranteed_end[engine]) >= 0;

    revoke_candidate_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        revoke && revoke_mask[engine] |->
        !ended[engine] && has_extra[engine] && revoked_past_guaranteed);

    // under the timetable an engine has taken its job's packet before its reservation ends
    revoke_to_started_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        revoke && revoke_mask[engine] |-> !pending[engine]);
  end

  halted_revoke_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_revoke |-> $onehot(cut_mask));

  no_extras_while_others_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && others_waiting |-> (grant_extra == '0) && !grant_osd);

  extras_within_deadline_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && ((grant_extra != '0) || grant_osd) |->
      distance_t'(staged_deadline - grant_reserved) >= distance_t'(WIND_DOWN + MARGIN));

  // An ending patch's regular job placed with extras or the pass leaves its final job's entry
  // free, once its end round is five cycles old and so has reached stage 3.
  logic [PATCHES-1:0] ending_seen_q;
  stamp_t [PATCHES-1:0] end_round_seen_q;
  logic [PATCHES-1:0][2:0] end_age_q;
  logic [PATCHES-1:0][2:0] end_age;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      end_age[patch] = (!ending[patch] || !ending_seen_q[patch] ||
                        (end_round_seen_q[patch] != end_round[patch])) ? '0 : end_age_q[patch];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ending_seen_q    <= '0;
      end_round_seen_q <= '0;
      end_age_q        <= '0;
    end else begin
      ending_seen_q    <= ending;
      end_round_seen_q <= end_round;
      for (int patch = 0; patch < PATCHES; patch++) begin
        end_age_q[patch] <= !ending[patch] ? '0 :
            (end_age[patch] == 3'd7) ? 3'd7 : end_age[patch] + 1'b1;
      end
    end
  end

  own_final_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && !staged_final && ending[staged_patch] && (end_age[staged_patch] >= 3'd5) &&
      ((grant_extra != '0) || grant_osd) |->
      distance_t'(end_round[staged_patch] - grant_job_end) >= distance_t'(MARGIN));

  // An ending patch whose job end lies after its end round's entry gives up the extras and the
  // pass of its job within one revocation's settling time for every engine.
  localparam int unsigned RELEASE_BOUND = 2 + (SETTLE + 1) * ENGINES;

  patch_index_t engine_patch_seen_q[ENGINES];
  logic [ENGINES-1:0] held_back;
  logic [ENGINES-1:0][7:0] held_back_q;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      stamp_t left;
      logic   late;
      late = 1'b0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        if ((engine_patch_seen_q[engine] == patch_index_t'(patch)) && ending[patch] &&
            !job_end_passed[patch] && (job_end[patch] == reserved[engine] + stamp_t'(WIND_DOWN)) &&
            (distance_t'(job_end[patch] - end_round[patch]) > 0)) begin
          late = 1'b1;
        end
      end
      left = reserved[engine] - stamp_i;
      held_back[engine] = late && !ended[engine] && has_extra[engine] && !left[STAMP_W-1] &&
          (left > stamp_t'(REVOKE_CYCLES + 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_back_q <= '0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        engine_patch_seen_q[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (grant && (engine_pick == engine_index_t'(engine))) begin
          engine_patch_seen_q[engine] <= staged_patch;
        end
        held_back_q[engine] <= !held_back[engine] ? '0 :
            (held_back_q[engine] == 8'hff) ? 8'hff : held_back_q[engine] + 1'b1;
      end
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_release_check
    own_extras_released_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(held_back_q[engine]) <= RELEASE_BOUND);
  end

  extra_within_headroom_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> (32'(grant_extra) <= MAX_EXTRA) && (grant_extra <= headroom));
`endif

endmodule
