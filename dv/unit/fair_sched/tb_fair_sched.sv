`timescale 1ns / 100ps

module tb_fair_sched;
  import fbp_pkg::*;

  localparam fbp_cfg_t CFG = FBP_DEFAULT_CFG;
  localparam int P = CFG.patches;
  localparam int E = CFG.engines;
  localparam int OCCUPANCY_W = JOB_LEN_W + 2;
  localparam int FIXED = CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD;
  localparam int MARGIN = 8;
  localparam int FORM = FORM_ALLOWANCE;
  localparam int REVOKE = PIPE_DEPTH + CHARGE_UNLOAD;
  localparam int RUNS = 2;
  localparam int CYCLES = 90_000;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int ROUND_PERIOD = 600;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // register settings, common to both runs
  stamp_t stamp;
  iter_t guaranteed;
  iter_t maximum;
  iter_t [P-1:0] weight;
  window_t [P-1:0] commit;
  logic [P-1:0][15:0] period;
  logic [P-1:0] flush;

  // two schedulers see the same rounds and registers and engines of different speed
  fbp_job_request_t [RUNS-1:0][P-1:0] request;
  fbp_job_grant_t [RUNS-1:0] grant;
  logic [RUNS-1:0][E-1:0] drain;
  fbp_engine_to_sched_t [RUNS-1:0][E-1:0] status;
  fbp_sched_to_engine_t [RUNS-1:0][E-1:0] control;
  logic [RUNS-1:0][E-1:0][OCCUPANCY_W-1:0] occupancy;
  logic [RUNS-1:0][P-1:0] due;

  for (genvar run = 0; run < RUNS; run++) begin : g_run
    fbp_fair_sched #(
        .CFG(CFG)
    ) dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .stamp_i     (stamp),
        .request_i   (request[run]),
        .grant_o     (grant[run]),
        .drain_i     (drain[run]),
        .engine_i    (status[run]),
        .engine_o    (control[run]),
        .guaranteed_i(guaranteed),
        .maximum_i   (maximum),
        .weight_i    (weight),
        .commit_i    (commit),
        .period_i    (period),
        .flush_i     (flush),
        .occupancy_o (occupancy[run]),
        .due_o       (due[run])
    );
  end

  // random numbers
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(rng_state >> 33);
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  function automatic int slots(int window);
    return (window * 8 > int'(PIPE_DEPTH)) ? window * 8 : int'(PIPE_DEPTH);
  endfunction

  function automatic int charge(int window, int extra);
    return FIXED + (int'(guaranteed) + extra) * slots(window);
  endfunction

  function automatic int later(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // jobs of every patch, the stamp of the window's last round in cycles from the start
  typedef struct {
    int last_stamp;
    int window;
    bit final_job;
  } job_t;

  job_t jobs[P][$];
  int start_offset;

  task automatic make_jobs();
    for (int p = 0; p < P; p++) begin
      int s;
      // the first half start with long reservations, and the second half end an experiment
      // right behind them, so that their final jobs must revoke extras
      if (p < P / 2) begin
        s = 100 + 40 * p;
      end else begin
        s = 100 + 40 * (P / 2) + 25 * (p - P / 2);
        jobs[p].push_back('{last_stamp: s, window: 8, final_job: 1'b1});
        s += 3 * ROUND_PERIOD + range(0, 200);
      end
      while (s < CYCLES - 6000) begin
        int windows;
        windows = range(3, 8);
        for (int k = 0; k < windows; k++) begin
          // a late round now and then
          s += (k == 0) ? 0 : int'(commit[p]) * ROUND_PERIOD + (rnd() % 8 == 0 ? range(1, 300) : 0);
          jobs[p].push_back('{last_stamp: s, window: 8, final_job: 1'b0});
        end
        // the experiment ends one round after its last regular window
        s += ROUND_PERIOD;
        jobs[p].push_back('{last_stamp: s, window: 5, final_job: 1'b1});
        s += range(2, 5) * ROUND_PERIOD;
      end
    end
  endtask

  // each run's view of the data path: data stored, previous job committed, engine progress
  int cycle;
  int next_job[RUNS][P];
  int data_ready[RUNS][P];
  int committed_at[RUNS][P];
  bit outstanding[RUNS][P];
  bit granted_seen[RUNS][P];
  int engine_patch[RUNS][E];
  int engine_idle_from[RUNS][E];
  int engine_busy_from[RUNS][E];
  int commit_due[RUNS][P];
  int drains_owed[RUNS][E];
  int placed_cycle[RUNS][E];
  int placed_window[RUNS][E];
  int drain_from[RUNS][E];

  // timetable of the scheduling chapter, kept for run 0
  int reserved_end[E];
  int guaranteed_end[E];
  int extras_of[E];
  int job_end[P];
  bit job_end_valid[P];
  int prediction_round[P];
  bit predicted[P];
  int credit[P];
  int entry_of[P];
  bit waiting[P];

  int grants;
  int extras_granted;
  int revocations;
  int rule4_limited;
  int rule2_exact;
  int late_placements;
  int flushes;

  function automatic int prediction(int p);
    return job_end_valid[p] ? later(prediction_round[p], job_end[p]) : prediction_round[p];
  endfunction

  function automatic int stamp_of(int time_value);
    return time_value + start_offset;
  endfunction

  function automatic int entry(int p, int run_job);
    int s;
    s = jobs[p][run_job].last_stamp + FORM;
    return job_end_valid[p] ? later(s, job_end[p]) : s;
  endfunction

  // first uncovered live prediction of another patch at cycle t, NEVER if none
  function automatic int rule4_limit(int t, int placed);
    int limit;
    limit = NEVER;
    for (int p = 0; p < P; p++) begin
      int pi;
      int rank;
      int covered;
      if (!predicted[p] || prediction(p) <= t) continue;
      pi   = prediction(p);
      rank = 1;
      for (int q = 0; q < P; q++) begin
        if (q == p || !predicted[q] || prediction(q) <= t) continue;
        if (prediction(q) < pi || (prediction(q) == pi && q < p)) rank++;
      end
      covered = 0;
      for (int e = 0; e < E; e++) if (reserved_end[e] <= pi) covered++;
      if (rank >= covered && p != placed && pi < limit) limit = pi;
    end
    return limit;
  endfunction

  // a prediction passing within the pipeline's reach makes the limit uncertain
  function automatic bit prediction_near(int t);
    for (int p = 0; p < P; p++) begin
      if (predicted[p] && prediction(p) > t - 12 && prediction(p) <= t + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // checks of a placement against the rules, then the timetable update
  task automatic check_grant(int t, int p, int e, int x);
    int j;
    int w;
    int deadline;
    int spare;
    int limit;
    int headroom;
    int cap;
    bit others;
    j = next_job[0][p];
    w = jobs[p][j].window;
    deadline = jobs[p][j].last_stamp + int'(DEADLINE_CYCLES);
    for (int q = 0; q < P; q++) begin
      if (q != p && waiting[q] && entry_of[q] <= t - 8 &&
          jobs[q][next_job[0][q]].last_stamp < jobs[p][j].last_stamp) begin
        $fatal(1, "patch %0d placed at %0d ahead of patch %0d with an earlier deadline", p, t, q);
      end
    end
    if (t < entry_of[p])
      $fatal(1, "patch %0d placed at %0d before its entry %0d", p, t, entry_of[p]);
    if (t > entry_of[p] + 400) late_placements++;
    if (reserved_end[e] > t)
      $fatal(1, "engine %0d placed at %0d before its end %0d", e, t, reserved_end[e]);

    credit[p] = (credit[p] + int'(weight[p]) > int'(MAX_EXTRA)) ? int'(MAX_EXTRA) :
        credit[p] + int'(weight[p]);
    headroom = (maximum > guaranteed) ? int'(maximum) - int'(guaranteed) : 0;
    others = 1'b0;
    for (int q = 0; q < P; q++) if (q != p && waiting[q] && entry_of[q] <= t - 1) others = 1'b1;
    limit = rule4_limit(t, p);
    if (x > credit[p]) $fatal(1, "patch %0d got %0d extras with credit %0d", p, x, credit[p]);
    if (x > headroom) $fatal(1, "patch %0d got %0d extras with headroom %0d", p, x, headroom);
    if (x != 0 && t + charge(w, x) + WIND_DOWN + MARGIN > deadline) begin
      $fatal(1, "patch %0d: %0d extras at %0d pass the deadline %0d", p, x, t, deadline);
    end
    if (x != 0 && others) begin
      for (int q = 0; q < P; q++) begin
        if (q != p && waiting[q] && entry_of[q] <= t - 1)
          $display("patch %0d waits from %0d", q, entry_of[q]);
      end
      $fatal(1, "patch %0d got extras at %0d while another job waits", p, t);
    end
    if (x != 0 && limit != NEVER && t + charge(w, x) + MARGIN > limit) begin
      $fatal(1, "patch %0d: %0d extras at %0d reach past the prediction at %0d", p, x, t, limit);
    end

    // the largest count is taken when only rule 1 and rule 2 bind
    spare = deadline - t - charge(w, 0) - int'(WIND_DOWN) - MARGIN;
    cap   = (spare < 0) ? 0 : spare / slots(w);
    if (cap > credit[p]) cap = credit[p];
    if (cap > headroom) cap = headroom;
    if (!others && !prediction_near(t) && limit == NEVER) begin
      if (x != cap) $fatal(1, "patch %0d at %0d: %0d extras, rules 1 and 2 give %0d", p, t, x, cap);
      rule2_exact++;
    end
    if (!others && limit != NEVER && x < cap) rule4_limited++;

    credit[p] -= x;
    grants++;
    if (x != 0) extras_granted++;
    reserved_end[e] = t + charge(w, x);
    guaranteed_end[e] = t + int'(CHARGE_LOAD) + int'(guaranteed) * slots(w) + int'(PIPE_DEPTH);
    extras_of[e] = x;
    job_end[p] = reserved_end[e] + int'(WIND_DOWN);
    job_end_valid[p] = 1'b1;
    predicted[p] = !jobs[p][j].final_job && period[p] != 0;
    prediction_round[p] = jobs[p][j].last_stamp + int'(commit[p]) * int'(period[p]) + FORM;
    waiting[p] = 1'b0;
  endtask

  task automatic check_revoke(int t, int e);
    int latest;
    bit urgent;
    for (int f = 0; f < E; f++) begin
      if (reserved_end[f] <= t + REVOKE)
        $fatal(1, "revoke at %0d while engine %0d ends at %0d", t, f, reserved_end[f]);
    end
    if (extras_of[e] == 0) $fatal(1, "revoke of engine %0d, which has no extras", e);
    if (guaranteed_end[e] > t) $fatal(1, "revoke of engine %0d before its guaranteed end", e);
    latest = -1;
    for (int f = 0; f < E; f++) begin
      if (extras_of[f] != 0 && guaranteed_end[f] <= t && (latest < 0 || reserved_end[f] > reserved_end[latest])) begin
        latest = f;
      end
    end
    if (latest != e) $fatal(1, "revoke of engine %0d, latest candidate is %0d", e, latest);
    urgent = 1'b0;
    for (int p = 0; p < P; p++) begin
      int j;
      int spare;
      if (!waiting[p] || entry_of[p] > t) continue;
      j = next_job[0][p];
      spare = jobs[p][j].last_stamp + int'(DEADLINE_CYCLES) - t - charge(jobs[p][j].window, 0) -
          int'(WIND_DOWN) - MARGIN;
      if (spare <= REVOKE + MARGIN) urgent = 1'b1;
    end
    if (!urgent) $fatal(1, "revoke at %0d without an urgent waiting job", t);
    for (int p = 0; p < P; p++) begin
      if (job_end_valid[p] && job_end[p] == reserved_end[e] + int'(WIND_DOWN)) begin
        job_end[p] = t + REVOKE + int'(WIND_DOWN);
      end
    end
    reserved_end[e] = t + REVOKE;
    extras_of[e] = 0;
    revocations++;
  endtask

  // request, engine and drain models of one run
  task automatic drive_run(int run);
    for (int p = 0; p < P; p++) begin
      int j;
      j = next_job[run][p];
      request[run][p] = '0;
      if (j >= jobs[p].size()) continue;
      request[run][p].deadline = stamp_t'(stamp_of(jobs[p][j].last_stamp + int'(DEADLINE_CYCLES)));
      request[run][p].window = window_t'(jobs[p][j].window);
      request[run][p].final_job = jobs[p][j].final_job;
      request[run][p].flits = JOB_LEN_W'(job_flits(jobs[p][j].window));
      request[run][p].valid = cycle >= data_ready[run][p] && !outstanding[run][p] &&
          !granted_seen[run][p] && cycle > committed_at[run][p];
    end
    for (int e = 0; e < E; e++) begin
      status[run][e] = '0;
      status[run][e].idle = !(cycle >= engine_busy_from[run][e] && cycle < engine_idle_from[run][e]);
      drain[run][e] = drains_owed[run][e] != 0 && cycle >= drain_from[run][e];
    end
  endtask

  fbp_job_grant_t [RUNS-1:0] grant_seen;
  fbp_sched_to_engine_t [RUNS-1:0][E-1:0] control_seen;

  task automatic update_run(int run);
    for (int p = 0; p < P; p++) begin
      if (commit_due[run][p] == cycle) begin
        outstanding[run][p]  = 1'b0;
        committed_at[run][p] = cycle;
      end
    end
    for (int e = 0; e < E; e++) begin
      if (drain[run][e]) drains_owed[run][e]--;
      if (control_seen[run][e].revoke) begin
        // the engine stops at once and unloads within the cut reservation
        int stop;
        stop = cycle + range(2, 22);
        if (stop < engine_idle_from[run][e]) begin
          engine_idle_from[run][e] = stop;
          commit_due[run][engine_patch[run][e]] = stop + range(1, int'(WIND_DOWN) - 8);
        end
      end
    end
    for (int e = 0; e < E; e++) begin
      if (control_seen[run][e].start) begin
        int w;
        int reserved;
        w = placed_window[run][e];
        reserved = placed_cycle[run][e] + charge(w, int'(control_seen[run][e].extra));
        engine_busy_from[run][e] = cycle + range(2, 30);
        if (run == 0) begin
          engine_idle_from[run][e] = range(engine_busy_from[run][e] + 20, reserved - 1);
        end else begin
          engine_idle_from[run][e] = range(reserved - 40, reserved - 1);
        end
        commit_due[run][engine_patch[run][e]] = engine_idle_from[run][e] +
            range(1, int'(WIND_DOWN) - 8);
        drains_owed[run][e] += job_flits(w);
        drain_from[run][e] = cycle + range(1, 12);
      end
    end
    if (grant_seen[run].valid) begin
      int p;
      int e;
      p = int'(grant_seen[run].patch);
      e = int'(grant_seen[run].engine);
      granted_seen[run][p] = 1'b1;
      outstanding[run][p] = 1'b1;
      engine_patch[run][e] = p;
      placed_cycle[run][e] = cycle;
      placed_window[run][e] = jobs[p][next_job[run][p]].window;
      engine_idle_from[run][e] = NEVER;
      engine_busy_from[run][e] = NEVER;
    end
    for (int p = 0; p < P; p++) begin
      if (granted_seen[run][p] && !request[run][p].valid && !(grant_seen[run].valid && int'(grant_seen[run].patch) == p)) begin
        granted_seen[run][p] = 1'b0;
        next_job[run][p]++;
        if (next_job[run][p] < jobs[p].size()) begin
          data_ready[run][p] = jobs[p][next_job[run][p]].last_stamp +
              ((run == 0) ? range(10, 80) : range(FORM - 40, FORM - 3));
        end
      end
    end
  endtask

  // the extras of a grant appear on the sideband in the next cycle
  function automatic int pending_extra(int e);
    return int'(control[0][e].extra);
  endfunction

  // main loop
  int seed;
  int grant_cycle;
  int grant_patch;
  int grant_engine;
  bit grant_open;
  bit trace;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    void'(rnd());
    start_offset = 32'hf000 - 2 * seed;
    guaranteed = iter_t'(range(4, 7));
    maximum = iter_t'(int'(guaranteed) + 32);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p < P / 2) ? 30 : range(2, 16));
      commit[p] = window_t'(4);
      period[p] = 16'(ROUND_PERIOD);
    end
    // one patch without prediction
    period[P-1] = '0;
    flush = '0;
    make_jobs();
    for (int p = 0; p < P; p++) begin
      credit[p] = 0;
      job_end_valid[p] = 1'b0;
      predicted[p] = 1'b0;
      waiting[p] = 1'b0;
      for (int run = 0; run < RUNS; run++) begin
        next_job[run][p] = 0;
        outstanding[run][p] = 1'b0;
        granted_seen[run][p] = 1'b0;
        committed_at[run][p] = -1;
        commit_due[run][p] = -1;
        data_ready[run][p] = jobs[p][0].last_stamp + ((run == 0) ? 10 : FORM - 3);
      end
    end
    for (int e = 0; e < E; e++) begin
      reserved_end[e] = 0;
      guaranteed_end[e] = 0;
      extras_of[e] = 0;
      for (int run = 0; run < RUNS; run++) begin
        engine_idle_from[run][e] = 0;
        engine_busy_from[run][e] = 0;
        drains_owed[run][e] = 0;
        drain_from[run][e] = 0;
      end
    end
    grants = 0;
    extras_granted = 0;
    revocations = 0;
    rule4_limited = 0;
    rule2_exact = 0;
    late_placements = 0;
    flushes = 0;
    grant_open = 1'b0;

    rst_n = 1'b0;
    cycle = 0;
    stamp = stamp_t'(stamp_of(0));
    for (int run = 0; run < RUNS; run++) drive_run(run);
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      stamp = stamp_t'(stamp_of(cycle));

      // a flush between experiments, when neither run has a job of the patch
      flush = '0;
      if (cycle % 997 == 500) begin
        int p;
        int j;
        p = range(0, P - 1);
        j = next_job[0][p];
        if (j > 0 && j < jobs[p].size() && jobs[p][j-1].final_job &&
            data_ready[0][p] > cycle + 2 && data_ready[1][p] > cycle + 2 && next_job[1][p] == j &&
            !outstanding[0][p] && !outstanding[1][p] && !granted_seen[0][p] &&
            !granted_seen[1][p]) begin
          flush[p] = 1'b1;
          job_end_valid[p] = 1'b0;
          predicted[p] = 1'b0;
          credit[p] = 0;
          if (waiting[p]) entry_of[p] = jobs[p][j].last_stamp + FORM;
          flushes++;
        end
      end

      for (int run = 0; run < RUNS; run++) drive_run(run);
      #0.5;

      // both runs decide alike
      if (grant[0] != grant[1]) begin
        $fatal(1, "cycle %0d: grants differ between the runs: %p and %p", cycle, grant[0],
               grant[1]);
      end
      if (due[0] != due[1]) $fatal(1, "cycle %0d: job ends differ between the runs", cycle);
      if (control[0] != control[1]) begin
        $fatal(1, "cycle %0d: sidebands differ between the runs", cycle);
      end

      // entry of the model's jobs
      for (int p = 0; p < P; p++) begin
        int j;
        j = next_job[0][p];
        if (!waiting[p] && j < jobs[p].size() && !granted_seen[0][p] && !outstanding[0][p]) begin
          waiting[p]  = 1'b1;
          entry_of[p] = entry(p, j);
        end
      end

      // the extras of last cycle's grant are on the sideband now
      if (grant_open) begin
        if (!control[0][grant_engine].start) $fatal(1, "no sideband start after a grant");
        check_grant(grant_cycle, grant_patch, grant_engine, pending_extra(grant_engine));
        grant_open = 1'b0;
      end
      for (int e = 0; e < E; e++) begin
        if (control[0][e].revoke) check_revoke(cycle - 1, e);
      end

      if (trace && grant[0].valid)
        $display("cycle %0d grant patch %0d engine %0d", cycle, grant[0].patch, grant[0].engine);
      if (grant[0].valid) begin
        grant_open   = 1'b1;
        grant_cycle  = cycle;
        grant_patch  = int'(grant[0].patch);
        grant_engine = int'(grant[0].engine);
      end

      // no regular job may wait past its deadline
      for (int p = 0; p < P; p++) begin
        if (waiting[p] && cycle > jobs[p][next_job[0][p]].last_stamp + int'(DEADLINE_CYCLES)) begin
          $fatal(1, "patch %0d job %0d still waits at its deadline", p, next_job[0][p]);
        end
      end

      grant_seen   = grant;
      control_seen = control;
      @(posedge clk);
      #0.1;
      for (int run = 0; run < RUNS; run++) update_run(run);
    end

    for (int run = 0; run < RUNS; run++) begin
      for (int e = 0; e < E; e++) begin
        if (drains_owed[run][e] == 0 && occupancy[run][e] != '0) begin
          $fatal(1, "run %0d engine %0d occupancy %0d with every flit drained", run, e,
                 occupancy[run][e]);
        end
      end
    end
    $display(
        "%0d grants, %0d with extras, %0d exact under rule 2, %0d limited by rule 4, %0d revocations, %0d flushes",
        grants, extras_granted, rule2_exact, rule4_limited, revocations, flushes);
    if (flushes == 0) $fatal(1, "no flush");
    if (grants < 200) $fatal(1, "only %0d grants", grants);
    if (extras_granted == 0) $fatal(1, "no extra iteration was reserved");
    if (rule2_exact == 0) $fatal(1, "no placement was checked exactly");
    if (rule4_limited == 0) $fatal(1, "rule 4 never limited the extras");
    if (revocations == 0) $fatal(1, "no revocation");
    $display("PASS tb_fair_sched");
    $finish;
  end

endmodule
