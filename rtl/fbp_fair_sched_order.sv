module fbp_fair_sched_order
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    localparam int unsigned PATCHES = CFG.patches,
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1,
    // the longest guaranteed time, which no extra time reaches
    localparam int unsigned CHARGE_W = $clog2((2 ** ITER_W - 1) * iteration_slots(MAX_WINDOW) + 1)
) (
    input logic   clk_i,
    input logic   rst_ni,
    input stamp_t stamp_i,

    input fbp_job_request_t [      PATCHES-1:0] request_i,
    input logic             [      PATCHES-1:0] granted_i,
    input stamp_t           [      PATCHES-1:0] job_end_i,
    input logic             [      PATCHES-1:0] job_end_passed_i,
    input logic             [      PATCHES-1:0] predicted_i,
    input logic             [      PATCHES-1:0] prediction_passed_i,
    input stamp_t           [      PATCHES-1:0] prediction_i,
    input logic             [PATCH_INDEX_W-1:0] round_robin_i,
    input stamp_t           [      ENGINES-1:0] reserved_i,
    input logic             [      ENGINES-1:0] ended_i,
    input logic             [      ENGINES-1:0] has_extra_i,
    input stamp_t           [      ENGINES-1:0] guaranteed_end_i,
    input logic             [      ENGINES-1:0] stored_i,
    input logic             [      ENGINES-1:0] pending_i,
    input logic             [     CHARGE_W-1:0] guaranteed_time_i[MAX_WINDOW+1],

    output logic    [      PATCHES-1:0]              entered_o,
    output logic    [      PATCHES-1:0][PATCHES-1:0] predicted_before_o,
    output logic                                     chosen_valid_o,
    output logic    [      PATCHES-1:0]              chosen_o,
    output logic    [PATCH_INDEX_W-1:0]              chosen_patch_o,
    output stamp_t                                   chosen_deadline_o,
    output window_t                                  chosen_window_o,
    output logic    [    JOB_LEN_W-1:0]              chosen_flits_o,
    output logic                                     chosen_final_o,
    output logic                                     chosen_overdue_o,
    output logic    [      PATCHES-1:0]              uncovered_o,
    output logic                                     pinned_uncovered_o,
    output logic    [      ENGINES-1:0]              revoke_mask_o,
    output logic                                     revoke_need_o
);

  // the flags are taken seven cycles ahead of the placement cycle
  localparam int unsigned FLAG_AGE = 7;
  localparam int unsigned REVOKE_AHEAD = REVOKE_CYCLES + FLAG_AGE;
  localparam int unsigned MARGIN = 8;
  // a waiting job counts towards the revocations of a decision when it falls urgent within
  // JOINT_WINDOW cycles of it, so that jobs with deadlines close together revoke at once
  localparam int unsigned JOINT_WINDOW = 32;
  localparam int unsigned URGENT_LEAD = CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD + WIND_DOWN +
      2 * MARGIN + REVOKE_CYCLES + FLAG_AGE + JOINT_WINDOW;
  localparam int unsigned COUNT_W = $clog2(((PATCHES > ENGINES) ? PATCHES : ENGINES) + 1);

  typedef logic signed [STAMP_W-1:0] distance_t;
  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;

  function automatic logic stamp_reached(stamp_t now, stamp_t mark);
    stamp_t since;
    since = now - mark;
    return !since[STAMP_W-1];
  endfunction

  // stage 1: entry, order matrices and engine flags
  logic [PATCHES-1:0][PATCHES-1:0] before_q;
  logic [PATCHES-1:0] overdue_q;
  logic [PATCHES-1:0] live_q;
  logic [PATCHES-1:0] pinned_q;
  logic [ENGINES-1:0] pinned_cover_q;
  logic [PATCHES-1:0] formed_q;
  logic [PATCHES-1:0][ENGINES-1:0] cover_q;
  logic [ENGINES-1:0] soon_q;
  logic [ENGINES-1:0] candidate_q;
  logic [ENGINES-1:0][ENGINES-1:0] later_q;
  logic [PATCHES-1:0] urgent_q;

  // Stamp from which each request's spare time under rule 2 is at most the revocation's, taken
  // a cycle after the request rises. Its payload holds while it is raised.
  stamp_t urgent_from_q[PATCHES];
  logic [PATCHES-1:0] urgent_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_known_q <= '0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        urgent_from_q[patch] <= '0;
      end
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        urgent_known_q[patch] <= request_i[patch].valid;
        urgent_from_q[patch] <= request_i[patch].deadline - stamp_t'(URGENT_LEAD) -
            stamp_t'(guaranteed_time_i[(32'(request_i[patch].window) <= MAX_WINDOW) ?
                                       request_i[patch].window : '0]);
      end
    end
  end

  // an engine whose job is still pending or stored after its reservation is held up
  logic [ENGINES-1:0] held;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      stamp_t left;
      left = reserved_i[engine] - stamp_i;
      held[engine] = (stored_i[engine] || pending_i[engine]) &&
          (ended_i[engine] || left[STAMP_W-1]);
    end
  end

  // A waiting job's deadline lies at most DEADLINE_CYCLES ahead, so one further ahead has passed.
  // The flag is kept until the job is placed.
  logic [PATCHES-1:0] overdue;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      stamp_t left;
      left = request_i[patch].deadline - stamp_i;
      overdue[patch] = request_i[patch].valid && !granted_i[patch] &&
          (overdue_q[patch] || (left == '0) || (left > stamp_t'(DEADLINE_CYCLES)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_o          <= '0;
      before_q           <= '0;
      overdue_q          <= '0;
      predicted_before_o <= '0;
      live_q             <= '0;
      pinned_q           <= '0;
      pinned_cover_q     <= '0;
      formed_q           <= '0;
      cover_q            <= '0;
      soon_q             <= '0;
      candidate_q        <= '0;
      later_q            <= '0;
      urgent_q           <= '0;
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        stamp_t entry;
        stamp_t ahead;
        logic   job_ended;
        logic   round_formed;
        logic   entering;
        logic   ahead_live;
        entry = request_i[patch].deadline - stamp_t'(DEADLINE_CYCLES - FORM_ALLOWANCE);
        ahead = prediction_i[patch] - stamp_i;
        job_ended = job_end_passed_i[patch] || stamp_reached(stamp_i, job_end_i[patch]);
        // keep a passed entry until the job is placed, because after half the stamp range
        // the difference to the entry reads as negative again
        round_formed = formed_q[patch] || stamp_reached(stamp_i, entry) || overdue[patch];
        entering = request_i[patch].valid && !granted_i[patch] && job_ended && round_formed;
        formed_q[patch] <= request_i[patch].valid && !granted_i[patch] && round_formed;
        entered_o[patch] <= entering;
        overdue_q[patch] <= overdue[patch];
        urgent_q[patch] <= overdue[patch] || (urgent_known_q[patch] && stamp_reached(
            stamp_i, urgent_from_q[patch]
        ));
        // Live in the placement cycle, seven cycles after this stamp. A prediction that lies no
        // later than that cycle is pinned to it. The prediction of a patch whose job has entered
        // takes no rank, passed or not, because that job either is the one placed or refuses the
        // extras under rule 3.
        ahead_live = !prediction_passed_i[patch] && !ahead[STAMP_W-1] &&
            (ahead > stamp_t'(FLAG_AGE));
        live_q[patch] <= predicted_i[patch] && ahead_live && !entering;
        pinned_q[patch] <= predicted_i[patch] && !ahead_live && !entering;
        for (int other = 0; other < PATCHES; other++) begin
          // An overdue job goes ahead of one that is not, and two overdue jobs keep the order
          // they had when the later one fell due, so no wait reads as negative again.
          // the diagonal is never read, and a deadline left unknown while no request stands
          // would otherwise reach it
          if (other == patch) begin
            before_q[patch][other] <= 1'b0;
          end else if (overdue_q[patch] && overdue_q[other]) begin
            before_q[patch][other] <= before_q[patch][other];
          end else if (overdue_q[patch] != overdue_q[other]) begin
            before_q[patch][other] <= overdue_q[patch];
          end else if (overdue[patch] != overdue[other]) begin
            before_q[patch][other] <= overdue[patch];
          end else begin
            // Deadlines exactly half the stamp range apart read as earlier both ways, which only
            // two jobs falling due together can reach, so the lower index goes first then.
            distance_t apart;
            distance_t back;
            apart = distance_t'(request_i[patch].deadline - request_i[other].deadline);
            back = distance_t'(request_i[other].deadline - request_i[patch].deadline);
            before_q[patch][other] <= (apart < 0) && ((patch < other) || (back >= 0));
          end
          predicted_before_o[patch][other] <=
              distance_t'(prediction_i[patch] - prediction_i[other]) < 0;
        end
        for (int engine = 0; engine < ENGINES; engine++) begin
          cover_q[patch][engine] <= !held[engine] &&
              (ended_i[engine] || stamp_reached(prediction_i[patch], reserved_i[engine]));
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        stamp_t left;
        logic   guaranteed_done;
        left = reserved_i[engine] - stamp_i;
        guaranteed_done = stamp_reached(stamp_i + stamp_t'(FLAG_AGE), guaranteed_end_i[engine]);
        pinned_cover_q[engine] <= !held[engine] &&
            (ended_i[engine] || stamp_reached(stamp_i + stamp_t'(FLAG_AGE), reserved_i[engine]));
        soon_q[engine] <= !stored_i[engine] && !pending_i[engine] &&
            (ended_i[engine] || left[STAMP_W-1] || (left <= stamp_t'(REVOKE_AHEAD)));
        candidate_q[engine] <= !ended_i[engine] && !left[STAMP_W-1] &&
            (left > stamp_t'(REVOKE_AHEAD)) && has_extra_i[engine] && guaranteed_done;
        for (int other = 0; other < ENGINES; other++) begin
          later_q[engine][other] <= distance_t'(reserved_i[engine] - reserved_i[other]) > 0;
        end
      end
    end
  end

  // stage 2: earliest deadline, uncovered predictions, revocation picks
  logic [PATCHES-1:0] first;
  logic [PATCHES-1:0] uncovered;
  logic pinned_uncovered;
  logic [ENGINES-1:0] revoke_mask;
  logic revoke_need;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      patch_index_t rank;
      rank = patch_index_t'(patch) - round_robin_i;
      first[patch] = entered_o[patch];
      for (int other = 0; other < PATCHES; other++) begin
        patch_index_t other_rank;
        other_rank = patch_index_t'(other) - round_robin_i;
        if (other != patch && entered_o[other] && !before_q[patch][other] &&
            (before_q[other][patch] || (other_rank < rank))) begin
          first[patch] = 1'b0;
        end
      end
    end
  end

  // Pinned predictions all lie at the placement cycle and rank ahead of every live one, so the
  // last of them is uncovered when there are at least as many as engines that end by then.
  always_comb begin
    int unsigned pinned_count;
    int unsigned pinned_engines;
    pinned_count = 0;
    pinned_engines = 0;
    for (int patch = 0; patch < PATCHES; patch++) begin
      pinned_count += int'(pinned_q[patch]);
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      pinned_engines += int'(pinned_cover_q[engine]);
    end
    pinned_uncovered = (pinned_count != 0) && (pinned_count >= pinned_engines);
    for (int patch = 0; patch < PATCHES; patch++) begin
      int unsigned rank;
      int unsigned engines_by;
      rank = 1;
      engines_by = 0;
      for (int other = 0; other < PATCHES; other++) begin
        if (other != patch && (pinned_q[other] || (live_q[other] &&
            (predicted_before_o[other][patch] ||
             (!predicted_before_o[patch][other] && other < patch))))) begin
          rank++;
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        engines_by += int'(cover_q[patch][engine]);
      end
      uncovered[patch] = live_q[patch] && (rank >= engines_by);
    end
  end

  // Every urgent job beyond the engines that end soon needs a revocation, so the latest
  // candidates are revoked together, as many as there are such jobs.
  always_comb begin
    logic [COUNT_W-1:0] urgent_count;
    logic [COUNT_W-1:0] soon_count;
    logic [COUNT_W-1:0] short;
    urgent_count = '0;
    soon_count   = '0;
    for (int patch = 0; patch < PATCHES; patch++) begin
      urgent_count += COUNT_W'(entered_o[patch] && urgent_q[patch]);
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      soon_count += COUNT_W'(soon_q[engine]);
    end
    revoke_need = urgent_count > soon_count;
    short = urgent_count - soon_count;
    for (int engine = 0; engine < ENGINES; engine++) begin
      logic [COUNT_W-1:0] ahead;
      ahead = '0;
      for (int other = 0; other < ENGINES; other++) begin
        if (other != engine && candidate_q[other] && !later_q[engine][other] &&
            (later_q[other][engine] || other < engine)) begin
          ahead += 1'b1;
        end
      end
      revoke_mask[engine] = candidate_q[engine] && (ahead < short);
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_valid_o    <= 1'b0;
      chosen_o          <= '0;
      chosen_patch_o    <= '0;
      chosen_deadline_o <= '0;
      chosen_window_o   <= '0;
      chosen_flits_o    <= '0;
      chosen_final_o    <= 1'b0;
      chosen_overdue_o  <= 1'b0;
      uncovered_o       <= '0;
      pinned_uncovered_o <= 1'b0;
      revoke_mask_o     <= '0;
      revoke_need_o     <= 1'b0;
    end else begin
      chosen_valid_o    <= |first;
      chosen_o   <= first;
      chosen_patch_o    <= '0;
      chosen_deadline_o <= '0;
      chosen_window_o   <= '0;
      chosen_flits_o    <= '0;
      chosen_final_o    <= 1'b0;
      chosen_overdue_o  <= 1'b0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        if (first[patch]) begin
          chosen_overdue_o  <= overdue_q[patch];
          chosen_patch_o    <= patch_index_t'(patch);
          chosen_deadline_o <= request_i[patch].deadline;
          chosen_window_o   <= request_i[patch].window;
          chosen_flits_o    <= request_i[patch].flits;
          chosen_final_o    <= request_i[patch].final_job;
        end
      end
      uncovered_o   <= uncovered;
      pinned_uncovered_o <= pinned_uncovered;
      revoke_mask_o <= revoke_need ? revoke_mask : '0;
      revoke_need_o <= revoke_need;
    end
  end

`ifndef SYNTHESIS
  // requests that the order matrix was taken from
  logic [PATCHES-1:0] ordered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_q <= '0;
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        ordered_q[patch] <= request_i[patch].valid && !granted_i[patch];
      end
    end
  end

  // placement order of stage 2, the order matrix with the round-robin rank between equals
  logic [PATCHES-1:0][PATCHES-1:0] ahead;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      for (int other = 0; other < PATCHES; other++) begin
        patch_index_t rank;
        patch_index_t other_rank;
        rank = patch_index_t'(patch) - round_robin_i;
        other_rank = patch_index_t'(other) - round_robin_i;
        ahead[patch][other] = (other != patch) &&
            (before_q[patch][other] || (!before_q[other][patch] && (rank < other_rank)));
      end
    end
  end

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_order
    order_irreflexive_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !before_q[patch][patch]);

    for (genvar other = 0; other < PATCHES; other++) begin : g_other
      if (other != patch) begin : g_pair
        order_antisymmetric_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ordered_q[patch] && ordered_q[other] |->
            !(before_q[patch][other] && before_q[other][patch]));

        order_total_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ordered_q[patch] && ordered_q[other] |->
            ahead[patch][other] != ahead[other][patch]);

        for (genvar third = 0; third < PATCHES; third++) begin : g_third
          if (third != patch && third != other) begin : g_triple
            order_transitive_a :
            assert property (@(posedge clk_i) disable iff (!rst_ni)
                ordered_q[patch] && ordered_q[other] && ordered_q[third] &&
                before_q[patch][other] && before_q[other][third] |-> before_q[patch][third]);

            order_ahead_transitive_a :
            assert property (@(posedge clk_i) disable iff (!rst_ni)
                ordered_q[patch] && ordered_q[other] && ordered_q[third] &&
                ahead[patch][other] && ahead[other][third] |-> ahead[patch][third]);
          end
        end
      end
    end
  end

  // stage 2 picks exactly the entered request that no other entered request is ahead of
  logic [PATCHES-1:0] passed_over;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      passed_over[patch] = 1'b0;
      for (int other = 0; other < PATCHES; other++) begin
        if (entered_o[other] && ahead[other][patch]) passed_over[patch] = 1'b1;
      end
    end
  end

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_first
    chosen_first_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first[patch] |-> entered_o[patch] && ordered_q[patch] && !passed_over[patch]);
  end

  // a pinned prediction is neither live nor that of an entered job
  pinned_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((pinned_q & live_q) == '0) && ((pinned_q & entered_o) == '0));

  chosen_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(first));

  chosen_when_entered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entered_o != '0) |-> (first != '0));
`endif

endmodule
