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

    input iter_t                           guaranteed_i,
    input iter_t                           maximum_i,
    input iter_t   [CFG.patches-1:0]       weight_i,
    input window_t [CFG.patches-1:0]       commit_i,
    input logic    [CFG.patches-1:0][15:0] period_i,
    input logic    [CFG.patches-1:0]       flush_i,

    output logic [CFG.engines-1:0][JOB_LEN_W+1:0] occupancy_o,
    output logic [CFG.patches-1:0]                due_o
);

  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned ENGINE_INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int unsigned OCCUPANCY_W = JOB_LEN_W + 2;
  localparam int unsigned CREDIT_W = $clog2(MAX_EXTRA + 1);
  localparam int unsigned SLOTS_W = 7;
  localparam int unsigned CHARGE_W = 13;
  localparam int unsigned ROOM_W = STAMP_W + 2;
  localparam int unsigned SPAN_W = 20;
  localparam int unsigned FIXED_CHARGE = CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD;
  localparam int unsigned GUARANTEED_LEAD = CHARGE_LOAD + PIPE_DEPTH;

  // the spare times are taken in stage 3 and used in the placement cycle, five cycles later
  localparam int unsigned MARGIN = 8;
  localparam int unsigned STAMP_AGE = 5;
  localparam int unsigned SETTLE = 8;
  localparam int unsigned RULE2_BASE = FIXED_CHARGE + WIND_DOWN + MARGIN + STAMP_AGE;
  localparam int unsigned RULE4_BASE = FIXED_CHARGE + MARGIN + STAMP_AGE;
  localparam int unsigned URGENT_SPARE = REVOKE_CYCLES + MARGIN;

  typedef logic signed [STAMP_W-1:0] distance_t;
  typedef logic signed [ROOM_W-1:0] room_t;
  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;
  typedef logic [ENGINE_INDEX_W-1:0] engine_index_t;
  typedef logic [CHARGE_W-1:0] charge_t;

  function automatic logic [SLOTS_W-1:0] slots_of(window_t window);
    return (window < window_t'(2)) ? SLOTS_W'(PIPE_DEPTH) : SLOTS_W'({window, 3'b000});
  endfunction

  function automatic logic reached(stamp_t now, stamp_t mark);
    stamp_t since;
    since = now - mark;
    return !since[STAMP_W-1];
  endfunction

  // G * L_max(W) for every window length, from the register setting
  charge_t guaranteed_time_q[MAX_WINDOW+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int window = 0; window <= MAX_WINDOW; window++) begin
        guaranteed_time_q[window] <= '0;
      end
    end else begin
      for (int window = 0; window <= MAX_WINDOW; window++) begin
        guaranteed_time_q[window] <= CHARGE_W'(guaranteed_i * slots_of(window_t'(window)));
      end
    end
  end

  // C * P_PERIOD of every patch
  logic [SPAN_W-1:0] span_q[PATCHES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        span_q[patch] <= '0;
      end
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        span_q[patch] <= SPAN_W'(commit_i[patch]) * SPAN_W'(period_i[patch]);
      end
    end
  end

  // timetable state
  stamp_t [ENGINES-1:0] reserved_q;
  logic [ENGINES-1:0] ended_q;
  stamp_t [ENGINES-1:0] guaranteed_end_q;
  logic [ENGINES-1:0] has_extra_q;
  patch_index_t engine_patch_q[ENGINES];
  logic [ENGINES-1:0] pending_q;
  logic [ENGINES-1:0][OCCUPANCY_W-1:0] occupancy_q;

  stamp_t [PATCHES-1:0] job_end_q;
  logic [PATCHES-1:0] job_end_passed_q;
  logic [PATCHES-1:0] predicted_q;
  stamp_t predicted_round_q[PATCHES];
  stamp_t [PATCHES-1:0] prediction_q;
  logic [PATCHES-1:0] granted_q;
  logic [CREDIT_W-1:0] credit_q[PATCHES];
  patch_index_t round_robin_q;

  logic grant;
  logic revoke;
  engine_index_t engine_pick;
  logic [3:0] settle_q;
  logic settled;

  assign settled = settle_q == '0;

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

  // stages 1 and 2
  logic [PATCHES-1:0] entered_q;
  logic [PATCHES-1:0][PATCHES-1:0] predicted_before_q;
  logic b_valid_q;
  logic [PATCHES-1:0] b_chosen_q;
  patch_index_t b_patch_q;
  stamp_t b_deadline_q;
  window_t b_window_q;
  logic [JOB_LEN_W-1:0] b_flits_q;
  logic b_final_q;
  logic [PATCHES-1:0] b_uncovered_q;
  logic b_candidate_q;
  engine_index_t b_revoke_engine_q;
  logic b_none_soon_q;

  fbp_fair_sched_order #(
      .CFG(CFG)
  ) u_order (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stamp_i           (stamp_i),
      .request_i         (request_i),
      .granted_i         (granted_q),
      .job_end_i         (job_end_q),
      .job_end_passed_i  (job_end_passed_q),
      .predicted_i       (predicted_q),
      .prediction_i      (prediction_q),
      .round_robin_i     (round_robin_q),
      .reserved_i        (reserved_q),
      .ended_i           (ended_q),
      .has_extra_i       (has_extra_q),
      .guaranteed_end_i  (guaranteed_end_q),
      .entered_o         (entered_q),
      .predicted_before_o(predicted_before_q),
      .chosen_valid_o    (b_valid_q),
      .chosen_o          (b_chosen_q),
      .chosen_patch_o    (b_patch_q),
      .chosen_deadline_o (b_deadline_q),
      .chosen_window_o   (b_window_q),
      .chosen_flits_o    (b_flits_q),
      .chosen_final_o    (b_final_q),
      .uncovered_o       (b_uncovered_q),
      .candidate_o       (b_candidate_q),
      .revoke_engine_o   (b_revoke_engine_q),
      .none_soon_o       (b_none_soon_q)
  );

  // stage 3: rule 2 spare time and the first uncovered prediction
  logic [PATCHES-1:0] earliest;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      earliest[patch] = b_uncovered_q[patch] && !b_chosen_q[patch];
      for (int other = 0; other < PATCHES; other++) begin
        if (other != patch && b_uncovered_q[other] && !b_chosen_q[other] &&
            !predicted_before_q[patch][other] &&
            (predicted_before_q[other][patch] || other < patch)) begin
          earliest[patch] = 1'b0;
        end
      end
    end
  end

  logic c_valid_q;
  patch_index_t c_patch_q;
  stamp_t c_deadline_q;
  window_t c_window_q;
  logic [JOB_LEN_W-1:0] c_flits_q;
  logic c_final_q;
  room_t c_rule2_q;
  logic c_limited_q;
  stamp_t c_limit_q;
  logic c_candidate_q;
  engine_index_t c_revoke_engine_q;
  logic c_none_soon_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q         <= 1'b0;
      c_patch_q         <= '0;
      c_deadline_q      <= '0;
      c_window_q        <= '0;
      c_flits_q         <= '0;
      c_final_q         <= 1'b0;
      c_rule2_q         <= '0;
      c_limited_q       <= 1'b0;
      c_limit_q         <= '0;
      c_candidate_q     <= 1'b0;
      c_revoke_engine_q <= '0;
      c_none_soon_q     <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
      c_patch_q <= b_patch_q;
      c_deadline_q <= b_deadline_q;
      c_window_q <= b_window_q;
      c_flits_q <= b_flits_q;
      c_final_q <= b_final_q;
      c_rule2_q    <= room_t'(distance_t'(b_deadline_q - stamp_i)) -
          room_t'(guaranteed_time_q[b_window_q]) - room_t'(RULE2_BASE);
      c_limited_q <= |earliest;
      c_limit_q <= '0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        if (earliest[patch]) begin
          c_limit_q <= prediction_q[patch];
        end
      end
      c_candidate_q     <= b_candidate_q;
      c_revoke_engine_q <= b_revoke_engine_q;
      c_none_soon_q     <= b_none_soon_q;
    end
  end

  // stage 4: fits under rule 2, rule 4 spare time, credit
  logic [MAX_EXTRA:1] rule2_fits;
  logic [ CREDIT_W:0] refilled;

  always_comb begin
    for (int unsigned count = 1; count <= MAX_EXTRA; count++) begin
      rule2_fits[count] = !c_rule2_q[ROOM_W-1] &&
          (room_t'(count * slots_of(c_window_q)) <= c_rule2_q);
    end
  end

  assign refilled = {1'b0, credit_q[c_patch_q]} + (CREDIT_W + 1)'(weight_i[c_patch_q]);

  logic d_valid_q;
  patch_index_t d_patch_q;
  stamp_t d_deadline_q;
  window_t d_window_q;
  logic [JOB_LEN_W-1:0] d_flits_q;
  logic d_final_q;
  logic [MAX_EXTRA:1] d_rule2_fits_q;
  logic d_limited_q;
  room_t d_rule4_q;
  logic [CREDIT_W-1:0] d_available_q;
  logic d_urgent_q;
  logic d_candidate_q;
  engine_index_t d_revoke_engine_q;
  logic d_none_soon_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q         <= 1'b0;
      d_patch_q         <= '0;
      d_deadline_q      <= '0;
      d_window_q        <= '0;
      d_flits_q         <= '0;
      d_final_q         <= 1'b0;
      d_rule2_fits_q    <= '0;
      d_limited_q       <= 1'b0;
      d_rule4_q         <= '0;
      d_available_q     <= '0;
      d_urgent_q        <= 1'b0;
      d_candidate_q     <= 1'b0;
      d_revoke_engine_q <= '0;
      d_none_soon_q     <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
      d_patch_q <= c_patch_q;
      d_deadline_q <= c_deadline_q;
      d_window_q <= c_window_q;
      d_flits_q <= c_flits_q;
      d_final_q <= c_final_q;
      d_rule2_fits_q <= rule2_fits;
      d_limited_q <= c_limited_q;
      // one cycle older stamp than rule 2, so one cycle more of margin
      d_rule4_q <= room_t'(distance_t'(c_limit_q - stamp_i)) -
          room_t'(guaranteed_time_q[c_window_q]) - room_t'(RULE4_BASE - 1);
      d_available_q <= (refilled > (CREDIT_W + 1)'(MAX_EXTRA)) ? CREDIT_W'(MAX_EXTRA) :
          CREDIT_W'(refilled);
      d_urgent_q <= c_rule2_q <= room_t'(URGENT_SPARE);
      d_candidate_q <= c_candidate_q;
      d_revoke_engine_q <= c_revoke_engine_q;
      d_none_soon_q <= c_none_soon_q;
    end
  end

  // stage 5: fits under rule 4, credit and headroom masks
  logic [MAX_EXTRA:1] allowed;
  iter_t headroom;

  assign headroom = (maximum_i > guaranteed_i) ? maximum_i - guaranteed_i : '0;

  always_comb begin
    for (int unsigned count = 1; count <= MAX_EXTRA; count++) begin
      allowed[count] = d_rule2_fits_q[count] &&
          (!d_limited_q || (!d_rule4_q[ROOM_W-1] &&
          (room_t'(count * slots_of(d_window_q)) <= d_rule4_q))) &&
          (CREDIT_W'(count) <= d_available_q) && (iter_t'(count) <= headroom);
    end
  end

  logic e_valid_q;
  patch_index_t e_patch_q;
  stamp_t e_deadline_q;
  window_t e_window_q;
  logic [JOB_LEN_W-1:0] e_flits_q;
  logic e_final_q;
  logic [MAX_EXTRA:1] e_allowed_q;
  logic [CREDIT_W-1:0] e_available_q;
  logic e_urgent_q;
  logic e_candidate_q;
  engine_index_t e_revoke_engine_q;
  logic e_none_soon_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q         <= 1'b0;
      e_patch_q         <= '0;
      e_deadline_q      <= '0;
      e_window_q        <= '0;
      e_flits_q         <= '0;
      e_final_q         <= 1'b0;
      e_allowed_q       <= '0;
      e_available_q     <= '0;
      e_urgent_q        <= 1'b0;
      e_candidate_q     <= 1'b0;
      e_revoke_engine_q <= '0;
      e_none_soon_q     <= 1'b0;
    end else begin
      e_valid_q         <= d_valid_q;
      e_patch_q         <= d_patch_q;
      e_deadline_q      <= d_deadline_q;
      e_window_q        <= d_window_q;
      e_flits_q         <= d_flits_q;
      e_final_q         <= d_final_q;
      e_allowed_q       <= allowed;
      e_available_q     <= d_available_q;
      e_urgent_q        <= d_urgent_q;
      e_candidate_q     <= d_candidate_q;
      e_revoke_engine_q <= d_revoke_engine_q;
      e_none_soon_q     <= d_none_soon_q;
    end
  end

  // stage 6: the largest allowed count, the allowed counts form a thermometer
  iter_t extra;

  always_comb begin
    extra = '0;
    for (int unsigned count = 1; count <= MAX_EXTRA; count++) begin
      if (e_allowed_q[count]) begin
        extra = iter_t'(count);
      end
    end
  end

  logic f_valid_q;
  patch_index_t f_patch_q;
  stamp_t f_deadline_q;
  window_t f_window_q;
  logic [JOB_LEN_W-1:0] f_flits_q;
  logic f_final_q;
  iter_t f_extra_q;
  logic [CREDIT_W-1:0] f_available_q;
  logic f_urgent_q;
  logic f_candidate_q;
  engine_index_t f_revoke_engine_q;
  logic f_none_soon_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q         <= 1'b0;
      f_patch_q         <= '0;
      f_deadline_q      <= '0;
      f_window_q        <= '0;
      f_flits_q         <= '0;
      f_final_q         <= 1'b0;
      f_extra_q         <= '0;
      f_available_q     <= '0;
      f_urgent_q        <= 1'b0;
      f_candidate_q     <= 1'b0;
      f_revoke_engine_q <= '0;
      f_none_soon_q     <= 1'b0;
    end else begin
      f_valid_q         <= e_valid_q;
      f_patch_q         <= e_patch_q;
      f_deadline_q      <= e_deadline_q;
      f_window_q        <= e_window_q;
      f_flits_q         <= e_flits_q;
      f_final_q         <= e_final_q;
      f_extra_q         <= extra;
      f_available_q     <= e_available_q;
      f_urgent_q        <= e_urgent_q;
      f_candidate_q     <= e_candidate_q;
      f_revoke_engine_q <= e_revoke_engine_q;
      f_none_soon_q     <= e_none_soon_q;
    end
  end

  // stage 7: charges, job end and prediction of the chosen job
  logic g_valid_q;
  patch_index_t g_patch_q;
  stamp_t g_deadline_q;
  window_t g_window_q;
  logic [JOB_LEN_W-1:0] g_flits_q;
  iter_t g_extra_q;
  charge_t g_base_charge_q;
  charge_t g_full_charge_q;
  charge_t g_guaranteed_lead_q;
  logic [CREDIT_W-1:0] g_available_q;
  logic g_predict_q;
  stamp_t g_predicted_round_q;
  logic g_urgent_q;
  logic g_candidate_q;
  engine_index_t g_revoke_engine_q;
  logic g_none_soon_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q           <= 1'b0;
      g_patch_q           <= '0;
      g_deadline_q        <= '0;
      g_window_q          <= '0;
      g_flits_q           <= '0;
      g_extra_q           <= '0;
      g_base_charge_q     <= '0;
      g_full_charge_q     <= '0;
      g_guaranteed_lead_q <= '0;
      g_available_q       <= '0;
      g_predict_q         <= 1'b0;
      g_predicted_round_q <= '0;
      g_urgent_q          <= 1'b0;
      g_candidate_q       <= 1'b0;
      g_revoke_engine_q   <= '0;
      g_none_soon_q       <= 1'b0;
    end else begin
      g_valid_q <= f_valid_q;
      g_patch_q <= f_patch_q;
      g_deadline_q <= f_deadline_q;
      g_window_q <= f_window_q;
      g_flits_q <= f_flits_q;
      g_extra_q <= f_extra_q;
      g_base_charge_q <= CHARGE_W'(FIXED_CHARGE) + guaranteed_time_q[f_window_q];
      g_full_charge_q <= CHARGE_W'(FIXED_CHARGE) + guaranteed_time_q[f_window_q] +
          CHARGE_W'(f_extra_q * slots_of(
          f_window_q
      ));
      g_guaranteed_lead_q <= CHARGE_W'(GUARANTEED_LEAD) + guaranteed_time_q[f_window_q];
      g_available_q <= f_available_q;
      // a span past half the stamp range cannot be told from the past
      g_predict_q <= !f_final_q && (period_i[f_patch_q] != '0) &&
          (span_q[f_patch_q] < SPAN_W'(2 ** (STAMP_W - 1) - FORM_ALLOWANCE));
      g_predicted_round_q <= f_deadline_q + stamp_t'(span_q[f_patch_q]) -
          stamp_t'(DEADLINE_CYCLES - FORM_ALLOWANCE);
      g_urgent_q <= f_urgent_q;
      g_candidate_q <= f_candidate_q;
      g_revoke_engine_q <= f_revoke_engine_q;
      g_none_soon_q <= f_none_soon_q;
    end
  end

  // placement: eligible engine with the lowest occupancy
  logic [ENGINES-1:0] eligible;
  logic [ENGINES-1:0] still_running;
  logic engine_found;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      stamp_t since_reserved;
      since_reserved = stamp_i - reserved_q[engine];
      still_running[engine] = since_reserved[STAMP_W-1];
      eligible[engine] = !pending_q[engine] && (ended_q[engine] || !still_running[engine]);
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

  // the staged job still stands only while its request is unchanged
  logic staged_current;
  logic others_waiting;
  iter_t grant_extra;
  charge_t grant_charge;
  stamp_t grant_reserved;
  stamp_t revoke_reserved;

  assign staged_current = request_i[g_patch_q].valid && !granted_q[g_patch_q] &&
      (request_i[g_patch_q].deadline == g_deadline_q) &&
      (request_i[g_patch_q].window == g_window_q) && (request_i[g_patch_q].flits == g_flits_q);
  assign grant = settled && g_valid_q && staged_current && engine_found;
  assign revoke = settled && g_valid_q && staged_current && !engine_found && g_urgent_q &&
      g_none_soon_q && g_candidate_q;

  assign others_waiting = |(entered_q & ~(PATCHES'(1) << g_patch_q));
  assign grant_extra = others_waiting ? '0 : g_extra_q;
  assign grant_charge = others_waiting ? g_base_charge_q : g_full_charge_q;
  assign grant_reserved = stamp_i + stamp_t'(grant_charge);
  assign revoke_reserved = stamp_i + stamp_t'(REVOKE_CYCLES);

  always_comb begin
    grant_o        = '0;
    grant_o.valid  = grant;
    grant_o.patch  = patch_t'(g_patch_q);
    grant_o.engine = engine_t'(engine_pick);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (grant || revoke) begin
      settle_q <= 4'(SETTLE);
    end else if (!settled) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  // per-patch state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q        <= '0;
      round_robin_q    <= '0;
      job_end_passed_q <= '1;
      predicted_q      <= '0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        credit_q[patch]          <= '0;
        job_end_q[patch]         <= '0;
        predicted_round_q[patch] <= '0;
      end
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        logic placed;
        logic cut;
        placed = grant && (g_patch_q == patch_index_t'(patch));
        // a flushed patch may already own a newer job end than the revoked job
        cut = revoke && (engine_patch_q[g_revoke_engine_q] == patch_index_t'(patch)) &&
            (job_end_q[patch] == reserved_q[g_revoke_engine_q] + stamp_t'(WIND_DOWN));

        if (placed) begin
          granted_q[patch] <= 1'b1;
        end else if (!request_i[patch].valid) begin
          granted_q[patch] <= 1'b0;
        end

        if (placed) begin
          credit_q[patch]          <= g_available_q - CREDIT_W'(grant_extra);
          job_end_q[patch]         <= grant_reserved + stamp_t'(WIND_DOWN);
          job_end_passed_q[patch]  <= 1'b0;
          predicted_q[patch]       <= g_predict_q;
          predicted_round_q[patch] <= g_predicted_round_q;
        end else begin
          if (cut && !job_end_passed_q[patch]) begin
            job_end_q[patch] <= revoke_reserved + stamp_t'(WIND_DOWN);
          end else if (reached(stamp_i, job_end_q[patch])) begin
            job_end_passed_q[patch] <= 1'b1;
          end
          // the prediction time follows a placement by two cycles, which the settling time covers
          if (settled && predicted_q[patch] && reached(stamp_i, prediction_q[patch])) begin
            predicted_q[patch] <= 1'b0;
          end
        end

        if (flush_i[patch]) begin
          credit_q[patch]         <= '0;
          job_end_passed_q[patch] <= 1'b1;
          predicted_q[patch]      <= 1'b0;
        end
      end
      if (grant) begin
        round_robin_q <= (32'(g_patch_q) == PATCHES - 1) ? '0 : g_patch_q + 1'b1;
      end
    end
  end

  // timetable, occupancy and the drain pipe
  logic [ENGINES-1:0] drain_out;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic [CFG.job_stages-1:0] drain_pipe_q;
    logic engine_grant;
    logic engine_revoke;

    assign engine_grant  = grant && (engine_pick == engine_index_t'(engine));
    assign engine_revoke = revoke && (g_revoke_engine_q == engine_index_t'(engine));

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
        occupancy_q[engine]      <= '0;
      end else begin
        if (engine_grant) begin
          reserved_q[engine]       <= grant_reserved;
          ended_q[engine]          <= 1'b0;
          guaranteed_end_q[engine] <= stamp_i + stamp_t'(g_guaranteed_lead_q);
          has_extra_q[engine]      <= grant_extra != '0;
          engine_patch_q[engine]   <= g_patch_q;
        end else begin
          if (engine_revoke) begin
            reserved_q[engine]  <= revoke_reserved;
            has_extra_q[engine] <= 1'b0;
          end else if (!still_running[engine]) begin
            ended_q[engine] <= 1'b1;
          end
        end
        if (engine_grant) begin
          pending_q[engine] <= 1'b1;
        end else if (!engine_i[engine].idle) begin
          pending_q[engine] <= 1'b0;
        end
        occupancy_q[engine] <= occupancy_q[engine] +
            (engine_grant ? OCCUPANCY_W'(g_flits_q) : '0) - OCCUPANCY_W'(drain_out[engine]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        engine_o[engine] <= '0;
      end else begin
        engine_o[engine]            <= '0;
        engine_o[engine].start      <= engine_grant;
        engine_o[engine].guaranteed <= guaranteed_i;
        engine_o[engine].extra      <= grant_extra;
        engine_o[engine].revoke     <= engine_revoke;
      end
    end
  end

  assign occupancy_o = occupancy_q;
  assign due_o = job_end_passed_q;

  // progress reports are not used, so that no decision follows an engine's actual progress
  logic unused_engine;

  always_comb begin
    unused_engine = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      unused_engine ^= engine_i[engine].ending ^ engine_i[engine].iteration_done ^
          (^engine_i[engine].iterations) ^ (^engine_i[engine].patch);
    end
  end

`ifndef SYNTHESIS
  grant_to_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> request_i[grant_o.patch[PATCH_INDEX_W-1:0]].valid);

  grant_to_entered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> entered_q[g_patch_q]);

  grant_to_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> eligible[grant_o.engine[ENGINE_INDEX_W-1:0]]);

  one_grant_per_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |=> !(grant_o.valid && (grant_o.patch == $past(
      grant_o.patch
  ))));

  settle_after_decision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant || revoke) |=> !(grant || revoke) [* SETTLE]);

  grant_or_revoke_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant && revoke));

  logic revoked_past_guaranteed;

  assign revoked_past_guaranteed = reached(stamp_i, guaranteed_end_q[g_revoke_engine_q]);

  revoke_candidate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      revoke |-> !ended_q[g_revoke_engine_q] && has_extra_q[g_revoke_engine_q] &&
                 revoked_past_guaranteed);

  revoke_shortens_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      revoke |-> distance_t'(reserved_q[g_revoke_engine_q] - revoke_reserved) > 0);

  no_extras_while_others_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && others_waiting |-> grant_extra == '0);

  extras_within_deadline_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant && grant_extra != '0 |->
      distance_t'(g_deadline_q - grant_reserved) >= distance_t'(WIND_DOWN + MARGIN));

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_occupancy_check
    occupancy_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_out[engine] |-> (occupancy_q[engine] != '0) ||
                              (grant && (engine_pick == engine_index_t'(engine))));

    // under the timetable an engine has taken its job's packet before its reservation ends
    revoke_to_started_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        revoke && (g_revoke_engine_q == engine_index_t'(engine)) |-> !pending_q[engine]);
  end

  extra_within_headroom_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> (32'(grant_extra) <= MAX_EXTRA) && (grant_extra <= headroom));
`endif

endmodule
