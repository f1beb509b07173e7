module fbp_fair_sched_timetable
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    localparam int unsigned PATCHES = CFG.patches,
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1,
    localparam int unsigned ENGINE_INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int unsigned OCCUPANCY_W = JOB_LEN_W + 2,
    localparam int unsigned CREDIT_W = $clog2(MAX_EXTRA + 1)
) (
    input logic   clk_i,
    input logic   rst_ni,
    input stamp_t stamp_i,

    input logic           [PATCHES-1:0] request_valid_i,
    input logic           [PATCHES-1:0] flush_i,
    input logic           [PATCHES-1:0] halt_i,
    input fbp_round_event_t             round_event_i,
    input stamp_t         [PATCHES-1:0] first_lead_i,
    input logic           [PATCHES-1:0] first_predict_i,
    input logic           [ENGINES-1:0] drain_i,
    input logic           [ENGINES-1:0] idle_i,
    input logic           [ENGINES-1:0] stored_i,
    input logic           [ENGINES-1:0] ending_i,
    input logic                         settled_i,

    input logic                       grant_i,
    input logic   [PATCH_INDEX_W-1:0] grant_patch_i,
    input logic   [      PATCHES-1:0] grant_chosen_i,
    input logic                       grant_final_i,
    input logic   [    JOB_LEN_W-1:0] grant_flits_i,
    input iter_t                      grant_extra_i,
    input logic                       grant_osd_i,
    input logic   [     CREDIT_W-1:0] grant_spent_i,
    input stamp_t                     grant_reserved_i,
    input stamp_t                     grant_job_end_i,
    input stamp_t                     grant_guaranteed_end_i,
    input logic   [     CREDIT_W-1:0] grant_available_i,
    input logic                       grant_predict_i,
    input stamp_t                     grant_predicted_round_i,
    input logic                       revoke_i,
    input logic   [      ENGINES-1:0] revoke_mask_i,
    input stamp_t                     revoke_reserved_i,
    input stamp_t                     revoke_job_end_i,

    output logic   [       ENGINES-1:0]                  eligible_o,
    output logic                                         engine_found_o,
    output logic   [ENGINE_INDEX_W-1:0]                  engine_pick_o,
    output stamp_t [       ENGINES-1:0]                  reserved_o,
    output logic   [       ENGINES-1:0]                  ended_o,
    output stamp_t [       ENGINES-1:0]                  guaranteed_end_o,
    output logic   [       ENGINES-1:0]                  has_extra_o,
    output logic   [       ENGINES-1:0]                  pending_o,
    output logic   [       ENGINES-1:0][OCCUPANCY_W-1:0] occupancy_o,
    output logic   [       PATCHES-1:0]                  granted_o,
    output logic   [ PATCH_INDEX_W-1:0]                  round_robin_o,
    output stamp_t [       PATCHES-1:0]                  job_end_o,
    output logic   [       PATCHES-1:0]                  job_end_passed_o,
    output logic   [       PATCHES-1:0]                  predicted_o,
    output logic   [       PATCHES-1:0]                  prediction_passed_o,
    output stamp_t [       PATCHES-1:0]                  prediction_o,
    output logic   [       PATCHES-1:0][   CREDIT_W-1:0] credit_o,
    output logic   [       PATCHES-1:0]                  ending_o,
    output stamp_t [       PATCHES-1:0]                  end_round_o,

    output logic                        halted_found_o,
    output logic   [ENGINE_INDEX_W-1:0] halted_engine_o,
    output logic                        halted_late_o,
    output stamp_t                      halted_floor_o,
    output stamp_t                      halted_job_end_o
);

  typedef logic signed [STAMP_W-1:0] distance_t;
  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;
  typedef logic [ENGINE_INDEX_W-1:0] engine_index_t;

  function automatic logic reached(stamp_t now, stamp_t mark);
    stamp_t since;
    since = now - mark;
    return !since[STAMP_W-1];
  endfunction

  // engine state
  stamp_t [ENGINES-1:0] reserved_q;
  logic [ENGINES-1:0] ended_q;
  stamp_t [ENGINES-1:0] guaranteed_end_q;
  logic [ENGINES-1:0] has_extra_q;
  patch_index_t engine_patch_q[ENGINES];
  logic [ENGINES-1:0] pending_q;
  logic [ENGINES-1:0] idle_at_grant_q;
  logic [ENGINES-1:0][OCCUPANCY_W-1:0] occupancy_q;

  // patch state
  stamp_t [PATCHES-1:0] job_end_q;
  logic [PATCHES-1:0] job_end_passed_q;
  logic [PATCHES-1:0] predicted_q;
  logic [PATCHES-1:0] prediction_passed_q;
  stamp_t predicted_round_q[PATCHES];
  logic [PATCHES-1:0] ending_q;
  stamp_t end_round_q[PATCHES];
  logic [PATCHES-1:0] start_held_q;
  stamp_t start_round_q[PATCHES];
  logic [PATCHES-1:0] restarted_q;
  logic [PATCHES-1:0] end_held_q;
  logic [PATCHES-1:0] arm_q;
  stamp_t [PATCHES-1:0] prediction_q;
  logic [PATCHES-1:0] granted_q;
  logic [CREDIT_W-1:0] credit_q[PATCHES];
  patch_index_t round_robin_q;

  // prediction time, max(round part, job end)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        prediction_q[patch] <= '0;
      end
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        if (job_end_passed_q[patch] || reached(predicted_round_q[patch], job_end_q[patch])) begin
          prediction_q[patch] <= predicted_round_q[patch];
        end else begin
          prediction_q[patch] <= job_end_q[patch];
        end
      end
    end
  end

  // placement: eligible engine with the lowest occupancy
  logic [ENGINES-1:0] eligible;
  logic [ENGINES-1:0] still_running;
  logic engine_found;
  engine_index_t engine_pick;

  // An engine opens for the next job LOAD_OVERLAP cycles before its reservation ends, because
  // it takes the next packet while it unloads. The end is compared a cycle ahead, which keeps
  // the stamp off the path to the occupancy counts. The flag is stale only in the settling time,
  // when nothing is placed.
  logic [ENGINES-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        open_q[engine] <= reached(stamp_i + stamp_t'(LOAD_OVERLAP + 1), reserved_q[engine]);
      end
    end
  end

  // A packet for an engine still decoding past its opening would stay in the sender's grant queue
  // and hold the grants behind it, so the engine takes no job before it unloads or idles. Under
  // the timetable it never decodes then.
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      stamp_t since_reserved;
      since_reserved = stamp_i - reserved_q[engine];
      still_running[engine] = since_reserved[STAMP_W-1];
      eligible[engine] = !pending_q[engine] && !stored_i[engine] &&
          (idle_i[engine] || ending_i[engine]) && (ended_q[engine] || open_q[engine]);
    end
  end

  always_comb begin
    engine_found = 1'b0;
    engine_pick  = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (eligible[engine] && (!engine_found || (occupancy_q[engine] < occupancy_q[engine_pick])))
      begin
        engine_found = 1'b1;
        engine_pick  = engine_index_t'(engine);
      end
    end
  end

  // start and end rounds of the patches that are not halted, a round with both ends an experiment
  logic [PATCHES-1:0] end_seen;
  logic [PATCHES-1:0] start_seen;
  logic [PATCHES-1:0] start_waits;
  stamp_t end_round;
  stamp_t start_round[PATCHES];

  assign end_round = round_event_i.stamp + stamp_t'(FORM_ALLOWANCE);

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      logic event_patch;
      event_patch = (32'(round_event_i.patch) == patch) && !halt_i[patch];
      end_seen[patch] = round_event_i.last_round && event_patch;
      start_seen[patch] = round_event_i.start && !round_event_i.last_round && event_patch;
      start_round[patch] = round_event_i.stamp + first_lead_i[patch];
      // the old experiment's final job keeps its prediction until it is placed
      start_waits[patch] = ending_q[patch] &&
          !(grant_i && grant_chosen_i[patch] && grant_final_i);
    end
  end

  // Whether each engine's job still owns its patch's job end, taken a cycle ahead. Both sides
  // change only at decisions, and none follows a decision in the next cycle.
  logic [ENGINES-1:0] owns_end;
  logic [ENGINES-1:0] owns_end_q;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      owns_end[engine] = (32'(engine_patch_q[engine]) < PATCHES) ?
          job_end_q[engine_patch_q[engine]] == reserved_q[engine] + stamp_t'(WIND_DOWN) : 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owns_end_q <= '0;
    end else begin
      owns_end_q <= owns_end;
    end
  end

  // Ending patches whose job end lies after the final job's entry from the end round, taken
  // from the round itself in the cycle it leaves the ingress.
  logic [PATCHES-1:0] end_late;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      logic late_kept;
      logic late_now;
      late_kept = distance_t'(job_end_q[patch] - end_round_q[patch]) > 0;
      late_now = distance_t'(job_end_q[patch] - round_event_i.stamp -
                             stamp_t'(FORM_ALLOWANCE)) > 0;
      end_late[patch] = !job_end_passed_q[patch] &&
          (end_seen[patch] ? late_now : (ending_q[patch] && late_kept));
    end
  end

  // Jobs of halted patches, and the last jobs of ending patches that hold back their final job,
  // taken one cycle ahead of their revocation.
  logic halted_found;
  engine_index_t halted_engine;
  stamp_t halted_floor;
  logic halted_found_q;
  engine_index_t halted_engine_q;
  logic halted_late_q;
  stamp_t halted_floor_q;
  stamp_t halted_job_end_q;

  // The cut of every engine is taken beside the search, so that the search adds only a select.
  stamp_t [ENGINES-1:0] floor;
  stamp_t [ENGINES-1:0] floor_job_end;
  logic   [ENGINES-1:0] floor_passed;
  logic   halted_late;
  stamp_t halted_job_end;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      floor[engine] = guaranteed_end_q[engine] + stamp_t'(CHARGE_UNLOAD);
      floor_job_end[engine] = guaranteed_end_q[engine] + stamp_t'(CHARGE_UNLOAD + WIND_DOWN);
      floor_passed[engine] = reached(stamp_i + stamp_t'(REVOKE_CYCLES + 1 - CHARGE_UNLOAD),
                                     guaranteed_end_q[engine]);
    end
  end

  always_comb begin
    halted_found   = 1'b0;
    halted_engine  = '0;
    halted_floor   = '0;
    halted_late    = 1'b0;
    halted_job_end = '0;
    for (int engine = ENGINES - 1; engine >= 0; engine--) begin
      stamp_t left;
      logic   patch_halted;
      logic   patch_late;
      left = reserved_q[engine] - stamp_i;
      patch_halted = 1'b0;
      patch_late = 1'b0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        if (engine_patch_q[engine] == patch_index_t'(patch)) begin
          patch_halted = halt_i[patch];
          patch_late = end_late[patch];
        end
      end
      if (!ended_q[engine] && has_extra_q[engine] &&
          (patch_halted || (patch_late && owns_end_q[engine])) && !left[STAMP_W-1] &&
          (left > stamp_t'(REVOKE_CYCLES + 1))) begin
        halted_found  = 1'b1;
        halted_engine = engine_index_t'(engine);
        halted_floor   = floor[engine];
        halted_late    = floor_passed[engine];
        halted_job_end = floor_job_end[engine];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_found_q  <= 1'b0;
      halted_engine_q <= '0;
      halted_late_q    <= 1'b0;
      halted_floor_q   <= '0;
      halted_job_end_q <= '0;
    end else begin
      halted_found_q   <= halted_found;
      halted_engine_q  <= halted_engine;
      halted_late_q    <= halted_late;
      halted_floor_q   <= halted_floor;
      halted_job_end_q <= halted_job_end;
    end
  end

  // per-patch state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q           <= '0;
      round_robin_q       <= '0;
      job_end_passed_q    <= '1;
      predicted_q         <= '0;
      prediction_passed_q <= '0;
      ending_q            <= '0;
      start_held_q        <= '0;
      restarted_q         <= '0;
      end_held_q          <= '0;
      arm_q               <= '0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        credit_q[patch]          <= '0;
        job_end_q[patch]         <= '0;
        predicted_round_q[patch] <= '0;
        end_round_q[patch]       <= '0;
        start_round_q[patch]     <= '0;
      end
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        logic placed;
        logic cut;
        logic end_first;
        logic start_first;
        logic placed_predicted;
        stamp_t placed_round;
        logic regular_first;
        logic first_now;
        logic end_waits;
        placed = grant_i && grant_chosen_i[patch];
        // the next job of an ending patch enters by the end round's entry, so the earlier of the
        // two round parts is kept, and a passed one is always the earlier
        end_first = !grant_predict_i ||
            (distance_t'(end_round_q[patch] - grant_predicted_round_i) < 0);
        start_first = start_held_q[patch] &&
            (distance_t'(start_round_q[patch] - end_round_q[patch]) < 0);
        // the final job of an ending patch with a held start or end predicts the next experiment
        placed_predicted = grant_predict_i || (ending_q[patch] && !grant_final_i) ||
            (grant_final_i && (start_held_q[patch] || end_held_q[patch]));
        if (grant_final_i && (start_held_q[patch] || end_held_q[patch])) begin
          placed_round = (end_held_q[patch] && !start_first) ? end_round_q[patch] :
              start_round_q[patch];
        end else if (ending_q[patch] && end_first) begin
          placed_round = end_round_q[patch];
        end else begin
          placed_round = grant_predicted_round_i;
        end
        // A placement in the same cycle as an end round has made its own prediction, which has
        // not passed, so the two are compared as they would be a cycle later.
        if (placed) begin
          regular_first = placed_predicted && (distance_t'(placed_round - end_round) < 0);
        end else begin
          regular_first = predicted_q[patch] && (prediction_passed_q[patch] ||
              (distance_t'(predicted_round_q[patch] - end_round) < 0));
        end
        first_now = start_seen[patch] && !start_waits[patch];
        // the end round of an experiment begun while ending waits for the final placement
        end_waits = start_waits[patch] && (restarted_q[patch] || round_event_i.start);
        // a flushed patch may already own a newer job end than the revoked job
        cut = 1'b0;
        for (int engine = 0; engine < ENGINES; engine++) begin
          if (revoke_i && revoke_mask_i[engine] &&
              (engine_patch_q[engine] == patch_index_t'(patch)) && owns_end_q[engine]) begin
            cut = 1'b1;
          end
        end

        if (placed) begin
          granted_q[patch] <= 1'b1;
        end else if (!request_valid_i[patch]) begin
          granted_q[patch] <= 1'b0;
        end

        arm_q[patch] <= end_seen[patch] || (first_now && first_predict_i[patch]);

        if (placed) begin
          credit_q[patch] <= grant_available_i - grant_spent_i;
          job_end_q[patch] <= grant_job_end_i;
          job_end_passed_q[patch] <= 1'b0;
          predicted_q[patch] <= placed_predicted;
          prediction_passed_q[patch] <= 1'b0;
          predicted_round_q[patch] <= placed_round;
          // a held end round keeps the patch ending, with that round, for the next experiment
          if (grant_final_i) begin
            ending_q[patch]     <= end_held_q[patch];
            start_held_q[patch] <= 1'b0;
            restarted_q[patch]  <= 1'b0;
            end_held_q[patch]   <= 1'b0;
          end
        end else begin
          if (cut && !job_end_passed_q[patch]) begin
            job_end_q[patch] <= revoke_job_end_i;
          end else if (reached(stamp_i, job_end_q[patch])) begin
            job_end_passed_q[patch] <= 1'b1;
          end
          // A prediction stays until the next placement. Once passed it is marked, because after
          // half the stamp range it would read as ahead again. The prediction time follows a
          // placement or revocation by two cycles, which the settling time covers, and a round
          // by two, which the arm delay covers.
          if (settled_i && predicted_q[patch] && !arm_q[patch] &&
              reached(stamp_i, prediction_q[patch])) begin
            prediction_passed_q[patch] <= 1'b1;
          end
          if (arm_q[patch]) begin
            predicted_q[patch] <= 1'b1;
          end
        end

        // An end round wins over a final placement in the same cycle, which starts a new
        // experiment. A held end round replaces the stored one at once and leaves the prediction.
        if (end_seen[patch]) begin
          ending_q[patch] <= 1'b1;
          end_round_q[patch] <= end_round;
          if (end_waits) begin
            end_held_q[patch] <= 1'b1;
          end else if (!regular_first) begin
            predicted_round_q[patch]   <= end_round;
            prediction_passed_q[patch] <= 1'b0;
          end
        end

        // A start round replaces the prediction from the next cycle, or from the final placement
        // of the experiment before.
        if (first_now) begin
          predicted_q[patch]         <= 1'b0;
          prediction_passed_q[patch] <= 1'b0;
          predicted_round_q[patch]   <= start_round[patch];
        end
        if (start_seen[patch] && start_waits[patch]) begin
          start_held_q[patch]  <= first_predict_i[patch];
          start_round_q[patch] <= start_round[patch];
          restarted_q[patch]   <= 1'b1;
        end

        if (halt_i[patch]) begin
          predicted_q[patch]  <= 1'b0;
          ending_q[patch]     <= 1'b0;
          start_held_q[patch] <= 1'b0;
          restarted_q[patch]  <= 1'b0;
          end_held_q[patch]   <= 1'b0;
          arm_q[patch]        <= 1'b0;
        end
        if (flush_i[patch]) begin
          credit_q[patch]         <= '0;
          job_end_passed_q[patch] <= 1'b1;
          predicted_q[patch]      <= 1'b0;
          ending_q[patch]         <= 1'b0;
          start_held_q[patch]     <= 1'b0;
          restarted_q[patch]      <= 1'b0;
          end_held_q[patch]       <= 1'b0;
          arm_q[patch]            <= 1'b0;
        end
      end
      if (grant_i) begin
        round_robin_q <= (32'(grant_patch_i) == PATCHES - 1) ? '0 : grant_patch_i + 1'b1;
      end
    end
  end

  // engine timetable, occupancy and the drain pipe
  logic [ENGINES-1:0] drain_out;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic [CFG.job_stages-1:0] drain_pipe_q;
    logic engine_grant;
    logic engine_revoke;

    assign engine_grant  = grant_i && (engine_pick == engine_index_t'(engine));
    assign engine_revoke = revoke_i && revoke_mask_i[engine];

    if (CFG.job_stages > 1) begin : g_pipe
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          drain_pipe_q <= '0;
        end else begin
          drain_pipe_q <= {drain_pipe_q[CFG.job_stages-2:0], drain_i[engine]};
        end
      end
    end else begin : g_single
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          drain_pipe_q <= '0;
        end else begin
          drain_pipe_q <= drain_i[engine];
        end
      end
    end

    assign drain_out[engine] = drain_pipe_q[CFG.job_stages-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q[engine]       <= '0;
        ended_q[engine]          <= 1'b1;
        guaranteed_end_q[engine] <= '0;
        has_extra_q[engine]      <= 1'b0;
        engine_patch_q[engine]   <= '0;
        pending_q[engine]        <= 1'b0;
        idle_at_grant_q[engine]  <= 1'b0;
        occupancy_q[engine]      <= '0;
      end else begin
        if (engine_grant) begin
          reserved_q[engine]       <= grant_reserved_i;
          ended_q[engine]          <= 1'b0;
          guaranteed_end_q[engine] <= grant_guaranteed_end_i;
          // a reserved pass is revoked like extras
          has_extra_q[engine]      <= (grant_extra_i != '0) || grant_osd_i;
          engine_patch_q[engine]   <= grant_patch_i;
          idle_at_grant_q[engine]  <= idle_i[engine];
        end else begin
          if (engine_revoke) begin
            reserved_q[engine]  <= revoke_reserved_i;
            has_extra_q[engine] <= 1'b0;
          end else if (!still_running[engine]) begin
            ended_q[engine] <= 1'b1;
          end
        end
        // A placed job is pending until the engine reports it stored, or leaves idle when it was
        // idle at the placement. An engine still unloading a held result is not idle, so its
        // busy state says nothing of the new start.
        if (engine_grant) begin
          pending_q[engine] <= 1'b1;
        end else if (stored_i[engine] || (idle_at_grant_q[engine] && !idle_i[engine])) begin
          pending_q[engine] <= 1'b0;
        end
        occupancy_q[engine] <= occupancy_q[engine] +
            (engine_grant ? OCCUPANCY_W'(grant_flits_i) : '0) - OCCUPANCY_W'(drain_out[engine]);
      end
    end
  end

  assign eligible_o       = eligible;
  assign engine_found_o   = engine_found;
  assign engine_pick_o    = engine_pick;
  assign reserved_o       = reserved_q;
  assign ended_o          = ended_q;
  assign guaranteed_end_o = guaranteed_end_q;
  assign has_extra_o      = has_extra_q;
  assign pending_o        = pending_q;
  assign occupancy_o      = occupancy_q;
  assign granted_o        = granted_q;
  assign round_robin_o    = round_robin_q;
  assign job_end_o        = job_end_q;
  assign job_end_passed_o = job_end_passed_q;
  assign predicted_o      = predicted_q;
  assign prediction_passed_o = prediction_passed_q;
  assign prediction_o     = prediction_q;
  assign ending_o         = ending_q;

  assign halted_found_o   = halted_found_q;
  assign halted_engine_o  = halted_engine_q;
  assign halted_late_o    = halted_late_q;
  assign halted_floor_o   = halted_floor_q;
  assign halted_job_end_o = halted_job_end_q;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      credit_o[patch]    = credit_q[patch];
      end_round_o[patch] = end_round_q[patch];
    end
  end

`ifndef SYNTHESIS
  logic [ENGINES-1:0] opening;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      opening[engine] = reached(stamp_i + stamp_t'(LOAD_OVERLAP), reserved_q[engine]);
    end
  end

  open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_i |-> ((open_q ^ opening) & ~ended_q) == '0);

  owns_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_i |-> owns_end_q == owns_end);

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_patch_check
    // a halted patch keeps no prediction, passed or not, and no held start
    halted_unpredicted_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $past(halt_i[patch]) |-> !predicted_q[patch] && !start_held_q[patch]);

    held_start_ending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start_held_q[patch] |-> ending_q[patch]);

    held_end_ending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) end_held_q[patch] |-> ending_q[patch]);

    // a first job is never predicted closer to its start stamp than the forming allowance
    first_after_form_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_seen[patch] && first_predict_i[patch] |->
        distance_t'(start_round[patch] - end_round) >= 0);
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine_check
    revoke_shortens_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        revoke_i && revoke_mask_i[engine] |->
        distance_t'(reserved_q[engine] - revoke_reserved_i) > 0);

    revoke_running_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        revoke_i && revoke_mask_i[engine] |-> !ended_q[engine] && has_extra_q[engine]);

    occupancy_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_out[engine] |-> (occupancy_q[engine] != '0) ||
                              (grant_i && (engine_pick == engine_index_t'(engine))));
  end
`endif

endmodule
