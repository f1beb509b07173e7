module fbp_fair_sched_choice
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    localparam int unsigned PATCHES = CFG.patches,
    localparam int unsigned ENGINES = CFG.engines,
    localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1,
    localparam int unsigned CREDIT_W = $clog2(MAX_EXTRA + 1),
    // the longest guaranteed time, which no extra time reaches
    localparam int unsigned CHARGE_W = $clog2((2 ** ITER_W - 1) * iteration_slots(MAX_WINDOW) + 1)
) (
    input logic   clk_i,
    input logic   rst_ni,
    input stamp_t stamp_i,

    input iter_t                                        guaranteed_i,
    input iter_t                                        maximum_i,
    input iter_t            [PATCHES-1:0]               weight_i,
    input logic             [PATCHES-1:0]               osd_enable_i,
    input iter_t            [PATCHES-1:0]               osd_extras_i,
    input window_t          [PATCHES-1:0]               commit_i,
    input window_t          [PATCHES-1:0]               window_i,
    input logic             [PATCHES-1:0][        15:0] period_i,
    input stamp_t           [PATCHES-1:0]               prediction_i,
    input logic             [PATCHES-1:0][CREDIT_W-1:0] credit_i,
    input logic             [PATCHES-1:0][ PATCHES-1:0] predicted_before_i,
    input fbp_job_request_t [PATCHES-1:0]               request_i,
    input logic             [PATCHES-1:0]               ending_i,
    input stamp_t           [PATCHES-1:0]               end_round_i,

    input logic                        chosen_valid_i,
    input logic    [      PATCHES-1:0] chosen_i,
    input logic    [PATCH_INDEX_W-1:0] chosen_patch_i,
    input stamp_t                      chosen_deadline_i,
    input window_t                     chosen_window_i,
    input logic    [    JOB_LEN_W-1:0] chosen_flits_i,
    input logic                        chosen_final_i,
    input logic                        chosen_overdue_i,
    input logic    [      PATCHES-1:0] uncovered_i,
    input logic                        pinned_uncovered_i,
    input logic    [      ENGINES-1:0] revoke_mask_i,
    input logic                        revoke_need_i,

    output logic                        staged_valid_o,
    output logic    [PATCH_INDEX_W-1:0] staged_patch_o,
    output stamp_t                      staged_deadline_o,
    output window_t                     staged_window_o,
    output logic    [    JOB_LEN_W-1:0] staged_flits_o,
    output iter_t                       staged_extra_o,
    output logic                        staged_osd_o,
    output logic    [     CREDIT_W-1:0] staged_spent_o,
    output iter_t                       staged_guaranteed_o,
    output iter_t                       staged_maximum_o,
    output logic    [      PATCHES-1:0] staged_chosen_o,
    output logic                        staged_match_o,
    output logic                        staged_final_o,
    output stamp_t                      base_reserved_o,
    output stamp_t                      full_reserved_o,
    output stamp_t                      base_job_end_o,
    output stamp_t                      full_job_end_o,
    output stamp_t                      guaranteed_end_o,
    output logic    [     CREDIT_W-1:0] available_o,
    output logic                        predict_o,
    output stamp_t                      predicted_round_o,
    output logic                        urgent_o,
    output logic    [      ENGINES-1:0] revoke_mask_o,
    output logic                        revoke_need_o,
    output logic    [     CHARGE_W-1:0] guaranteed_time_o  [MAX_WINDOW+1],
    output stamp_t  [      PATCHES-1:0] first_lead_o,
    output logic    [      PATCHES-1:0] first_predict_o
);

  localparam int unsigned SLOTS_W = $clog2(iteration_slots(MAX_WINDOW) + 1);
  localparam int unsigned ROOM_W = STAMP_W + 2;
  localparam int unsigned SPAN_W = 20;
  localparam int unsigned FIXED_CHARGE = CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD;
  localparam int unsigned GUARANTEED_LEAD = CHARGE_LOAD + PIPE_DEPTH;

  // the spare times are taken in stage 3 and used in the placement cycle, five cycles later
  localparam int unsigned MARGIN = 8;
  localparam int unsigned STAMP_AGE = 5;
  localparam int unsigned RULE2_BASE = FIXED_CHARGE + WIND_DOWN + MARGIN + STAMP_AGE;
  localparam int unsigned RULE4_BASE = FIXED_CHARGE + MARGIN + STAMP_AGE;
  localparam int unsigned URGENT_SPARE = REVOKE_CYCLES + MARGIN;

  typedef logic signed [STAMP_W-1:0] distance_t;
  typedef logic signed [ROOM_W-1:0] room_t;
  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;
  typedef logic [CHARGE_W-1:0] charge_t;

  function automatic logic [SLOTS_W-1:0] slots_of(window_t window);
    return SLOTS_W'(iteration_slots(32'(window)));
  endfunction

  // T_OSD(W) and the pass's credit, as constants selected by the window length
  function automatic charge_t osd_time_of(window_t window);
    charge_t time_value;
    time_value = '0;
    for (int unsigned length = 1; length <= MAX_WINDOW; length++) begin
      if (32'(window) == length) begin
        time_value = charge_t'(osd_time(length));
      end
    end
    return time_value;
  endfunction

  function automatic logic [CREDIT_W-1:0] osd_credit_of(window_t window);
    logic [CREDIT_W-1:0] credit_value;
    credit_value = '0;
    for (int unsigned length = 1; length <= MAX_WINDOW; length++) begin
      if (32'(window) == length) begin
        credit_value = CREDIT_W'(osd_credit(length));
      end
    end
    return credit_value;
  endfunction

  // a pass whose credit is above the cap is never reserved, whatever the truncated credit reads
  function automatic logic osd_affordable(window_t window);
    logic affordable;
    affordable = 1'b0;
    for (int unsigned length = 1; length <= MAX_WINDOW; length++) begin
      if (32'(window) == length) begin
        affordable = osd_credit(length) <= MAX_EXTRA;
      end
    end
    return affordable;
  endfunction

  // G * L_max(W) for every window length, from the register setting
  charge_t guaranteed_time_q[MAX_WINDOW+1];
  iter_t   guaranteed_q;
  iter_t   maximum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guaranteed_q <= '0;
      maximum_q    <= '0;
      for (int window = 0; window <= MAX_WINDOW; window++) begin
        guaranteed_time_q[window] <= '0;
      end
    end else begin
      guaranteed_q <= guaranteed_i;
      maximum_q    <= maximum_i;
      for (int window = 0; window <= MAX_WINDOW; window++) begin
        guaranteed_time_q[window] <=
            CHARGE_W'(guaranteed_i) * CHARGE_W'(slots_of(window_t'(window)));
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

  // (W - 1) * P_PERIOD of every patch, the distance from the start round to the first window's
  // last round, and the first job's lead from the start stamp with the forming allowance
  window_t first_rounds_q[PATCHES];
  logic [SPAN_W-1:0] first_span_q[PATCHES];
  stamp_t [PATCHES-1:0] first_lead_q;
  logic [PATCHES-1:0] first_predict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_lead_q    <= '0;
      first_predict_q <= '0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        first_rounds_q[patch] <= '0;
        first_span_q[patch]   <= '0;
      end
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        first_rounds_q[patch] <= (window_i[patch] > window_t'(1)) ? window_i[patch] - 1'b1 : '0;
        first_span_q[patch] <= SPAN_W'(first_rounds_q[patch]) * SPAN_W'(period_i[patch]);
        first_lead_q[patch] <= stamp_t'(first_span_q[patch]) + stamp_t'(FORM_ALLOWANCE);
        // a span past half the stamp range cannot be told from the past
        first_predict_q[patch] <= (period_i[patch] != '0) &&
            (first_span_q[patch] < SPAN_W'(2 ** (STAMP_W - 1) - FORM_ALLOWANCE));
      end
    end
  end

  assign first_lead_o    = first_lead_q;
  assign first_predict_o = first_predict_q;

  // stage 3: rule 2 spare time and the first uncovered prediction
  logic [PATCHES-1:0] earliest;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      earliest[patch] = uncovered_i[patch] && !chosen_i[patch];
      for (int other = 0; other < PATCHES; other++) begin
        if (other != patch && uncovered_i[other] && !chosen_i[other] &&
            !predicted_before_i[patch][other] &&
            (predicted_before_i[other][patch] || other < patch)) begin
          earliest[patch] = 1'b0;
        end
      end
    end
  end

  // fields that every stage carries
  typedef struct packed {
    logic                 valid;
    patch_index_t         patch;
    stamp_t               deadline;
    window_t              window;
    logic [JOB_LEN_W-1:0] flits;
    logic                 final_job;
    charge_t              guaranteed_time;
    iter_t                guaranteed;
    iter_t                maximum;
    logic [ENGINES-1:0]   revoke_mask;
    logic                 revoke_need;
    logic                 osd_enable;
    iter_t                osd_extras;
  } job_t;

  // An ending patch's regular job must also leave its final job's entry free, so its limit is
  // the earlier of the first uncovered prediction and the end round's entry less WIND_DOWN.
  stamp_t uncovered_limit;
  logic   own_limited;
  stamp_t own_round;
  logic   own_first;

  always_comb begin
    uncovered_limit = '0;
    for (int patch = 0; patch < PATCHES; patch++) begin
      if (earliest[patch]) begin
        uncovered_limit = prediction_i[patch];
      end
    end
    own_limited = 1'b0;
    own_round = '0;
    if (32'(chosen_patch_i) < PATCHES) begin
      own_limited = chosen_valid_i && !chosen_final_i && ending_i[chosen_patch_i];
      own_round = end_round_i[chosen_patch_i];
    end
    own_first = own_limited && (!(|earliest) ||
        (distance_t'(own_round - stamp_t'(WIND_DOWN) - uncovered_limit) < 0));
  end

  job_t   c_job_q;
  room_t  c_rule2_q;
  logic   c_limited_q;
  stamp_t c_limit_q;
  logic   c_own_q;
  logic   c_pinned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_job_q     <= '0;
      c_rule2_q   <= '0;
      c_limited_q <= 1'b0;
      c_limit_q   <= '0;
      c_own_q     <= 1'b0;
      c_pinned_q  <= 1'b0;
    end else begin
      c_job_q.valid           <= chosen_valid_i;
      c_job_q.patch           <= chosen_patch_i;
      c_job_q.deadline        <= chosen_deadline_i;
      c_job_q.window          <= chosen_window_i;
      c_job_q.flits           <= chosen_flits_i;
      c_job_q.final_job       <= chosen_final_i;
      c_job_q.guaranteed_time <= guaranteed_time_q[chosen_window_i];
      c_job_q.guaranteed      <= guaranteed_q;
      c_job_q.maximum         <= maximum_q;
      c_job_q.revoke_mask     <= revoke_mask_i;
      c_job_q.revoke_need     <= revoke_need_i;
      c_job_q.osd_enable      <= (32'(chosen_patch_i) < PATCHES) ? osd_enable_i[chosen_patch_i] : 1'b0;
      c_job_q.osd_extras      <= (32'(chosen_patch_i) < PATCHES) ? osd_extras_i[chosen_patch_i] : '0;

      // an overdue job's deadline may read as ahead again, so it gets no spare time at all
      if (chosen_overdue_i) begin
        c_rule2_q <= {1'b1, (ROOM_W - 1)'(0)};
      end else begin
        c_rule2_q <= room_t'(distance_t'(chosen_deadline_i - stamp_i)) -
            room_t'(guaranteed_time_q[chosen_window_i]) - room_t'(RULE2_BASE);
      end

      c_limited_q <= (|earliest) || own_limited;
      c_pinned_q  <= pinned_uncovered_i;
      c_own_q     <= own_first;
      c_limit_q   <= own_first ? own_round : uncovered_limit;
    end
  end

  // stage 4: rule 2 and rule 4 spare times, credit
  logic [CREDIT_W:0] refilled;

  // the range test bounds the reads of builds whose patch count is no power of two
  assign refilled = (32'(c_job_q.patch) < PATCHES) ?
      {1'b0, credit_i[c_job_q.patch]} + (CREDIT_W + 1)'(weight_i[c_job_q.patch]) : '0;

  job_t d_job_q;
  room_t d_rule2_q;
  logic d_limited_q;
  room_t d_rule4_q;
  logic [CREDIT_W-1:0] d_available_q;
  logic d_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_job_q       <= '0;
      d_rule2_q     <= '0;
      d_limited_q   <= 1'b0;
      d_rule4_q     <= '0;
      d_available_q <= '0;
      d_urgent_q    <= 1'b0;
    end else begin
      d_job_q <= c_job_q;
      d_rule2_q <= c_rule2_q;
      d_limited_q <= c_limited_q || c_pinned_q;
      // A passed prediction lies at the placement cycle, which leaves no spare time at all. The
      // rule-4 stamp is one cycle older than rule 2's, so one cycle more of margin.
      if (c_pinned_q) begin
        d_rule4_q <= {1'b1, (ROOM_W - 1)'(0)};
      end else begin
        d_rule4_q <= room_t'(distance_t'(c_limit_q - stamp_i)) -
            room_t'(c_job_q.guaranteed_time) -
            room_t'(c_own_q ? RULE4_BASE - 1 + WIND_DOWN : RULE4_BASE - 1);
      end
      d_available_q <= (refilled > (CREDIT_W + 1)'(MAX_EXTRA)) ? CREDIT_W'(MAX_EXTRA) :
          CREDIT_W'(refilled);
      d_urgent_q <= c_rule2_q <= room_t'(URGENT_SPARE);
    end
  end

  // stage 5: fits under rule 4, credit and headroom masks
  logic [MAX_EXTRA:1] allowed;
  logic [MAX_EXTRA:0] osd_allowed;
  iter_t headroom;
  charge_t osd_cycles;
  logic [CREDIT_W:0] osd_credit_needed;

  assign headroom = (d_job_q.maximum > d_job_q.guaranteed) ?
      d_job_q.maximum - d_job_q.guaranteed : '0;
  assign osd_cycles = osd_time_of(d_job_q.window);
  assign osd_credit_needed = {1'b0, osd_credit_of(d_job_q.window)};

  // the pass with x extras before it, where x = 0 decides whether the pass is reserved at all
  always_comb begin
    for (int unsigned count = 0; count <= MAX_EXTRA; count++) begin
      room_t pass_room;
      pass_room = room_t'(extra_time(count, 32'(d_job_q.window))) + room_t'(osd_cycles);
      osd_allowed[count] = d_job_q.osd_enable && osd_affordable(d_job_q.window) &&
          !d_rule2_q[ROOM_W-1] &&
          (pass_room <= d_rule2_q) &&
          (!d_limited_q || (!d_rule4_q[ROOM_W-1] && (pass_room <= d_rule4_q))) &&
          ((CREDIT_W + 1)'(count) + osd_credit_needed <= {1'b0, d_available_q}) &&
          (iter_t'(count) <= headroom) && (iter_t'(count) <= d_job_q.osd_extras);
    end
  end

  always_comb begin
    for (int unsigned count = 1; count <= MAX_EXTRA; count++) begin
      allowed[count] = !d_rule2_q[ROOM_W-1] &&
          (room_t'(extra_time(count, 32'(d_job_q.window))) <= d_rule2_q) &&
          (!d_limited_q ||
           (!d_rule4_q[ROOM_W-1] && (room_t'(extra_time(count, 32'(d_job_q.window))) <= d_rule4_q))) &&
          (CREDIT_W'(count) <= d_available_q) && (iter_t'(count) <= headroom);
    end
  end

  job_t e_job_q;
  logic [MAX_EXTRA:1] e_allowed_q;
  logic [MAX_EXTRA:0] e_osd_allowed_q;
  charge_t e_osd_cycles_q;
  logic [CREDIT_W-1:0] e_osd_credit_q;
  logic [CREDIT_W-1:0] e_available_q;
  logic e_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_job_q         <= '0;
      e_allowed_q     <= '0;
      e_osd_allowed_q <= '0;
      e_osd_cycles_q  <= '0;
      e_osd_credit_q  <= '0;
      e_available_q   <= '0;
      e_urgent_q      <= 1'b0;
    end else begin
      e_job_q         <= d_job_q;
      e_allowed_q     <= allowed;
      e_osd_allowed_q <= osd_allowed;
      e_osd_cycles_q  <= osd_cycles;
      e_osd_credit_q  <= CREDIT_W'(osd_credit_needed);
      e_available_q   <= d_available_q;
      e_urgent_q      <= d_urgent_q;
    end
  end

  // stage 6: the largest allowed count, the allowed counts form a thermometer
  logic osd;
  iter_t extra;

  assign osd = e_osd_allowed_q[0];

  always_comb begin
    extra = '0;
    for (int unsigned count = 1; count <= MAX_EXTRA; count++) begin
      if (osd ? e_osd_allowed_q[count] : e_allowed_q[count]) begin
        extra = iter_t'(count);
      end
    end
  end

  job_t f_job_q;
  iter_t f_extra_q;
  logic f_osd_q;
  logic [CREDIT_W-1:0] f_spent_q;
  charge_t f_extra_time_q;
  logic [CREDIT_W-1:0] f_available_q;
  logic f_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_job_q        <= '0;
      f_extra_q      <= '0;
      f_osd_q        <= 1'b0;
      f_spent_q      <= '0;
      f_extra_time_q <= '0;
      f_available_q  <= '0;
      f_urgent_q     <= 1'b0;
    end else begin
      f_job_q        <= e_job_q;
      f_extra_q      <= extra;
      f_osd_q        <= osd;
      f_spent_q      <= CREDIT_W'(extra) + (osd ? e_osd_credit_q : '0);
      f_extra_time_q <= CHARGE_W'(extra_time(32'(extra), 32'(e_job_q.window))) +
          (osd ? e_osd_cycles_q : '0);
      f_available_q  <= e_available_q;
      f_urgent_q     <= e_urgent_q;
    end
  end

  // The ends are taken for a placement in the next cycle, so that the placement cycle adds
  // nothing. The request is compared a cycle ahead for the same reason.
  stamp_t next_stamp;
  assign next_stamp = stamp_i + 1'b1;

  logic f_match;
  assign f_match = (32'(f_job_q.patch) < PATCHES) ?
      request_i[f_job_q.patch].valid &&
      (request_i[f_job_q.patch].deadline == f_job_q.deadline) &&
      (request_i[f_job_q.patch].window == f_job_q.window) &&
      (request_i[f_job_q.patch].flits == f_job_q.flits) : 1'b0;

  // stage 7: charges, job end and prediction of the chosen job
  logic f_period_set;
  logic [SPAN_W-1:0] f_span;

  always_comb begin
    f_period_set = 1'b0;
    f_span = '0;
    if (32'(f_job_q.patch) < PATCHES) begin
      f_period_set = period_i[f_job_q.patch] != '0;
      f_span = span_q[f_job_q.patch];
    end
  end

  logic g_valid_q;
  patch_index_t g_patch_q;
  stamp_t g_deadline_q;
  window_t g_window_q;
  logic [JOB_LEN_W-1:0] g_flits_q;
  iter_t g_extra_q;
  logic g_osd_q;
  logic [CREDIT_W-1:0] g_spent_q;
  logic [PATCHES-1:0] g_chosen_q;
  logic g_match_q;
  logic g_final_q;
  stamp_t g_base_reserved_q;
  stamp_t g_full_reserved_q;
  stamp_t g_base_job_end_q;
  stamp_t g_full_job_end_q;
  stamp_t g_guaranteed_end_q;
  logic [CREDIT_W-1:0] g_available_q;
  logic g_predict_q;
  stamp_t g_predicted_round_q;
  logic g_urgent_q;
  logic [ENGINES-1:0] g_revoke_mask_q;
  logic g_revoke_need_q;
  iter_t g_guaranteed_q;
  iter_t g_maximum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q           <= 1'b0;
      g_patch_q           <= '0;
      g_deadline_q        <= '0;
      g_window_q          <= '0;
      g_flits_q           <= '0;
      g_extra_q           <= '0;
      g_osd_q             <= 1'b0;
      g_spent_q           <= '0;
      g_chosen_q          <= '0;
      g_match_q           <= 1'b0;
      g_final_q           <= 1'b0;
      g_base_reserved_q   <= '0;
      g_full_reserved_q   <= '0;
      g_base_job_end_q    <= '0;
      g_full_job_end_q    <= '0;
      g_guaranteed_end_q  <= '0;
      g_available_q       <= '0;
      g_predict_q         <= 1'b0;
      g_predicted_round_q <= '0;
      g_urgent_q          <= 1'b0;
      g_revoke_mask_q     <= '0;
      g_revoke_need_q     <= 1'b0;
      g_guaranteed_q      <= '0;
      g_maximum_q         <= '0;
    end else begin
      g_valid_q <= f_job_q.valid;
      g_patch_q <= f_job_q.patch;
      g_deadline_q <= f_job_q.deadline;
      g_window_q <= f_job_q.window;
      g_flits_q <= f_job_q.flits;
      g_extra_q <= f_extra_q;
      g_osd_q <= f_osd_q;
      g_spent_q <= f_spent_q;
      g_chosen_q <= PATCHES'(1) << f_job_q.patch;
      g_match_q <= f_match;
      g_final_q <= f_job_q.final_job;
      g_base_reserved_q <= next_stamp + stamp_t'(FIXED_CHARGE) + stamp_t'(f_job_q.guaranteed_time);
      g_full_reserved_q <= next_stamp + stamp_t'(FIXED_CHARGE) +
          stamp_t'(f_job_q.guaranteed_time) + stamp_t'(f_extra_time_q);
      g_base_job_end_q <= next_stamp + stamp_t'(FIXED_CHARGE + WIND_DOWN) +
          stamp_t'(f_job_q.guaranteed_time);
      g_full_job_end_q <= next_stamp + stamp_t'(FIXED_CHARGE + WIND_DOWN) +
          stamp_t'(f_job_q.guaranteed_time) + stamp_t'(f_extra_time_q);
      g_guaranteed_end_q <= next_stamp + stamp_t'(GUARANTEED_LEAD) +
          stamp_t'(f_job_q.guaranteed_time);
      g_available_q <= f_available_q;
      // a span past half the stamp range cannot be told from the past
      g_predict_q <= !f_job_q.final_job && f_period_set &&
          (f_span < SPAN_W'(2 ** (STAMP_W - 1) - FORM_ALLOWANCE));
      g_predicted_round_q <= f_job_q.deadline + stamp_t'(f_span) -
          stamp_t'(DEADLINE_CYCLES - FORM_ALLOWANCE);
      g_urgent_q <= f_urgent_q;
      g_revoke_mask_q <= f_job_q.revoke_mask;
      g_revoke_need_q <= f_job_q.revoke_need;
      g_guaranteed_q <= f_job_q.guaranteed;
      g_maximum_q <= f_job_q.maximum;
    end
  end

  assign staged_valid_o      = g_valid_q;
  assign staged_patch_o      = g_patch_q;
  assign staged_deadline_o   = g_deadline_q;
  assign staged_window_o     = g_window_q;
  assign staged_flits_o      = g_flits_q;
  assign staged_extra_o      = g_extra_q;
  assign staged_osd_o        = g_osd_q;
  assign staged_spent_o      = g_spent_q;
  assign staged_guaranteed_o = g_guaranteed_q;
  assign staged_maximum_o    = g_maximum_q;
  assign staged_chosen_o     = g_chosen_q;
  assign staged_match_o      = g_match_q;
  assign staged_final_o      = g_final_q;
  assign base_reserved_o     = g_base_reserved_q;
  assign full_reserved_o     = g_full_reserved_q;
  assign base_job_end_o      = g_base_job_end_q;
  assign full_job_end_o      = g_full_job_end_q;
  assign guaranteed_end_o    = g_guaranteed_end_q;
  assign available_o         = g_available_q;
  assign predict_o           = g_predict_q;
  assign predicted_round_o   = g_predicted_round_q;
  assign urgent_o            = g_urgent_q;
  assign revoke_mask_o       = g_revoke_mask_q;
  assign revoke_need_o       = g_revoke_need_q;

  always_comb begin
    for (int window = 0; window <= MAX_WINDOW; window++) begin
      guaranteed_time_o[window] = guaranteed_time_q[window];
    end
  end

`ifndef SYNTHESIS
  // the pass is never reserved beyond the patch's credit or its count of extras
  osd_within_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f_osd_q |-> (f_spent_q <= f_available_q) && f_job_q.osd_enable &&
      (f_extra_q <= f_job_q.osd_extras));

  // a passed prediction that needs the engine refuses every extra and the pass
  pinned_refuses_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_limited_q && d_rule4_q[ROOM_W-1] |-> (allowed == '0) && (osd_allowed == '0));

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_first_check
    // the first job's round part never lies closer to its start stamp than the forming allowance
    first_lead_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_predict_q[patch] |-> (first_lead_q[patch] >= stamp_t'(FORM_ALLOWANCE)) &&
        !first_lead_q[patch][STAMP_W-1]);
  end

  // the guaranteed time is read at the window length of a request, 2 to MAX_WINDOW
  window_in_table_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(chosen_window_i) <= MAX_WINDOW) && (32'(c_job_q.window) <= MAX_WINDOW) &&
      (32'(f_job_q.window) <= MAX_WINDOW));
`endif

endmodule
