module fbp_fair_sched_proof
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter int unsigned ENGINES = 2,
    parameter int unsigned JOB_STAGES = 2,
    parameter int unsigned DROP_LIMIT = 3,
    parameter int unsigned REQUEST_GAP = 3,
    parameter int unsigned GUARANTEED_LIMIT = 2,
    parameter int unsigned MAXIMUM_LIMIT = 4,
    parameter int unsigned WINDOW_LIMIT = 2,
    parameter int unsigned DEADLINE_SPAN = 64,
    parameter int unsigned START_BOUND = 4,
    parameter int unsigned WAIT_BOUND = 160,
    parameter int unsigned JOB_FLITS = 0,
    parameter bit CHECK_SAFETY = 1'b1,
    parameter bit CHECK_WAIT = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PATCHES-1:0] request_valid_i,
    input stamp_t [PATCHES-1:0] request_deadline_i,
    input window_t [PATCHES-1:0] request_window_i,
    input logic [PATCHES-1:0] request_final_i,
    input logic [ENGINES-1:0] drain_i,
    input logic [ENGINES-1:0] idle_i,
    input logic [ENGINES-1:0] stored_i,
    input logic [ENGINES-1:0] ending_i,
    input iter_t [PATCHES-1:0] weight_i,
    input logic [PATCHES-1:0] osd_enable_i,
    input iter_t [PATCHES-1:0] osd_extras_i,
    input iter_t guaranteed_i,
    input iter_t maximum_i
);

  localparam fbp_cfg_t CFG = '{
      patches: PATCHES,
      window_rounds: 2,
      engines: ENGINES,
      msg_width: 6,
      job_stages: JOB_STAGES,
      table_stages: 1,
      result_stages: 1
  };
  localparam int unsigned OCCUPANCY_W = JOB_LEN_W + 2;
  localparam int unsigned HELD_W = $clog2(DROP_LIMIT + 1) + 1;
  localparam int unsigned GAP_W = $clog2(REQUEST_GAP + 1) + 1;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // stamp counter, cleared by reset as the block's own is
  stamp_t stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  // iteration limits are taken in the first cycle and held
  iter_t guaranteed;
  iter_t maximum;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      guaranteed <= guaranteed_i;
      maximum    <= maximum_i;
    end
  end

  iteration_m :
  assume property (@(posedge clk_i) guaranteed >= iter_t'(1) &&
      guaranteed <= iter_t'(GUARANTEED_LIMIT) && maximum >= guaranteed &&
      maximum <= iter_t'(MAXIMUM_LIMIT));

  // job requests of the window manager
  fbp_job_request_t [PATCHES-1:0] request;

  always_comb begin
    for (int patch = 0; patch < PATCHES; patch++) begin
      request[patch]           = '0;
      request[patch].valid     = request_valid_i[patch];
      request[patch].deadline  = request_deadline_i[patch];
      request[patch].final_job = request_final_i[patch];
      request[patch].window    = request_window_i[patch];
      request[patch].flits     = (JOB_FLITS != 0) ? JOB_LEN_W'(JOB_FLITS) :
          JOB_LEN_W'(job_flits(32'(request_window_i[patch])));
    end
  end

  fbp_job_grant_t grant;
  fbp_engine_to_sched_t [ENGINES-1:0] engine_status;
  fbp_sched_to_engine_t [ENGINES-1:0] engine_control;
  logic [ENGINES-1:0][OCCUPANCY_W-1:0] occupancy;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_status[engine]      = '0;
      engine_status[engine].idle = idle_i[engine];
      engine_status[engine].stored = stored_i[engine];
      engine_status[engine].ending = ending_i[engine];
    end
  end

  fbp_fair_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stamp_i      (stamp_q),
      .request_i    (request),
      .grant_o      (grant),
      .drain_i      (drain_i),
      .engine_i     (engine_status),
      .engine_o     (engine_control),
      .guaranteed_i (guaranteed),
      .maximum_i    (maximum),
      .weight_i     (weight_i),
      .osd_enable_i (osd_enable_i),
      .osd_extras_i (osd_extras_i),
      .commit_i     ('{default: window_t'(1)}),
      .window_i     ('{default: window_t'(2)}),
      .period_i     ('0),
      .flush_i      ('0),
      .halt_i       ('0),
      .round_event_i('0),
      .occupancy_o  (occupancy),
      .due_o        ()
  );

  fbp_fair_sched_check #(
      .CFG         (CFG),
      .COUNT_W     (10),
      .WAIT_BOUND  (WAIT_BOUND),
      .CHECK_SAFETY(CHECK_SAFETY),
      .CHECK_WAIT  (CHECK_WAIT)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stamp_i     (stamp_q),
      .request_i   (request),
      .grant_i     (grant),
      .drain_i     (drain_i),
      .engine_i    (engine_status),
      .engine_o    (engine_control),
      .guaranteed_i(guaranteed),
      .maximum_i   (maximum),
      .flush_i     ('0),
      .occupancy_i (occupancy)
  );

  // a request holds its payload and stays until granted, then drops within DROP_LIMIT cycles
  fbp_job_request_t [PATCHES-1:0] request_q;
  logic [PATCHES-1:0] waiting_q;
  logic [HELD_W-1:0] held_q[PATCHES];
  logic [GAP_W-1:0] gap_q[PATCHES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      waiting_q <= '0;
      for (int patch = 0; patch < PATCHES; patch++) begin
        held_q[patch] <= '0;
        gap_q[patch]  <= GAP_W'(REQUEST_GAP);
      end
    end else begin
      request_q <= request;
      for (int patch = 0; patch < PATCHES; patch++) begin
        waiting_q[patch] <= u_check.candidate[patch] && !u_check.grant_patch[patch];
        if (u_check.granted_q[patch] && request_valid_i[patch]) begin
          held_q[patch] <= held_q[patch] + 1'b1;
        end else begin
          held_q[patch] <= '0;
        end
        if (request_valid_i[patch]) begin
          gap_q[patch] <= '0;
        end else if (32'(gap_q[patch]) < REQUEST_GAP) begin
          gap_q[patch] <= gap_q[patch] + 1'b1;
        end
      end
    end
  end

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_request
    hold_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !(request_q[patch].valid && request_valid_i[patch]) || request[patch] == request_q[patch]);

    keep_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !waiting_q[patch] || request_valid_i[patch]);

    drop_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_q[patch]) < DROP_LIMIT);

    // the next job of a patch follows the commit of its last one, many cycles after the grant
    gap_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        request_q[patch].valid || !request_valid_i[patch] || 32'(gap_q[patch]) >= REQUEST_GAP);

    window_m :
    assume property (@(posedge clk_i)
        request_window_i[patch] >= window_t'(1) && request_window_i[patch] <= window_t'(WINDOW_LIMIT));
  end

  // bounded wait only: a new request's deadline lies at most DEADLINE_SPAN cycles ahead, and an
  // engine takes a placed job within START_BOUND cycles and holds it stored no longer than that
  if (CHECK_WAIT) begin : g_wait_env
    logic [ENGINES-1:0][7:0] start_wait_q;
    logic [ENGINES-1:0][7:0] stored_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_wait_q  <= '0;
        stored_wait_q <= '0;
      end else begin
        for (int engine = 0; engine < ENGINES; engine++) begin
          start_wait_q[engine] <= u_check.pending_q[engine] ? start_wait_q[engine] + 1'b1 : '0;
          stored_wait_q[engine] <= stored_i[engine] ? stored_wait_q[engine] + 1'b1 : '0;
        end
      end
    end

    for (genvar patch = 0; patch < PATCHES; patch++) begin : g_patch
      deadline_m :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          request_q[patch].valid || !request_valid_i[patch] ||
          (request_deadline_i[patch] - stamp_q) <= stamp_t'(DEADLINE_SPAN));
    end

    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
      start_m :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          32'(start_wait_q[engine]) < START_BOUND);

      stored_m :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          32'(stored_wait_q[engine]) < START_BOUND);

      // an engine has ended its decoding by the time its reservation opens
      decoded_m :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
          !u_check.opened[engine] || u_check.pending_q[engine] || stored_i[engine] ||
          idle_i[engine] || ending_i[engine]);
    end
  end

  // drains come only from flits placed in the channel
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_drain
    drain_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        !drain_i[engine] || u_check.channel_q[engine] != '0);
  end

  // induction lemmas tying the scheduler's state to the checker's
  granted_l :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_sched.u_timetable.granted_q == u_check.granted_q);

  pending_l :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_sched.u_timetable.pending_q == u_check.pending_q);

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_lemma
    stamp_t since_reserved;
    stamp_t expected_since;

    assign since_reserved = stamp_q - u_sched.u_timetable.reserved_q[engine];
    assign expected_since = u_check.started_q[engine] ?
        stamp_t'(1) - stamp_t'(u_check.charge_q[engine]) -
        stamp_t'(engine_control[engine].extra) * stamp_t'(u_check.length_q[engine]) -
        stamp_t'(leg_switch_time(32'(engine_control[engine].extra))) -
        (engine_control[engine].osd ? stamp_t'(u_check.pass_q[engine]) : '0) :
        stamp_t'(u_check.elapsed_q[engine]) - stamp_t'(u_check.charge_q[engine]);

    drain_pipe_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_sched.u_timetable.g_engine[engine].drain_pipe_q == u_check.drain_pipe_q[engine]);

    // an ended reservation stays ended until the next placement
    ended_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_sched.u_timetable.ended_q[engine] || u_check.ended[engine]);

    // a saturated count stands for a reservation long past
    reserved_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!u_check.started_q[engine] && u_check.elapsed_q[engine] == '1) ||
        since_reserved == expected_since);

    charge_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(u_check.charge_q[engine]) <= CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD +
        MAXIMUM_LIMIT * iteration_slots(WINDOW_LIMIT) + leg_switch_time(MAXIMUM_LIMIT) +
        osd_time(WINDOW_LIMIT) && 32'(u_check.length_q[engine]) <= iteration_slots(WINDOW_LIMIT) &&
        32'(u_check.pass_q[engine]) <= osd_time(WINDOW_LIMIT));
  end

endmodule
