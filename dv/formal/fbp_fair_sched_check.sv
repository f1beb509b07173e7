module fbp_fair_sched_check
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    parameter int unsigned COUNT_W = 14,
    parameter int unsigned WAIT_BOUND = 16384,
    parameter bit CHECK_SAFETY = 1'b1,
    parameter bit CHECK_WAIT = 1'b1,
    localparam int unsigned OCCUPANCY_W = JOB_LEN_W + 2
) (
    // a checker reads only the fields it judges
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    input stamp_t stamp_i,
    input fbp_job_request_t [CFG.patches-1:0] request_i,
    input fbp_job_grant_t grant_i,
    input logic [CFG.engines-1:0] drain_i,
    input fbp_engine_to_sched_t [CFG.engines-1:0] engine_i,
    input fbp_sched_to_engine_t [CFG.engines-1:0] engine_o,
    input iter_t guaranteed_i,
    input iter_t maximum_i,
    input logic [CFG.patches-1:0] flush_i,
    input logic [CFG.engines-1:0][OCCUPANCY_W-1:0] occupancy_i
);

  localparam int unsigned P = CFG.patches;
  localparam int unsigned E = CFG.engines;
  localparam int unsigned FIXED_CHARGE = CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD;
  // pipeline margin of rule 2
  localparam int unsigned MARGIN = 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 1) + 1;
  localparam int unsigned PATCH_INDEX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned ENGINE_INDEX_W = (E > 1) ? $clog2(E) : 1;

  typedef logic signed [STAMP_W-1:0] distance_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t iteration_length(window_t window);
    return count_t'(iteration_slots(32'(window)));
  endfunction

  // T_OSD(W) as a constant for each window length
  function automatic count_t pass_length(window_t window);
    count_t length;
    length = '0;
    for (int unsigned rounds = 1; rounds <= MAX_WINDOW; rounds++) begin
      if (32'(window) == rounds) begin
        length = count_t'(osd_time(rounds));
      end
    end
    return length;
  endfunction

  // grant decoded per patch and engine
  logic grant_ok;
  logic [P-1:0] grant_patch;
  logic [E-1:0] grant_engine;
  logic [PATCH_INDEX_W-1:0] grant_index;
  logic [ENGINE_INDEX_W-1:0] grant_engine_index;

  assign grant_index = grant_i.patch[PATCH_INDEX_W-1:0];
  assign grant_engine_index = grant_i.engine[ENGINE_INDEX_W-1:0];

  assign grant_ok = grant_i.valid && (32'(grant_i.patch) < P) && (32'(grant_i.engine) < E);

  always_comb begin
    for (int patch = 0; patch < P; patch++) begin
      grant_patch[patch] = grant_ok && (32'(grant_i.patch) == patch);
    end
    for (int engine = 0; engine < E; engine++) begin
      grant_engine[engine] = grant_ok && (32'(grant_i.engine) == engine);
    end
  end

  // A job is charged and started with ITER as it was six cycles before its placement, so that a
  // write in between applies to the next job only.
  localparam int unsigned ITER_AGE = 6;

  iter_t guaranteed_age_q[ITER_AGE];
  iter_t maximum_age_q[ITER_AGE];
  iter_t charged_guaranteed;
  iter_t charged_maximum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int age = 0; age < ITER_AGE; age++) begin
        guaranteed_age_q[age] <= '0;
        maximum_age_q[age]    <= '0;
      end
    end else begin
      guaranteed_age_q[0] <= guaranteed_i;
      maximum_age_q[0]    <= maximum_i;
      for (int age = 1; age < ITER_AGE; age++) begin
        guaranteed_age_q[age] <= guaranteed_age_q[age-1];
        maximum_age_q[age]    <= maximum_age_q[age-1];
      end
    end
  end

  assign charged_guaranteed = guaranteed_age_q[ITER_AGE-1];
  assign charged_maximum    = maximum_age_q[ITER_AGE-1];

  // requests granted and not yet dropped
  logic [P-1:0] granted_q;
  logic [P-1:0] candidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      for (int patch = 0; patch < P; patch++) begin
        if (grant_patch[patch]) begin
          granted_q[patch] <= 1'b1;
        end else if (!request_i[patch].valid) begin
          granted_q[patch] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int patch = 0; patch < P; patch++) begin
      candidate[patch] = request_i[patch].valid && !granted_q[patch];
    end
  end

  // cycles since the last grant, saturating at the packet reader's job time
  localparam int unsigned SPACING_W = $clog2(GRANT_SPACING + 1);

  logic [SPACING_W-1:0] since_grant_q;
  logic spacing_ok;

  function automatic logic stamp_reached(stamp_t now, stamp_t mark);
    stamp_t since;
    since = now - mark;
    return !since[STAMP_W-1];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_grant_q <= SPACING_W'(GRANT_SPACING);
    end else if (grant_ok) begin
      since_grant_q <= SPACING_W'(1);
    end else if (32'(since_grant_q) < GRANT_SPACING) begin
      since_grant_q <= since_grant_q + 1'b1;
    end
  end

  assign spacing_ok = 32'(since_grant_q) >= GRANT_SPACING;

  // timetable in cycles since each placement, with the charge of the scheduling chapter
  count_t elapsed_q[E];
  count_t charge_q[E];
  count_t base_q[E];
  count_t length_q[E];
  count_t pass_q[E];
  logic [E-1:0] started_q;
  logic [E-1:0] pending_q;
  logic [E-1:0] idle_at_grant_q;
  logic [E-1:0] ended;
  logic [E-1:0] opened;
  logic [E-1:0] free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < E; engine++) begin
        elapsed_q[engine] <= '1;
        charge_q[engine]  <= '0;
        base_q[engine]    <= '0;
        length_q[engine]  <= '0;
        pass_q[engine]    <= '0;
      end
      started_q <= '0;
      pending_q <= '0;
      idle_at_grant_q <= '0;
    end else begin
      for (int engine = 0; engine < E; engine++) begin
        started_q[engine] <= grant_engine[engine];
        if (grant_engine[engine]) begin
          count_t length;
          length = iteration_length(request_i[grant_index].window);
          elapsed_q[engine] <= count_t'(1);
          length_q[engine]  <= length;
          pass_q[engine]    <= pass_length(request_i[grant_index].window);
          charge_q[engine]  <= count_t'(FIXED_CHARGE) + count_t'(charged_guaranteed) * length;
          base_q[engine]    <= count_t'(FIXED_CHARGE) + count_t'(charged_guaranteed) * length;
        end else begin
          if (elapsed_q[engine] != '1) begin
            elapsed_q[engine] <= elapsed_q[engine] + 1'b1;
          end
          if (started_q[engine]) begin
            charge_q[engine] <= charge_q[engine] + count_t'(engine_o[engine].extra) * length_q[engine] +
                count_t'(leg_switch_time(32'(engine_o[engine].extra))) +
                (engine_o[engine].osd ? pass_q[engine] : '0);
          end else if (engine_o[engine].revoke) begin
            // a cut never ends before the guaranteed part and the unload, the charge without extras
            charge_q[engine] <= (elapsed_q[engine] + count_t'(REVOKE_CYCLES - 1) > base_q[engine]) ?
                elapsed_q[engine] + count_t'(REVOKE_CYCLES - 1) : base_q[engine];
          end
        end

        // a placed job is pending until the engine reports it stored, or leaves idle after a
        // placement on an idle engine
        if (grant_engine[engine]) begin
          pending_q[engine]       <= 1'b1;
          idle_at_grant_q[engine] <= engine_i[engine].idle;
        end else if (engine_i[engine].stored || (idle_at_grant_q[engine] && !engine_i[engine].idle))
        begin
          pending_q[engine] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < E; engine++) begin
      ended[engine] = !started_q[engine] && (elapsed_q[engine] >= charge_q[engine]);
      // the next packet is taken while the last result unloads
      opened[engine] = !started_q[engine] &&
          (32'(elapsed_q[engine]) + LOAD_OVERLAP >= 32'(charge_q[engine]));
      free[engine] = opened[engine] && !pending_q[engine] && !engine_i[engine].stored &&
          (engine_i[engine].idle || engine_i[engine].ending);
    end
  end

  // flits in each job channel and drain events in the scheduler's pipe
  logic [E-1:0][OCCUPANCY_W-1:0] channel_q;
  logic [E-1:0][CFG.job_stages-1:0] drain_pipe_q;
  logic [E-1:0][OCCUPANCY_W-1:0] expected_occupancy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q    <= '0;
      drain_pipe_q <= '0;
    end else begin
      for (int engine = 0; engine < E; engine++) begin
        channel_q[engine] <= channel_q[engine] +
            (grant_engine[engine] ? OCCUPANCY_W'(request_i[grant_index].flits) : '0) -
            OCCUPANCY_W'(drain_i[engine]);
        drain_pipe_q[engine] <= (drain_pipe_q[engine] << 1) | CFG.job_stages'(drain_i[engine]);
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < E; engine++) begin
      expected_occupancy[engine] = channel_q[engine];
      for (int stage = 0; stage < CFG.job_stages; stage++) begin
        expected_occupancy[engine] += OCCUPANCY_W'(drain_pipe_q[engine][stage]);
      end
    end
  end

  // timetable end of each patch's last job, and the requests that have entered the timetable
  stamp_t end_stamp_q[E];
  logic [PATCH_INDEX_W-1:0] engine_patch_q[E];
  stamp_t job_end_q[P];
  logic [P-1:0] job_end_passed_q;
  logic [P-1:0] entered_q;
  stamp_t base_end_q[E];
  stamp_t cut_end[E];

  // a revoked reservation ends REVOKE cycles after the decision, or at its charge without extras
  always_comb begin
    for (int engine = 0; engine < E; engine++) begin
      cut_end[engine] = stamp_i - 1'b1 + stamp_t'(REVOKE_CYCLES);
      if (distance_t'(base_end_q[engine] - cut_end[engine]) > 0) begin
        cut_end[engine] = base_end_q[engine];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < E; engine++) begin
        end_stamp_q[engine]    <= '0;
        base_end_q[engine]     <= '0;
        engine_patch_q[engine] <= '0;
      end
      for (int patch = 0; patch < P; patch++) begin
        job_end_q[patch] <= '0;
      end
      job_end_passed_q <= '1;
      entered_q        <= '0;
    end else begin
      for (int engine = 0; engine < E; engine++) begin
        if (grant_engine[engine]) begin
          end_stamp_q[engine] <= stamp_i + stamp_t'(FIXED_CHARGE) + stamp_t'(charged_guaranteed) *
              stamp_t'(iteration_length(request_i[grant_index].window));
          base_end_q[engine] <= stamp_i + stamp_t'(FIXED_CHARGE) + stamp_t'(charged_guaranteed) *
              stamp_t'(iteration_length(request_i[grant_index].window));
          engine_patch_q[engine] <= grant_index;
        end else if (started_q[engine]) begin
          end_stamp_q[engine] <= end_stamp_q[engine] +
              stamp_t'(engine_o[engine].extra) * stamp_t'(length_q[engine]) +
              stamp_t'(leg_switch_time(32'(engine_o[engine].extra))) +
              (engine_o[engine].osd ? stamp_t'(pass_q[engine]) : '0);
        end else if (engine_o[engine].revoke) begin
          end_stamp_q[engine] <= cut_end[engine];
        end
      end
      for (int patch = 0; patch < P; patch++) begin
        logic cut;
        stamp_t cut_job_end;
        cut = 1'b0;
        cut_job_end = '0;
        for (int engine = 0; engine < E; engine++) begin
          if (engine_o[engine].revoke && (32'(engine_patch_q[engine]) == patch) &&
              (job_end_q[patch] == end_stamp_q[engine] + stamp_t'(WIND_DOWN))) begin
            cut = 1'b1;
            cut_job_end = cut_end[engine] + stamp_t'(WIND_DOWN);
          end
        end
        if (grant_patch[patch]) begin
          job_end_q[patch] <= stamp_i + stamp_t'(FIXED_CHARGE + WIND_DOWN) +
              stamp_t'(charged_guaranteed) *
              stamp_t'(iteration_length(request_i[patch].window));
          job_end_passed_q[patch] <= 1'b0;
        end else begin
          for (int engine = 0; engine < E; engine++) begin
            if (started_q[engine] && (32'(engine_patch_q[engine]) == patch)) begin
              job_end_q[patch] <= job_end_q[patch] +
                  stamp_t'(engine_o[engine].extra) * stamp_t'(length_q[engine]) +
                  stamp_t'(leg_switch_time(32'(engine_o[engine].extra))) +
                  (engine_o[engine].osd ? stamp_t'(pass_q[engine]) : '0);
            end
          end
          if (cut && !job_end_passed_q[patch]) begin
            job_end_q[patch] <= cut_job_end;
          end else if (stamp_reached(stamp_i, job_end_q[patch])) begin
            job_end_passed_q[patch] <= 1'b1;
          end
        end
        if (flush_i[patch]) begin
          job_end_passed_q[patch] <= 1'b1;
        end
        entered_q[patch] <= candidate[patch] &&
            (job_end_passed_q[patch] || stamp_reached(stamp_i, job_end_q[patch])) &&
            stamp_reached(stamp_i, request_i[patch].deadline -
                                   stamp_t'(DEADLINE_CYCLES - FORM_ALLOWANCE));
      end
    end
  end

  // extras of the last grant, checked against its sideband start
  logic grant_seen_q;
  logic [E-1:0] grant_engine_q;
  logic others_waiting_q;
  iter_t grant_guaranteed_q;
  iter_t grant_maximum_q;
  iter_t headroom;
  logic [E-1:0] start;
  iter_t start_extra;
  logic start_osd;
  iter_t start_guaranteed;

  assign headroom = (grant_maximum_q > grant_guaranteed_q) ? grant_maximum_q - grant_guaranteed_q :
      '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_seen_q       <= 1'b0;
      grant_engine_q     <= '0;
      others_waiting_q   <= 1'b0;
      grant_guaranteed_q <= '0;
      grant_maximum_q    <= '0;
    end else begin
      grant_seen_q     <= grant_ok;
      grant_engine_q   <= grant_engine;
      others_waiting_q <= |(entered_q & ~grant_patch);
      if (grant_ok) begin
        grant_guaranteed_q <= charged_guaranteed;
        grant_maximum_q    <= charged_maximum;
      end
    end
  end

  always_comb begin
    start_extra = '0;
    start_osd = 1'b0;
    start_guaranteed = '0;
    for (int engine = 0; engine < E; engine++) begin
      start[engine] = engine_o[engine].start;
      if (grant_engine_q[engine]) begin
        start_extra = engine_o[engine].extra;
        start_osd = engine_o[engine].osd;
        start_guaranteed = engine_o[engine].guaranteed;
      end
    end
  end

  // rule 2: an extra grant's full charge with its pass, the wind-down and the margin end by the
  // deadline
  stamp_t grant_stamp_q;
  stamp_t grant_deadline_q;
  count_t grant_length_q;
  count_t grant_pass_q;
  logic   extra_fits;

  always_ff @(posedge clk_i) begin
    if (grant_ok) begin
      grant_stamp_q    <= stamp_i;
      grant_deadline_q <= request_i[grant_index].deadline;
      grant_length_q   <= iteration_length(request_i[grant_index].window);
      grant_pass_q     <= pass_length(request_i[grant_index].window);
    end
  end

  assign extra_fits = ((start_extra == '0) && !start_osd) ||
      (int'(distance_t'(grant_deadline_q - grant_stamp_q)) >=
       int'(FIXED_CHARGE + WIND_DOWN + MARGIN) +
       (int'(grant_guaranteed_q) + int'(start_extra)) * int'(grant_length_q) +
       int'(leg_switch_time(32'(start_extra))) + (start_osd ? int'(grant_pass_q) : 0));

  // cycles that each candidate has waited for its grant
  logic [WAIT_W-1:0] wait_q[P];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int patch = 0; patch < P; patch++) begin
        wait_q[patch] <= '0;
      end
    end else begin
      for (int patch = 0; patch < P; patch++) begin
        if (!candidate[patch] || grant_patch[patch]) begin
          wait_q[patch] <= '0;
        end else if (32'(wait_q[patch]) < WAIT_BOUND) begin
          wait_q[patch] <= wait_q[patch] + 1'b1;
        end
      end
    end
  end

  // proof form, one expression each
  if (CHECK_SAFETY) begin : g_safety
    grant_request_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_i.valid || (grant_ok && candidate[grant_index]));

    grant_engine_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_i.valid || (grant_ok && free[grant_engine_index]));

    grant_spacing_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_i.valid || spacing_ok);

    start_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start == grant_engine_q);

    extra_headroom_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_seen_q || start_extra <= headroom);

    start_guaranteed_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_seen_q || start_guaranteed == grant_guaranteed_q);

    extra_alone_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_seen_q || !others_waiting_q || ((start_extra == '0) && !start_osd));

    extra_deadline_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_seen_q || extra_fits);

    for (genvar engine = 0; engine < E; engine++) begin : g_engine
      occupancy_p :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          occupancy_i[engine] == expected_occupancy[engine]);
    end
  end

  if (CHECK_WAIT) begin : g_wait
    for (genvar patch = 0; patch < P; patch++) begin : g_patch
      wait_p :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[patch]) < WAIT_BOUND);
    end
  end

`ifndef FORMAL
  // simulation form
  grant_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> grant_ok && candidate[grant_index]);

  grant_engine_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> grant_ok && free[grant_engine_index]);

  grant_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid |-> spacing_ok);

  one_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start));

  start_after_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok |=> engine_o[$past(
      grant_i.engine
  )].start);

  no_start_without_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_ok |=> start == '0);

  extra_headroom_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok |=> start_extra <= headroom);

  start_guaranteed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_ok |=> start_guaranteed == grant_guaranteed_q);

  extra_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_ok && |(entered_q & ~grant_patch) |=> (start_extra == '0) && !start_osd);

  extra_deadline_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok |=> extra_fits);

  for (genvar engine = 0; engine < E; engine++) begin : g_occupancy
    occupancy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        occupancy_i[engine] == expected_occupancy[engine]);

    no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        occupancy_i[engine] == '0 && !grant_engine[engine] |=> occupancy_i[engine] != '1);
  end

  // a request that drops without a grant (its patch halted) ends the wait as well
  for (genvar patch = 0; patch < P; patch++) begin : g_wait_sim
    wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $rose(candidate[patch]) |-> ##[0:WAIT_BOUND-1] grant_patch[patch] || !candidate[patch]);
  end
`endif

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
