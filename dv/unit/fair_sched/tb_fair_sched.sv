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
  localparam int OVERLAP = LOAD_OVERLAP;
  localparam int JOINT_WINDOW = 32;
  // the window manager's shared packet reader takes max(W, 6) cycles a job
  localparam int READER_CYCLES = (MAX_WINDOW > 6) ? MAX_WINDOW : 6;
  localparam int RUNS = 2;
  localparam int CYCLES = 90_000;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int ROUND_PERIOD = 600;
  // window length of the random run, whose start rounds lie W - 1 rounds before the first window
  localparam int RUN_WINDOW = 8;
  // a span of half the stamp range less FORM or more leaves no prediction
  localparam int SPAN_LIMIT = 32496;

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
  logic [P-1:0] osd_enable;
  iter_t [P-1:0] osd_extras;
  window_t [P-1:0] commit;
  window_t [P-1:0] window_rounds;
  logic [P-1:0][15:0] period;
  logic [P-1:0] flush;
  logic [P-1:0] phase_halt;
  fbp_round_event_t round_event;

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
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .stamp_i      (stamp),
        .request_i    (request[run]),
        .grant_o      (grant[run]),
        .drain_i      (drain[run]),
        .engine_i     (status[run]),
        .engine_o     (control[run]),
        .guaranteed_i (guaranteed),
        .maximum_i    (maximum),
        .weight_i     (weight),
        .osd_enable_i (osd_enable),
        .osd_extras_i (osd_extras),
        .commit_i     (commit),
        .window_i     (window_rounds),
        .period_i     (period),
        .flush_i      (flush),
        .halt_i       (phase_halt),
        .round_event_i(round_event),
        .occupancy_o  (occupancy[run]),
        .due_o        (due[run])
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
    return (window * int'(BEATS_PER_SLICE) > int'(PIPE_DEPTH)) ? window * int'(BEATS_PER_SLICE) :
        int'(PIPE_DEPTH);
  endfunction

  // extras run past a leg switch before each of the first three, each charged 32 cycles
  function automatic int extra_cycles(int window, int extra);
    return extra * slots(window) + ((extra < 3) ? extra : 3) * 32;
  endfunction

  function automatic int charge(int window, int extra);
    return FIXED + int'(guaranteed) * slots(window) + extra_cycles(window, extra);
  endfunction

  // the ordered-statistics pass adds T_OSD(W) to the charge and costs whole iterations of credit
  function automatic int pass_cycles(int window, bit osd);
    return osd ? int'(osd_time(window)) : 0;
  endfunction

  function automatic int pass_credit(int window);
    return (int'(osd_time(window)) + slots(window) - 1) / slots(window);
  endfunction

  function automatic int charge_with(int window, int extra, bit osd);
    return charge(window, extra) + pass_cycles(window, osd);
  endfunction

  // the most extras whose charged time fits in spare cycles
  function automatic int extras_within(int spare, int window);
    int count;
    count = 0;
    while (count < int'(MAX_EXTRA) && extra_cycles(window, count + 1) <= spare) count++;
    return count;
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

  // start and end rounds as they leave the ingress, one a cycle
  typedef struct {
    int at;
    int patch;
    int last_stamp;
    bit start;
  } end_event_t;

  end_event_t end_events[$];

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
        // announced after the first half is placed, which then holds extras these jobs revoke
        end_events.push_back('{at: s + range(FORM - 25, FORM - 20), patch: p, last_stamp: s,
                               start: 1'b0});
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
        end_events.push_back('{at: s + range(5, FORM - 20), patch: p, last_stamp: s,
                               start: 1'b0});
        // the next experiment starts one to four rounds later, and its first window can end late
        s += range(1, 4) * ROUND_PERIOD;
        end_events.push_back('{at: s + range(5, FORM - 20), patch: p, last_stamp: s,
                               start: 1'b1});
        s += (RUN_WINDOW - 1) * ROUND_PERIOD + ((rnd() % 8 == 0) ? range(1, 300) : 0);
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
  int engine_stored_from[RUNS][E];
  int engine_stored_until[RUNS][E];
  int engine_ending_from[RUNS][E];
  bit idle_at_grant[RUNS][E];
  int commit_due[RUNS][P];
  int drains_owed[RUNS][E];
  int placed_cycle[RUNS][E];
  int placed_window[RUNS][E];
  int drain_from[RUNS][E];
  // drains of the last cycles, the latest in bit 0
  int unsigned drain_history[RUNS][E];

  // timetable of the scheduling chapter, kept for run 0
  int reserved_end[E];
  int guaranteed_end[E];
  int extras_of[E];
  bit osd_of[E];
  int job_end[P];
  bit job_end_valid[P];
  int prediction_round[P];
  bit predicted[P];
  int credit[P];
  int entry_of[P];
  bit waiting[P];
  bit ending[P];
  int end_round[P];
  int end_round_at[P];
  int engine_of_patch[P];
  bit start_held[P];
  int start_round[P];
  bit restarted[P];
  bit end_held[P];
  bit first_kind[P];
  int end_seen_at;
  int last_grant;
  int end_ambiguous;

  int grants;
  int extras_granted;
  int passes_granted;
  int passes_refused;
  int passes_with_extras;
  int passes_revoked;
  int revocations;
  int rule4_limited;
  int rule2_exact;
  int passed_exact;
  int late_placements;
  int flushes;
  int joint_revocations;
  int first_predictions;
  int held_starts;
  int pinned_limited;
  int first_limited;
  int own_limited;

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

  // The first uncovered prediction of another patch at cycle t, NEVER if none. A prediction at
  // or before t stays live and lies at t, ahead of every later one. That of the placed patch is
  // its own job and takes no rank. A regular job of an ending patch must also leave its final
  // job's entry free, so its limit is WIND_DOWN before the end round's entry at the latest, from
  // OWN_LIMIT_AGE cycles after the end round leaves the ingress.
  localparam int OWN_LIMIT_AGE = 6;

  int limit_patch;

  function automatic int rule4_limit(int t, int placed, bit regular_job);
    int limit;
    int pinned;
    int free_now;
    limit = NEVER;
    limit_patch = -1;
    pinned = 0;
    free_now = 0;
    for (int q = 0; q < P; q++) if (q != placed && predicted[q] && prediction(q) <= t) pinned++;
    for (int e = 0; e < E; e++) if (reserved_end[e] <= t) free_now++;
    if (pinned != 0 && pinned >= free_now) return t;
    for (int p = 0; p < P; p++) begin
      int pi;
      int rank;
      int covered;
      if (p == placed || !predicted[p] || prediction(p) <= t) continue;
      pi   = prediction(p);
      rank = 1 + pinned;
      for (int q = 0; q < P; q++) begin
        if (q == p || q == placed || !predicted[q] || prediction(q) <= t) continue;
        if (prediction(q) < pi || (prediction(q) == pi && q < p)) rank++;
      end
      covered = 0;
      for (int e = 0; e < E; e++) if (reserved_end[e] <= pi) covered++;
      if (rank >= covered && pi < limit) begin
        limit = pi;
        limit_patch = p;
      end
    end
    if (regular_job && ending[placed] && t >= end_round_at[placed] + OWN_LIMIT_AGE &&
        end_round[placed] - int'(WIND_DOWN) < limit) begin
      limit = end_round[placed] - int'(WIND_DOWN);
      limit_patch = placed;
    end
    return limit;
  endfunction

  // An engine whose job is the last of an ending patch and ends after the final job's entry from
  // the end round gives up its extras and pass, as a halted patch's job does.
  function automatic bit holds_back_final(int t, int e);
    for (int p = 0; p < P; p++) begin
      if (ending[p] && job_end_valid[p] && engine_of_patch[p] == e &&
          job_end[p] == reserved_end[e] + int'(WIND_DOWN) && job_end[p] > end_round[p] &&
          (extras_of[e] != 0 || osd_of[e]) && reserved_end[e] > t + REVOKE)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // the revocation of such an engine keeps the guaranteed part of its job
  localparam int OWN_RELEASE = 9 * E + 3;

  int own_revocations;
  int own_in_guaranteed;
  int held_back_since[E];

  task automatic own_revoke(int t, int e);
    int cut;
    cut = later(t + REVOKE, guaranteed_end[e] + int'(CHARGE_UNLOAD));
    if (cut + int'(WIND_DOWN) > t + REVOKE + int'(WIND_DOWN)) own_in_guaranteed++;
    for (int p = 0; p < P; p++) begin
      if (job_end_valid[p] && job_end[p] == reserved_end[e] + int'(WIND_DOWN)) begin
        job_end[p] = cut + int'(WIND_DOWN);
        if (waiting[p]) entry_of[p] = entry(p, next_job[0][p]);
      end
    end
    reserved_end[e] = cut;
    if (osd_of[e]) passes_revoked++;
    extras_of[e] = 0;
    osd_of[e] = 1'b0;
    own_revocations++;
  endtask

  // a prediction passed within the pipeline's seven stages before the placement
  function automatic bit prediction_passed(int t);
    for (int p = 0; p < P; p++) begin
      if (predicted[p] && prediction(p) > t - 8 && prediction(p) <= t) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An end round the scheduler saw at cycle t. A live prediction stays when it has passed or its
  // round part is earlier. The end round of an experiment begun while ending is kept for the
  // final placement and leaves the prediction alone.
  task automatic see_end_round(int t, int p, int last_stamp);
    int round_part;
    round_part = last_stamp + FORM;
    if (ending[p] && restarted[p]) begin
      end_held[p] = 1'b1;
    end else begin
      if (!(predicted[p] && (prediction(p) <= t || prediction_round[p] < round_part))) begin
        prediction_round[p] = round_part;
      end
      predicted[p] = 1'b1;
      first_kind[p] = 1'b0;
    end
    ending[p] = 1'b1;
    end_round[p] = round_part;
    end_round_at[p] = t;
    end_seen_at = t;
  endtask

  // A start round predicts the first job W - 1 rounds on, or after the final job of an ending
  // patch is placed.
  task automatic see_start_round(int t, int p, int start_stamp);
    int span;
    bit first;
    span = (int'(window_rounds[p]) - 1) * int'(period[p]);
    first = period[p] != 0 && span < SPAN_LIMIT;
    if (ending[p]) begin
      start_held[p] = first;
      start_round[p] = start_stamp + span + FORM;
      restarted[p] = 1'b1;
      held_starts++;
    end else begin
      predicted[p] = first;
      prediction_round[p] = start_stamp + span + FORM;
      first_kind[p] = 1'b1;
      if (first) first_predictions++;
    end
    end_seen_at = t;
  endtask

  // checks of a placement against the rules, then the timetable update
  task automatic check_grant(int t, int p, int e, int x, bit o);
    int j;
    int w;
    int deadline;
    int spare;
    int limit;
    int headroom;
    int cap;
    int regular_round;
    int expected_extra;
    bit expected_osd;
    bit regular;
    bit others;
    bit settled_view;
    j = next_job[0][p];
    w = jobs[p][j].window;
    deadline = jobs[p][j].last_stamp + int'(DEADLINE_CYCLES);
    if (t - last_grant < READER_CYCLES)
      $fatal(1, "patch %0d placed at %0d, %0d cycles after the last grant", p, t, t - last_grant);
    last_grant = t;
    // the stages see an end round about ten cycles after it leaves the ingress
    settled_view = end_seen_at < t - 14;
    if (!settled_view) end_ambiguous++;
    for (int q = 0; q < P; q++) begin
      if (q != p && waiting[q] && entry_of[q] <= t - 8 &&
          jobs[q][next_job[0][q]].last_stamp < jobs[p][j].last_stamp) begin
        $fatal(1, "patch %0d placed at %0d ahead of patch %0d with an earlier deadline", p, t, q);
      end
    end
    if (t < entry_of[p])
      $fatal(1, "patch %0d placed at %0d before its entry %0d", p, t, entry_of[p]);
    if (t > entry_of[p] + 400) late_placements++;
    if (reserved_end[e] - OVERLAP > t)
      $fatal(1, "engine %0d placed at %0d before it opens, its end is %0d", e, t, reserved_end[e]);

    credit[p] = (credit[p] + int'(weight[p]) > int'(MAX_EXTRA)) ? int'(MAX_EXTRA) :
        credit[p] + int'(weight[p]);
    headroom = (maximum > guaranteed) ? int'(maximum) - int'(guaranteed) : 0;
    others = 1'b0;
    for (int q = 0; q < P; q++) if (q != p && waiting[q] && entry_of[q] <= t - 1) others = 1'b1;
    limit = rule4_limit(t, p, !jobs[p][j].final_job);
    if (x + (o ? pass_credit(w) : 0) > credit[p])
      $fatal(1, "patch %0d got %0d extras and pass %0d with credit %0d", p, x, o, credit[p]);
    if (x > headroom) $fatal(1, "patch %0d got %0d extras with headroom %0d", p, x, headroom);
    if (o && !osd_enable[p]) $fatal(1, "patch %0d got the pass at %0d while it is off", p, t);
    if (o && x > int'(osd_extras[p]))
      $fatal(1, "patch %0d got %0d extras before the pass, %0d allowed", p, x, osd_extras[p]);
    if ((x != 0 || o) && t + charge_with(w, x, o) + WIND_DOWN + MARGIN > deadline) begin
      $fatal(1, "patch %0d: %0d extras and pass %0d at %0d pass the deadline %0d", p, x, o, t,
             deadline);
    end
    if ((x != 0 || o) && others) begin
      for (int q = 0; q < P; q++) begin
        if (q != p && waiting[q] && entry_of[q] <= t - 1)
          $display("patch %0d waits from %0d", q, entry_of[q]);
      end
      $fatal(1, "patch %0d got extras at %0d while another job waits", p, t);
    end
    if (settled_view && (x != 0 || o) && limit != NEVER &&
        t + charge_with(w, x, o) + MARGIN > limit) begin
      $fatal(1, "patch %0d: %0d extras and pass %0d at %0d reach past the prediction at %0d", p, x,
             o, t, limit);
    end

    // The largest count is taken when only rules 1 and 2 bind. The pass comes first when it fits
    // with no extras, and then the extras share what is left with it.
    spare = deadline - t - charge(w, 0) - int'(WIND_DOWN) - MARGIN;
    cap   = (spare < 0) ? 0 : extras_within(spare, w);
    if (cap > credit[p]) cap = credit[p];
    if (cap > headroom) cap = headroom;
    expected_osd = osd_enable[p] && spare >= pass_cycles(w, 1'b1) && credit[p] >= pass_credit(w);
    expected_extra = cap;
    if (expected_osd) begin
      expected_extra = extras_within(spare - pass_cycles(w, 1'b1), w);
      if (expected_extra > credit[p] - pass_credit(w)) expected_extra = credit[p] - pass_credit(w);
      if (expected_extra > headroom) expected_extra = headroom;
      if (expected_extra > int'(osd_extras[p])) expected_extra = int'(osd_extras[p]);
    end
    if (settled_view && !others && limit == NEVER) begin
      if (x != expected_extra || o != expected_osd)
        $fatal(1, "patch %0d at %0d: %0d extras and pass %0d, rules 1 and 2 give %0d and %0d", p,
               t, x, o, expected_extra, expected_osd);
      rule2_exact++;
      if (prediction_passed(t)) passed_exact++;
    end
    if (!others && limit != NEVER && x < cap) begin
      rule4_limited++;
      if (limit == t) pinned_limited++;
      else if (limit_patch == p) own_limited++;
      else if (first_kind[limit_patch]) first_limited++;
    end

    credit[p] -= x + (o ? pass_credit(w) : 0);
    grants++;
    if (x != 0) extras_granted++;
    if (o) passes_granted++;
    if (o && x != 0) passes_with_extras++;
    if (osd_enable[p] && !o) passes_refused++;
    reserved_end[e] = t + charge_with(w, x, o);
    guaranteed_end[e] = t + int'(CHARGE_LOAD) + int'(guaranteed) * slots(w) +
        int'(PIPE_DEPTH);
    extras_of[e] = x;
    osd_of[e] = o;
    job_end[p] = reserved_end[e] + int'(WIND_DOWN);
    job_end_valid[p] = 1'b1;
    engine_of_patch[p] = e;

    // an ending patch's next job is predicted at the earlier of the two round parts
    regular = !jobs[p][j].final_job && period[p] != 0;
    regular_round = jobs[p][j].last_stamp + int'(commit[p]) * int'(period[p]) + FORM;
    first_kind[p] = 1'b0;
    if (jobs[p][j].final_job && end_held[p]) begin
      // the kept end round: the patch stays ending, predicted at the earlier round part
      predicted[p] = 1'b1;
      first_kind[p] = start_held[p] && start_round[p] < end_round[p];
      prediction_round[p] = first_kind[p] ? start_round[p] : end_round[p];
      start_held[p] = 1'b0;
      restarted[p] = 1'b0;
      end_held[p] = 1'b0;
    end else if (jobs[p][j].final_job) begin
      ending[p] = 1'b0;
      predicted[p] = start_held[p];
      prediction_round[p] = start_round[p];
      first_kind[p] = start_held[p];
      if (start_held[p]) first_predictions++;
      start_held[p] = 1'b0;
      restarted[p] = 1'b0;
    end else if (ending[p]) begin
      predicted[p] = 1'b1;
      prediction_round[p] = (!regular || end_round[p] < regular_round) ? end_round[p] :
          regular_round;
    end else begin
      predicted[p] = regular;
      prediction_round[p] = regular_round;
    end
    waiting[p] = 1'b0;
  endtask

  // The revocations of one decision are the latest candidates, one for each urgent waiting job
  // beyond the engines that end within REVOKE cycles.
  task automatic check_revokes(int t, bit [E-1:0] mask);
    int count;
    int soon;
    int candidates;
    int urgent_most;
    int urgent_least;
    count = $countones(mask);
    soon = 0;
    candidates = 0;
    for (int f = 0; f < E; f++) begin
      bit candidate;
      if (reserved_end[f] <= t + REVOKE) soon++;
      candidate = (extras_of[f] != 0 || osd_of[f]) && guaranteed_end[f] <= t &&
          reserved_end[f] > t + REVOKE;
      if (candidate) candidates++;
      if (mask[f] && !candidate)
        $fatal(1, "revoke of engine %0d at %0d, which is no candidate", f, t);
      for (int e = 0; e < E; e++) begin
        if (mask[e] && !mask[f] && candidate && (reserved_end[f] > reserved_end[e] ||
            (reserved_end[f] == reserved_end[e] && f < e)))
          $fatal(1, "revoke of engine %0d at %0d passes over the later engine %0d", e, t, f);
      end
    end
    urgent_most = 0;
    urgent_least = 0;
    for (int p = 0; p < P; p++) begin
      int j;
      int spare;
      if (!waiting[p] || entry_of[p] > t) continue;
      j = next_job[0][p];
      spare = jobs[p][j].last_stamp + int'(DEADLINE_CYCLES) - t - charge(jobs[p][j].window, 0) -
          int'(WIND_DOWN) - MARGIN;
      if (spare <= REVOKE + MARGIN + JOINT_WINDOW) begin
        urgent_most++;
        if (entry_of[p] <= t - 9) urgent_least++;
      end
    end
    if (count > urgent_most - soon)
      $fatal(1, "%0d revocations at %0d for %0d urgent jobs and %0d engines ending", count, t,
             urgent_most, soon);
    if (count < urgent_least - soon && count < candidates)
      $fatal(1, "%0d revocations at %0d for %0d urgent jobs, %0d engines ending, %0d candidates",
             count, t, urgent_least, soon, candidates);
    for (int e = 0; e < E; e++) begin
      if (!mask[e]) continue;
      for (int p = 0; p < P; p++) begin
        if (job_end_valid[p] && job_end[p] == reserved_end[e] + int'(WIND_DOWN)) begin
          job_end[p] = t + REVOKE + int'(WIND_DOWN);
          // a job already waiting enters at the cut job end
          if (waiting[p]) entry_of[p] = entry(p, next_job[0][p]);
        end
      end
      reserved_end[e] = t + REVOKE;
      if (osd_of[e]) passes_revoked++;
      extras_of[e] = 0;
      osd_of[e] = 1'b0;
    end
    revocations += count;
    if (count > 1) joint_revocations++;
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
      status[run][e].stored = cycle >= engine_stored_from[run][e] &&
          cycle < engine_stored_until[run][e];
      status[run][e].ending = cycle >= engine_ending_from[run][e] &&
          cycle < engine_idle_from[run][e];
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
      drain_history[run][e] = {drain_history[run][e][30:0], drain[run][e]};
      if (control_seen[run][e].revoke) begin
        // the engine stops at once and unloads within the cut reservation
        int stop;
        stop = cycle + range(2, 22);
        if (stop < engine_idle_from[run][e]) begin
          engine_idle_from[run][e] = stop;
          if (engine_ending_from[run][e] > cycle + 1) engine_ending_from[run][e] = cycle + 1;
          commit_due[run][engine_patch[run][e]] = stop + range(1, int'(WIND_DOWN) - 8);
        end
      end
    end
    for (int e = 0; e < E; e++) begin
      if (control_seen[run][e].start) begin
        int w;
        int reserved;
        w = placed_window[run][e];
        reserved = placed_cycle[run][e] +
            charge_with(w, int'(control_seen[run][e].extra), control_seen[run][e].osd);
        // the engine of run 0 reports its stored job, the one of run 1 only when it was not idle
        // at the start, so that its pending flag also clears on leaving idle
        engine_busy_from[run][e] = cycle + range(2, 30);
        if (run == 0 || !idle_at_grant[run][e]) begin
          engine_stored_from[run][e]  = cycle + 1;
          engine_stored_until[run][e] = engine_busy_from[run][e] + 3;
        end
        // decoding ends within the charge, and the unload takes the rest of it
        if (run == 0) begin
          engine_ending_from[run][e] = range(engine_busy_from[run][e] + 20,
                                             reserved - int'(CHARGE_UNLOAD));
        end else begin
          engine_ending_from[run][e] = range(reserved - int'(CHARGE_UNLOAD) - 40,
                                             reserved - int'(CHARGE_UNLOAD));
        end
        engine_idle_from[run][e] = engine_ending_from[run][e] + range(1, int'(CHARGE_UNLOAD) - 1);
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
      idle_at_grant[run][e] = status[run][e].idle;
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

  function automatic bit pending_osd(int e);
    return control[0][e].osd;
  endfunction


  // engine choice of every scheduler, kept from the ports the testbench drives and sees
  localparam int SCHEDULERS = RUNS + 2;
  localparam int STALL_SCHEDULER = RUNS;
  localparam int HALT_SCHEDULER = RUNS + 1;
  localparam int JOB_STAGES = int'(CFG.job_stages);

  int choice_reserved[SCHEDULERS][E];
  int choice_guaranteed_end[SCHEDULERS][E];
  int choice_placed[SCHEDULERS][E];
  int choice_window[SCHEDULERS][E];
  bit choice_pending[SCHEDULERS][E];
  bit choice_idle_at_grant[SCHEDULERS][E];
  int choice_occupancy[SCHEDULERS][E];
  bit [JOB_STAGES-1:0] choice_drains[SCHEDULERS][E];
  int choice_grants[SCHEDULERS];
  int choice_ties;
  int choice_by_occupancy;
  // grants whose engine is not the lowest eligible index
  int choice_decided[SCHEDULERS];
  int choice_decided_directed;

  function automatic bit choice_eligible(int k, int t, int e, fbp_engine_to_sched_t engine_status);
    return t >= choice_reserved[k][e] - OVERLAP && !choice_pending[k][e] && !engine_status.stored &&
        (engine_status.idle || engine_status.ending);
  endfunction

  // One call a cycle, after the inputs are driven and before the clock edge. A start or revoke
  // on the sideband belongs to the decision of the cycle before.
  task automatic choice_step(int k, string name, int t, bit in_reset, fbp_job_grant_t placement,
                             fbp_job_request_t [P-1:0] jobs_asked,
                             fbp_engine_to_sched_t [E-1:0] engine_status, logic [E-1:0] drained,
                             fbp_sched_to_engine_t [E-1:0] sideband,
                             logic [E-1:0][OCCUPANCY_W-1:0] occupancy_seen);
    int pick;
    int lowest;
    bit tied;
    bit by_occupancy;

    // reset frees every engine
    if (in_reset) begin
      for (int e = 0; e < E; e++) begin
        choice_reserved[k][e] = 0;
        choice_guaranteed_end[k][e] = 0;
        choice_pending[k][e] = 1'b0;
        choice_idle_at_grant[k][e] = 1'b0;
        choice_occupancy[k][e] = 0;
        choice_drains[k][e] = '0;
      end
      return;
    end

    // reservations from the starts and revocations
    for (int e = 0; e < E; e++) begin
      if (sideband[e].start) begin
        int w;
        int g;
        w = choice_window[k][e];
        g = int'(sideband[e].guaranteed);
        choice_reserved[k][e] = choice_placed[k][e] + FIXED + g * slots(w) +
            extra_cycles(w, int'(sideband[e].extra)) + pass_cycles(w, sideband[e].osd);
        choice_guaranteed_end[k][e] = choice_placed[k][e] + int'(CHARGE_LOAD) + g * slots(w) +
            int'(PIPE_DEPTH);
      end
      // a halted patch's job keeps its guaranteed part, and any other revoked job has ended it
      if (sideband[e].revoke) begin
        choice_reserved[k][e] = later(t - 1 + REVOKE,
                                      choice_guaranteed_end[k][e] + int'(CHARGE_UNLOAD));
      end
    end

    for (int e = 0; e < E; e++) begin
      if (int'(occupancy_seen[e]) != choice_occupancy[k][e]) begin
        $fatal(1, "cycle %0d: %s: engine %0d occupancy %0d, the flits placed and drained give %0d",
               t, name, e, occupancy_seen[e], choice_occupancy[k][e]);
      end
    end

    // the eligible engine with the lowest occupancy, then the lowest index
    if (placement.valid) begin
      pick = -1;
      lowest = -1;
      for (int e = 0; e < E; e++) begin
        if (!choice_eligible(k, t, e, engine_status[e])) continue;
        if (lowest < 0) lowest = e;
        if (pick < 0 || choice_occupancy[k][e] < choice_occupancy[k][pick]) pick = e;
      end
      if (pick < 0) begin
        $fatal(1, "cycle %0d: %s: patch %0d placed on engine %0d with no engine eligible", t, name,
               placement.patch, placement.engine);
      end
      if (pick != int'(placement.engine)) begin
        for (int e = 0; e < E; e++) begin
          $display("  engine %0d: eligible %0d, reserved to %0d, pending %0d, idle %0d, ending %0d, stored %0d, occupancy %0d",
                   e, choice_eligible(k, t, e, engine_status[e]), choice_reserved[k][e],
                   choice_pending[k][e], engine_status[e].idle, engine_status[e].ending,
                   engine_status[e].stored, choice_occupancy[k][e]);
        end
        $fatal(1, "cycle %0d: %s: patch %0d placed on engine %0d, the eligible engines give %0d", t,
               name, placement.patch, placement.engine, pick);
      end
      tied = 1'b0;
      by_occupancy = 1'b0;
      for (int e = 0; e < E; e++) begin
        if (!choice_eligible(k, t, e, engine_status[e]) || e == pick) continue;
        if (choice_occupancy[k][e] == choice_occupancy[k][pick]) tied = 1'b1;
        else by_occupancy = 1'b1;
      end
      if (tied) choice_ties++;
      if (by_occupancy) choice_by_occupancy++;
      if (pick != lowest) choice_decided[k]++;
      choice_grants[k]++;
      choice_placed[k][pick] = t;
      choice_window[k][pick] = int'(jobs_asked[int'(placement.patch)].window);
      choice_idle_at_grant[k][pick] = engine_status[pick].idle;
    end

    // pending flags and occupancy counts for the next cycle
    for (int e = 0; e < E; e++) begin
      bit placed_here;
      placed_here = placement.valid && int'(placement.engine) == e;
      if (placed_here) choice_pending[k][e] = 1'b1;
      else if (engine_status[e].stored || (choice_idle_at_grant[k][e] && !engine_status[e].idle))
        choice_pending[k][e] = 1'b0;
      if (placed_here) choice_occupancy[k][e] += job_flits(choice_window[k][e]);
      if (choice_drains[k][e][JOB_STAGES-1]) choice_occupancy[k][e]--;
      choice_drains[k][e] = (choice_drains[k][e] << 1) | JOB_STAGES'(drained[e]);
    end
  endtask

  // directed cases on schedulers of their own: a stalled engine and a halted patch
  localparam int STALL_ENGINE = 2;
  localparam int STALL_RELEASE = 2000;
  localparam int DIRECTED_END = 4000;
  // cycles after the traffic in which the engines take up their last starts
  localparam int TRAFFIC_TAIL = 64;

  fbp_job_request_t [P-1:0] stall_request;
  fbp_job_grant_t stall_grant;
  fbp_engine_to_sched_t [E-1:0] stall_status;
  fbp_sched_to_engine_t [E-1:0] stall_control;
  logic [E-1:0][OCCUPANCY_W-1:0] stall_occupancy;
  logic [P-1:0] stall_due;

  fbp_fair_sched #(
      .CFG(CFG)
  ) stall_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stamp_i      (stamp),
      .request_i    (stall_request),
      .grant_o      (stall_grant),
      .drain_i      ('0),
      .engine_i     (stall_status),
      .engine_o     (stall_control),
      .guaranteed_i (guaranteed),
      .maximum_i    (guaranteed),
      .weight_i     (weight),
      .osd_enable_i ('0),
      .osd_extras_i ('0),
      .commit_i     (commit),
      .window_i     (window_rounds),
      .period_i     (period),
      .flush_i      ('0),
      .halt_i       ('0),
      .round_event_i('0),
      .occupancy_o  (stall_occupancy),
      .due_o        (stall_due)
  );

  iter_t [P-1:0] halt_weight;
  logic [P-1:0] halt;
  fbp_job_request_t [P-1:0] halt_request;
  fbp_job_grant_t halt_grant;
  fbp_engine_to_sched_t [E-1:0] halt_status;
  fbp_sched_to_engine_t [E-1:0] halt_control;
  logic [E-1:0][OCCUPANCY_W-1:0] halt_occupancy;
  logic [P-1:0] halt_due;

  fbp_fair_sched #(
      .CFG(CFG)
  ) halt_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stamp_i      (stamp),
      .request_i    (halt_request),
      .grant_o      (halt_grant),
      .drain_i      ('0),
      .engine_i     (halt_status),
      .engine_o     (halt_control),
      .guaranteed_i (guaranteed),
      .maximum_i    (maximum),
      .weight_i     (halt_weight),
      .osd_enable_i ('0),
      .osd_extras_i ('0),
      .commit_i     (commit),
      .window_i     (window_rounds),
      .period_i     (period),
      .flush_i      ('0),
      .halt_i       (halt),
      .round_event_i('0),
      .occupancy_o  (halt_occupancy),
      .due_o        (halt_due)
  );

  // one job per patch, the last stamp in cycles from the start
  int stall_stamp[P];
  int halt_stamp[P];
  bit stall_placed[P];
  bit halt_placed[P];
  int stall_engine_of[P];
  int stall_placed_at[P];
  bit stall_pending[E];
  int halt_engine_of[P];
  int halt_placed_at[P];
  int halt_busy_until[E];
  int halt_busy_from[E];
  fbp_job_grant_t stall_grant_seen;
  fbp_job_grant_t halt_grant_seen;
  int halt_delay;
  bit halt_after_placement;
  int halt_at;
  int halt_revoked_at;
  int halt_freed_at;
  int halt_due_at;

  task automatic directed_setup();
    for (int p = 0; p < P; p++) begin
      stall_stamp[p] = (p <= E) ? 20 * p : NEVER;
      // patch 0 holds extras on engine 0, the next three fill the other engines, the last waits
      halt_stamp[p] = (p <= E) ? ((p == 0) ? 0 : 100 * (p + 1)) : NEVER;
      halt_weight[p] = iter_t'((p == 0) ? 30 : 0);
      stall_placed[p] = 1'b0;
      halt_placed[p] = 1'b0;
      stall_engine_of[p] = -1;
      halt_engine_of[p] = -1;
    end
    for (int e = 0; e < E; e++) begin
      stall_pending[e] = 1'b0;
      halt_busy_from[e] = NEVER;
      halt_busy_until[e] = 0;
    end
    halt = '0;
    halt_at = NEVER;
    halt_revoked_at = NEVER;
    halt_freed_at = NEVER;
    halt_due_at = NEVER;
  endtask

  task automatic directed_drive();
    for (int p = 0; p < P; p++) begin
      stall_request[p] = '0;
      halt_request[p]  = '0;
      if (stall_stamp[p] != NEVER) begin
        stall_request[p].deadline = stamp_t'(stamp_of(stall_stamp[p] + int'(DEADLINE_CYCLES)));
        stall_request[p].window = window_t'(8);
        stall_request[p].flits = JOB_LEN_W'(job_flits(8));
        stall_request[p].valid = cycle >= stall_stamp[p] + 30 && !stall_placed[p];
      end
      if (halt_stamp[p] != NEVER) begin
        halt_request[p].deadline = stamp_t'(stamp_of(halt_stamp[p] + int'(DEADLINE_CYCLES)));
        halt_request[p].window = window_t'(8);
        halt_request[p].flits = JOB_LEN_W'(job_flits(8));
        halt_request[p].valid = cycle >= halt_stamp[p] + 30 && !halt_placed[p] && !halt[p];
      end
    end
    // the stalled engines never start their jobs, but one starts after the release
    for (int e = 0; e < E; e++) begin
      stall_status[e] = '0;
      stall_status[e].idle = !(e == STALL_ENGINE && cycle >= STALL_RELEASE &&
                               cycle < STALL_RELEASE + 20);
      halt_status[e] = '0;
      halt_status[e].idle = !(cycle >= halt_busy_from[e] && cycle < halt_busy_until[e]);
    end
  endtask

  task automatic directed_check();
    // an engine whose placed job has not started takes no other job
    if (stall_grant.valid) begin
      int p;
      int e;
      p = int'(stall_grant.patch);
      e = int'(stall_grant.engine);
      if (stall_pending[e]) begin
        $fatal(1, "cycle %0d: patch %0d placed on engine %0d, whose last job has not started",
               cycle, p, e);
      end
      if (stall_placed[p] || stall_stamp[p] == NEVER)
        $fatal(1, "cycle %0d: patch %0d placed without a request", cycle, p);
      stall_engine_of[p] = e;
      stall_placed_at[p] = cycle;
    end
    for (int e = 0; e < E; e++) begin
      if (stall_control[e].revoke) $fatal(1, "cycle %0d: revocation without extras", cycle);
    end

    // a halted patch's job gives up its extras, down to the guaranteed part
    if (halt_grant.valid) begin
      int p;
      int e;
      p = int'(halt_grant.patch);
      e = int'(halt_grant.engine);
      if (halt_placed[p] || halt_stamp[p] == NEVER || halt[p])
        $fatal(1, "cycle %0d: halt case placed patch %0d without a request", cycle, p);
      halt_engine_of[p] = e;
      halt_placed_at[p] = cycle;
    end
    if (halt_placed[0] && cycle == halt_placed_at[0] + 1 &&
        halt_control[halt_engine_of[0]].extra == '0) begin
      $fatal(1, "patch 0 got no extras, so the halt case cannot run");
    end
    for (int e = 0; e < E; e++) begin
      if (halt_control[e].revoke) begin
        int placed;
        if (cycle <= halt_at || e != halt_engine_of[0] || halt_revoked_at != NEVER) begin
          $fatal(1, "cycle %0d: revocation of engine %0d, halt at %0d", cycle, e, halt_at);
        end
        // the revoke pulse follows the halt by 2 to 10 cycles, ahead of any placement
        if (cycle < halt_at + 2 || cycle > halt_at + 10)
          $fatal(1, "revocation %0d cycles after the halt", cycle - halt_at);
        halt_revoked_at = cycle - 1;
        placed = halt_placed_at[0];
        halt_freed_at = later(halt_revoked_at + REVOKE,
                              placed + int'(CHARGE_LOAD) + int'(guaranteed) * slots(8) +
                              int'(PIPE_DEPTH) + int'(CHARGE_UNLOAD));
      end
    end
    if (halt_due[0] && halt_due_at == NEVER && halt_placed[0]) halt_due_at = cycle;
    stall_grant_seen = stall_grant;
    halt_grant_seen  = halt_grant;
  endtask

  task automatic directed_update();
    for (int e = 0; e < E; e++) begin
      if (!stall_status[e].idle) stall_pending[e] = 1'b0;
    end
    if (stall_grant_seen.valid) begin
      stall_placed[int'(stall_grant_seen.patch)] = 1'b1;
      stall_pending[int'(stall_grant_seen.engine)] = 1'b1;
    end
    if (halt_grant_seen.valid) begin
      int e;
      e = int'(halt_grant_seen.engine);
      halt_placed[int'(halt_grant_seen.patch)] = 1'b1;
      halt_busy_from[e] = cycle + 5;
      halt_busy_until[e] = cycle + 100;
    end
    // on even seeds the halt follows the last placement, so its revocation waits for the settling
    if (halt_placed[0] && halt_at == NEVER &&
        (halt_after_placement ? halt_grant_seen.valid && int'(halt_grant_seen.patch) == E - 1 :
                                cycle == halt_placed_at[0] + halt_delay)) begin
      halt[0] = 1'b1;
      halt_at = cycle + 1;
    end
  endtask

  task automatic directed_finish();
    int last;
    int free;
    last = E;
    if (stall_engine_of[last] != STALL_ENGINE || stall_placed_at[last] < STALL_RELEASE) begin
      $fatal(1, "stalled case: patch %0d placed on engine %0d at %0d, expected engine %0d after %0d",
             last, stall_engine_of[last], stall_placed_at[last], STALL_ENGINE, STALL_RELEASE);
    end
    for (int p = 0; p < last; p++) begin
      if (!stall_placed[p]) $fatal(1, "stalled case: patch %0d never placed", p);
    end
    if (halt_revoked_at == NEVER) $fatal(1, "halt case: no revocation after the halt at %0d", halt_at);
    // the engine opens LOAD_OVERLAP cycles before its cut reservation ends
    free = later(halt_freed_at - OVERLAP, halt_stamp[last] + FORM + 7);
    if (halt_engine_of[last] != halt_engine_of[0] || halt_placed_at[last] < free ||
        halt_placed_at[last] > free + 12) begin
      $fatal(1, "halt case: patch %0d placed on engine %0d at %0d, expected engine %0d from %0d",
             last, halt_engine_of[last], halt_placed_at[last], halt_engine_of[0], free);
    end
    if (halt_due_at < halt_freed_at + int'(WIND_DOWN) ||
        halt_due_at > halt_freed_at + int'(WIND_DOWN) + 2) begin
      $fatal(1, "halt case: job end of patch 0 passed at %0d, expected %0d", halt_due_at,
             halt_freed_at + int'(WIND_DOWN));
    end
    $display("stalled engine: patch %0d placed at %0d; halt at %0d, revoked at %0d, engine free at %0d",
             last, stall_placed_at[last], halt_at, halt_revoked_at, halt_freed_at);
    if (halt_after_placement && halt_revoked_at + 1 - halt_at != 9)
      $fatal(1, "halt case: revoke %0d cycles after a halt behind a placement, expected 9",
             halt_revoked_at + 1 - halt_at);
  endtask


  // directed phases on both runs after the traffic: a long idle time and a reset under traffic
  localparam int IDLE_CYCLES = 40_000;
  localparam int FIRST_PLACEMENT = 12;
  localparam int RESET_CYCLES = 3;
  localparam int PLACEMENT_GAP = 12;

  fbp_job_request_t [P-1:0] phase_request;
  logic [E-1:0] phase_idle;
  logic [E-1:0] phase_stored;
  logic [E-1:0] phase_take;
  logic [E-1:0] phase_decoding;
  int phase_last_grant;
  int phase_store_from[E];
  int phase_store_until[E];
  int phase_starts[E];
  int phase_extra;
  bit phase_osd;

  function automatic fbp_job_request_t phase_job(int entry_cycle);
    fbp_job_request_t job;
    job = '0;
    job.deadline = stamp_t'(stamp_of(entry_cycle - FORM + int'(DEADLINE_CYCLES)));
    job.window = window_t'(8);
    job.flits = JOB_LEN_W'(job_flits(8));
    job.final_job = 1'b1;
    job.valid = 1'b1;
    return job;
  endfunction

  // tags alternate from 1 after reset, and a revoke names the latest start
  task automatic check_tags();
    for (int e = 0; e < E; e++) begin
      if (control[0][e].start && control[0][e].tag != !phase_starts[e][0])
        $fatal(1, "cycle %0d: start %0d of engine %0d with tag %0d", cycle, phase_starts[e] + 1, e,
               control[0][e].tag);
      if (control[0][e].revoke && control[0][e].tag != phase_starts[e][0])
        $fatal(1, "cycle %0d: revoke of engine %0d with tag %0d after %0d starts", cycle, e,
               control[0][e].tag, phase_starts[e]);
    end
  endtask

  // drive, then sample the ports half a cycle later
  task automatic phase_drive();
    stamp = stamp_t'(stamp_of(cycle));
    flush = '0;
    for (int run = 0; run < RUNS; run++) begin
      request[run] = phase_request;
      for (int e = 0; e < E; e++) begin
        status[run][e] = '0;
        status[run][e].idle = phase_idle[e];
        status[run][e].stored = phase_stored[e] ||
            (cycle >= phase_store_from[e] && cycle < phase_store_until[e]);
        // a busy engine of these phases is unloading or holding its last result
        status[run][e].ending = !phase_idle[e] && !phase_decoding[e];
        drain[run][e] = drains_owed[run][e] != 0;
      end
    end
    #0.5;
    // the patch and engine of a grant mean nothing while it is not valid
    if (grant[0].valid != grant[1].valid || (grant[0].valid && grant[0] != grant[1]) ||
        control[0] != control[1] || due[0] != due[1])
      $fatal(1, "cycle %0d: the runs differ in a directed phase: grant %h and %h, sideband %h and %h, due %h and %h",
             cycle, grant[0], grant[1], control[0], control[1], due[0], due[1]);
    check_tags();
  endtask

  // an engine that takes its starts reports the job stored for two cycles, one cycle after the start
  task automatic phase_clock();
    for (int run = 0; run < RUNS; run++) begin
      choice_step(run, $sformatf("run %0d", run), cycle, !rst_n, grant[run], request[run],
                  status[run], drain[run], control[run], occupancy[run]);
    end
    for (int e = 0; e < E; e++) begin
      if (control[0][e].start) begin
        phase_starts[e]++;
        if (phase_take[e]) begin
          phase_store_from[e]  = cycle + 1;
          phase_store_until[e] = cycle + 3;
        end
      end
    end
    if (!rst_n) phase_last_grant = -1000;
    @(posedge clk);
    #0.1;
    for (int run = 0; run < RUNS; run++) begin
      for (int e = 0; e < E; e++) if (drain[run][e]) drains_owed[run][e]--;
    end
    for (int p = 0; p < P; p++) if (grant_seen[0].valid && int'(grant_seen[0].patch) == p)
      phase_request[p].valid = 1'b0;
    cycle++;
  endtask

  // reset both runs, with the engines' tags and stored flags cleared
  task automatic phase_reset();
    rst_n = 1'b0;
    round_event = '0;
    phase_request = '0;
    phase_halt = '0;
    phase_stored = '0;
    for (int e = 0; e < E; e++) begin
      phase_store_from[e] = 0;
      phase_store_until[e] = 0;
    end
    repeat (RESET_CYCLES) begin
      phase_drive();
      phase_clock();
    end
    for (int e = 0; e < E; e++) phase_starts[e] = 0;
    rst_n = 1'b1;
  endtask

  // patch 0 alone at W 2, C 1 and G 4, with the given weight and no pass
  task automatic single_patch_phase(iter_t weight_0);
    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = (p == 0) ? weight_0 : '0;
      commit[p] = window_t'(1);
      window_rounds[p] = window_t'(2);
      period[p] = '0;
    end
    osd_enable = '0;
    osd_extras = '0;
    phase_idle = '0;
    phase_take = '1;
  endtask

  // one cycle in which the ports must stay quiet
  task automatic phase_quiet(string phase);
    phase_drive();
    if (grant[0].valid) $fatal(1, "cycle %0d: %s: grant without a request", cycle, phase);
    for (int e = 0; e < E; e++) begin
      if (control[0][e].start || control[0][e].revoke)
        $fatal(1, "cycle %0d: %s: sideband start or revoke", cycle, phase);
    end
    grant_seen = grant;
    phase_clock();
  endtask

  // runs until the next grant, which must come by the cycle given
  task automatic phase_wait_grant(string phase, int by, output int patch, output int engine);
    patch = -1;
    while (patch < 0) begin
      phase_drive();
      if (grant[0].valid) begin
        patch  = int'(grant[0].patch);
        engine = int'(grant[0].engine);
        if (!phase_request[patch].valid)
          $fatal(1, "cycle %0d: %s: grant to patch %0d without a request", cycle, phase, patch);
        if (cycle - phase_last_grant < READER_CYCLES)
          $fatal(1, "cycle %0d: %s: grant %0d cycles after the last", cycle, phase,
                 cycle - phase_last_grant);
        phase_last_grant = cycle;
        if (trace) begin
          $display("cycle %0d %s: grant patch %0d engine %0d", cycle, phase, patch, engine);
        end
      end else if (cycle >= by) begin
        $fatal(1, "cycle %0d: %s: no placement", cycle, phase);
      end
      grant_seen = grant;
      phase_clock();
    end
    phase_drive();
    if (!control[0][engine].start) $fatal(1, "cycle %0d: %s: no sideband start", cycle, phase);
    phase_extra = int'(control[0][engine].extra);
    phase_osd = control[0][engine].osd;
    grant_seen = grant;
    phase_clock();
  endtask

  task automatic idle_phase();
    int entry_cycle;
    int patch;
    int engine;
    phase_request = '0;
    phase_idle = '1;
    repeat (IDLE_CYCLES) phase_quiet("idle");

    // every reservation ended long ago, so the first free engine takes the job
    entry_cycle = cycle;
    phase_request[0] = phase_job(entry_cycle);
    phase_wait_grant("after idle", entry_cycle + FIRST_PLACEMENT, patch, engine);
    if (patch != 0) $fatal(1, "after idle: patch %0d placed, expected patch 0", patch);
    $display("after %0d idle cycles: patch 0 entered at %0d, placed on engine %0d by %0d",
             IDLE_CYCLES, entry_cycle, engine, cycle);
  endtask

  task automatic reset_phase();
    int entry_cycle;
    int patch;
    int engine;
    bit [E-1:0] engine_used;

    // every patch asks, the engines keep their jobs pending, and the reset falls after two grants
    entry_cycle = cycle;
    for (int p = 0; p < P; p++) phase_request[p] = phase_job(entry_cycle + p);
    phase_idle = '1;
    for (int k = 0; k < 2; k++) begin
      phase_wait_grant("before reset", entry_cycle + FIRST_PLACEMENT + 40, patch, engine);
    end
    rst_n = 1'b0;
    for (int k = 0; k < RESET_CYCLES; k++) begin
      phase_drive();
      if (grant[0].valid || control[0] != '0 || occupancy[0] != '0)
        $fatal(1, "cycle %0d: grant, sideband or occupancy not cleared in reset", cycle);
      // no patch owns a job after the reset, so every job end reads as passed
      if (due[0] != '1) $fatal(1, "cycle %0d: job end of a patch not passed in reset", cycle);
      grant_seen = grant;
      phase_clock();
    end
    rst_n = 1'b1;
    for (int e = 0; e < E; e++) phase_starts[e] = 0;

    // after the reset every engine is free and the jobs go out in deadline order
    entry_cycle = cycle;
    for (int p = 0; p < P; p++) phase_request[p] = phase_job(entry_cycle + p);
    engine_used = '0;
    for (int k = 0; k < E; k++) begin
      phase_wait_grant("after reset", entry_cycle + FIRST_PLACEMENT + k * PLACEMENT_GAP,
                       patch, engine);
      if (patch != k) $fatal(1, "after reset: patch %0d placed, expected patch %0d", patch, k);
      if (engine_used[engine]) $fatal(1, "after reset: engine %0d placed twice", engine);
      engine_used[engine] = 1'b1;
    end
    repeat (40) phase_quiet("engines pending");
    $display("reset under traffic: %0d jobs placed on free engines by %0d", E, cycle);
  endtask

  // the engines stay pending for longer than half the stamp range, then engine 0 starts its job
  task automatic long_wait_phase();
    int released_at;
    int patch;
    int engine;

    // the checker's wait bound assumes engines that start their jobs, so it is off while they hold
    $assertoff(0, g_run[0].dut.u_sched_check.g_wait, g_run[0].dut.u_sched_check.g_wait_sim,
               g_run[1].dut.u_sched_check.g_wait, g_run[1].dut.u_sched_check.g_wait_sim);
    repeat (IDLE_CYCLES) phase_quiet("long wait");
    released_at = cycle;
    phase_idle[0] = 1'b0;
    phase_wait_grant("long wait", released_at + FIRST_PLACEMENT, patch, engine);
    phase_idle[0] = 1'b1;
    $asserton(0, g_run[0].dut.u_sched_check.g_wait, g_run[0].dut.u_sched_check.g_wait_sim,
              g_run[1].dut.u_sched_check.g_wait, g_run[1].dut.u_sched_check.g_wait_sim);
    if (patch != E || engine != 0) begin
      $fatal(1, "long wait: patch %0d placed on engine %0d, expected patch %0d on engine 0", patch,
             engine, E);
    end
    $display("long wait: engine 0 released at %0d, patch %0d placed at %0d", released_at, patch,
             cycle - 2);
  endtask

  // jobs that have waited past half the stamp range still go ahead of a fresh job
  task automatic overdue_order_phase();
    int patch;
    int engine;
    int fresh;

    $assertoff(0, g_run[0].dut.u_sched_check.g_wait, g_run[0].dut.u_sched_check.g_wait_sim,
               g_run[1].dut.u_sched_check.g_wait, g_run[1].dut.u_sched_check.g_wait_sim);
    fresh = P - 1;
    phase_request[fresh].valid = 1'b0;
    repeat (2) phase_quiet("overdue order");
    phase_request[fresh] = phase_job(cycle);
    repeat (20) phase_quiet("overdue order");
    phase_idle[1] = 1'b0;
    phase_wait_grant("overdue order", cycle + FIRST_PLACEMENT, patch, engine);
    phase_idle[1] = 1'b1;
    $asserton(0, g_run[0].dut.u_sched_check.g_wait, g_run[0].dut.u_sched_check.g_wait_sim,
              g_run[1].dut.u_sched_check.g_wait, g_run[1].dut.u_sched_check.g_wait_sim);
    if (patch != E + 1 || engine != 1) begin
      $fatal(1, "overdue order: patch %0d placed on engine %0d, expected patch %0d on engine 1",
             patch, engine, E + 1);
    end
    $display("overdue order: patch %0d, waiting since %0d, placed ahead of a fresh job at %0d",
             patch, cycle - IDLE_CYCLES, cycle - 2);
  endtask

  // a job stays stored behind a held result: its engine takes no other job until it decodes
  localparam int STORED_HOLD = 3000;

  task automatic stored_phase();
    int patch;
    int engine;
    int engine_a;
    int placed_a;
    int placed_b;
    int extra_a;
    int opens_at;
    int halted_at;
    int revoked_at;
    int released_at;
    bit [E-1:0] engine_used;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    weight = '0;
    weight[0] = iter_t'(10);
    weight[E] = iter_t'(10);
    period = '0;
    phase_idle = '1;
    phase_take = '0;

    // three engines keep their jobs pending for good
    engine_used = '0;
    for (int p = 1; p < E; p++) phase_request[p] = phase_job(cycle + p);
    for (int k = 1; k < E; k++) begin
      phase_wait_grant("stored", cycle + FIRST_PLACEMENT + PLACEMENT_GAP, patch, engine);
      engine_used[engine] = 1'b1;
    end

    // job A decodes on the last engine
    phase_request[0] = phase_job(cycle);
    phase_request[0].window = window_t'(2);
    phase_request[0].flits = JOB_LEN_W'(job_flits(2));
    phase_wait_grant("stored", cycle + FIRST_PLACEMENT, patch, engine_a);
    placed_a = cycle - 2;
    extra_a = phase_extra;
    if (patch != 0 || engine_used[engine_a] || extra_a == 0)
      $fatal(1, "stored: patch %0d on engine %0d with %0d extras", patch, engine_a, extra_a);
    phase_idle[engine_a] = 1'b0;
    phase_stored[engine_a] = 1'b1;
    repeat (20) phase_quiet("stored");
    phase_stored[engine_a] = 1'b0;

    // job B follows when A's reservation ends, and stays stored behind A's held result
    phase_request[E] = phase_job(cycle);
    phase_request[E].window = window_t'(2);
    phase_request[E].flits = JOB_LEN_W'(job_flits(2));
    opens_at = placed_a + charge(2, extra_a) - OVERLAP;
    phase_wait_grant("stored", opens_at + FIRST_PLACEMENT, patch, engine);
    placed_b = cycle - 2;
    if (patch != E || engine != engine_a || placed_b < opens_at ||
        phase_extra == 0) begin
      $fatal(1, "stored: patch %0d on engine %0d at %0d with %0d extras", patch, engine, placed_b,
             phase_extra);
    end
    phase_stored[engine_a] = 1'b1;

    // job C waits, and B's patch halts, which revokes B and not A
    phase_request[E+1] = phase_job(cycle);
    phase_request[E+1].window = window_t'(2);
    phase_request[E+1].flits = JOB_LEN_W'(job_flits(2));
    halted_at = placed_b + 50;
    revoked_at = -1;
    while (cycle < placed_b + STORED_HOLD) begin
      if (cycle == halted_at) phase_halt[E] = 1'b1;
      phase_drive();
      if (grant[0].valid) $fatal(1, "cycle %0d: stored: placement while the engine holds a job",
                                 cycle);
      for (int e = 0; e < E; e++) begin
        if (control[0][e].start) $fatal(1, "cycle %0d: stored: start of engine %0d", cycle, e);
        if (control[0][e].revoke) begin
          if (e != engine_a || revoked_at >= 0 || control[0][e].tag != 1'b0)
            $fatal(1, "cycle %0d: stored: revoke of engine %0d with tag %0d", cycle, e,
                   control[0][e].tag);
          revoked_at = cycle;
        end
      end
      grant_seen = grant;
      phase_clock();
    end
    if (revoked_at < halted_at + 2 || revoked_at > halted_at + 10)
      $fatal(1, "stored: halt at %0d, revoke at %0d", halted_at, revoked_at);

    // C goes to the engine once B begins decoding
    released_at = cycle;
    phase_stored[engine_a] = 1'b0;
    phase_wait_grant("stored", released_at + 2, patch, engine);
    if (patch != E + 1 || engine != engine_a)
      $fatal(1, "stored: patch %0d placed on engine %0d after the release", patch, engine);
    phase_halt = '0;
    $display("stored job: engine %0d held from %0d to %0d, next job placed at %0d, revoke %0d after the halt",
             engine_a, placed_b, released_at, cycle - 2, revoked_at - halted_at);
  endtask

  // patch 0 predicts its next job at its job end, and the other engines take jobs that end after it
  task automatic predicting_patch(string phase, output int placed_at, output int prediction_at);
    int patch;
    int engine;

    phase_request[0] = phase_job(cycle);
    phase_request[0].window = window_t'(2);
    phase_request[0].flits = JOB_LEN_W'(job_flits(2));
    phase_request[0].final_job = 1'b0;
    phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
    placed_at = cycle - 2;
    if (patch != 0 || engine != 0) $fatal(1, "%s: patch %0d on engine %0d", phase, patch, engine);
    prediction_at = placed_at + charge(2, 0) + int'(WIND_DOWN);
    for (int p = 1; p < E; p++) phase_request[p] = phase_job(cycle + p);
    for (int k = 1; k < E; k++) begin
      phase_wait_grant(phase, cycle + FIRST_PLACEMENT + PLACEMENT_GAP, patch, engine);
      if (cycle - 2 + charge(8, 0) <= prediction_at)
        $fatal(1, "%s: engine %0d covers the prediction", phase, engine);
    end
  endtask

  // a halted patch's prediction stops limiting extras 8 cycles after the halt
  task automatic halt_prediction_phase(int halt_offset, inout int limited, inout int free);
    int placed_0;
    int prediction_at;
    int request_at;
    int halted_at;
    int placed_at;
    int patch;
    int engine;
    int lag;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p == E) ? 10 : 0);
      commit[p] = window_t'(1);
      period[p] = '0;
    end
    period[0] = 16'd1;
    phase_idle = '0;
    phase_take = '1;

    predicting_patch("halt prediction", placed_0, prediction_at);

    request_at = placed_0 + charge(2, 0) + 8;
    halted_at = request_at + halt_offset;
    phase_request[E] = phase_job(request_at);
    phase_request[E].window = window_t'(2);
    phase_request[E].flits = JOB_LEN_W'(job_flits(2));
    phase_request[E].valid = 1'b0;
    placed_at = -1;
    while (placed_at < 0 || cycle <= placed_at + 1) begin
      if (cycle == request_at) phase_request[E].valid = 1'b1;
      if (cycle == halted_at) phase_halt[0] = 1'b1;
      phase_drive();
      if (grant[0].valid) begin
        placed_at = cycle;
        engine = int'(grant[0].engine);
        if (int'(grant[0].patch) != E) $fatal(1, "halt prediction: patch %0d placed", grant[0].patch);
      end
      if (placed_at >= 0 && cycle == placed_at + 1) phase_extra = int'(control[0][engine].extra);
      if (placed_at < 0 && cycle > request_at + FIRST_PLACEMENT + 10)
        $fatal(1, "cycle %0d: halt prediction: no placement", cycle);
      grant_seen = grant;
      phase_clock();
    end

    // the prediction leaves no room for extras before it, and rule 2 gives room for the weight
    lag = placed_at - halted_at;
    if (placed_at >= prediction_at) $fatal(1, "halt prediction: placed after the prediction");
    if (lag >= 8 && phase_extra != 10 || lag < 8 && phase_extra != 0) begin
      $fatal(1, "halt prediction: halt at %0d, placed at %0d with %0d extras", halted_at, placed_at,
             phase_extra);
    end
    if (lag >= 8) free++;
    else limited++;
    phase_halt = '0;
    if (trace) $display("halt at %0d, placed at %0d with %0d extras", halted_at, placed_at, phase_extra);
  endtask

  // a job placed while a prediction passes, from a few cycles before it to the end of the stages
  task automatic passing_prediction_phase(int offset);
    int placed_at;
    int prediction_at;
    int patch;
    int engine;
    int deadline;
    int spare;
    int expected;

    rst_n = 1'b0;
    phase_request = '0;
    phase_idle = '0;
    phase_take = '1;
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p == E) ? 10 : 0);
      commit[p] = window_t'(1);
      period[p] = '0;
    end
    period[0] = 16'd1;
    repeat (RESET_CYCLES) begin
      phase_drive();
      phase_clock();
    end
    rst_n = 1'b1;
    for (int e = 0; e < E; e++) phase_starts[e] = 0;

    predicting_patch("prediction", placed_at, prediction_at);

    phase_request[E] = phase_job(prediction_at - 7 + offset);
    phase_request[E].window = window_t'(2);
    phase_request[E].flits = JOB_LEN_W'(job_flits(2));
    phase_request[E].valid = 1'b0;
    while (cycle < prediction_at - 7 + offset) phase_quiet("prediction");
    phase_request[E].valid = 1'b1;
    phase_wait_grant("prediction", cycle + FIRST_PLACEMENT, patch, engine);
    placed_at = cycle - 2;

    // Rule 4 limits the extras to the prediction while it lies after the placement cycle. From
    // that cycle on patch 0's job is late, and its engine is the only one that has ended.
    deadline = prediction_at - 7 + offset - FORM + int'(DEADLINE_CYCLES);
    spare = deadline - placed_at - charge(2, 0) - int'(WIND_DOWN) - MARGIN;
    expected = extras_within(later(spare, 0), 2);
    if (expected > 10) expected = 10;
    if (placed_at < prediction_at) begin
      while (expected > 0 && placed_at + charge(2, expected) + MARGIN > prediction_at) expected--;
    end else begin
      expected = 0;
    end
    if (patch != E || phase_extra != expected) begin
      $fatal(1, "prediction at %0d: patch %0d placed at %0d with %0d extras, expected %0d",
             prediction_at, patch, placed_at, phase_extra, expected);
    end
    if (trace) begin
      $display("prediction at %0d: placed at %0d with %0d extras", prediction_at, placed_at,
               phase_extra);
    end
  endtask

  // Patch 0's job stays late for longer than half the stamp range. Three patches then take long
  // reservations, one at a time, and patch E on the last engine must still get no extras.
  localparam int PINNED_WAIT = 40_000;

  task automatic pinned_wrap_phase();
    int placed_at;
    int prediction_at;
    int patch;
    int engine;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p == E) ? 10 : (p > E) ? 32 : 0);
      commit[p] = window_t'(1);
      period[p] = '0;
    end
    period[0] = 16'd1;
    phase_idle = '0;
    phase_take = '1;

    predicting_patch("pinned prediction", placed_at, prediction_at);
    while (cycle < prediction_at + PINNED_WAIT) phase_quiet("pinned prediction");

    for (int p = E + 1; p < P; p++) begin
      phase_request[p] = phase_job(cycle);
      phase_wait_grant("pinned prediction", cycle + FIRST_PLACEMENT, patch, engine);
      if (patch != p || phase_extra == 0)
        $fatal(1, "pinned prediction: filler patch %0d placed with %0d extras", patch, phase_extra);
      repeat (20) phase_quiet("pinned prediction");
    end
    phase_request[E] = phase_job(cycle);
    phase_request[E].window = window_t'(2);
    phase_request[E].flits = JOB_LEN_W'(job_flits(2));
    phase_request[E].final_job = 1'b0;
    phase_wait_grant("pinned prediction", cycle + FIRST_PLACEMENT, patch, engine);
    if (patch != E || phase_extra != 0) begin
      $fatal(1, "pinned prediction: patch %0d placed %0d cycles after patch 0's prediction with %0d extras, expected none",
             patch, cycle - 2 - prediction_at, phase_extra);
    end
    $display("pinned prediction: patch %0d placed %0d cycles after a late job's prediction without extras",
             patch, cycle - 2 - prediction_at);
  endtask

  // one cycle of a directed phase with a start or end round of a patch, stamped at a cycle
  task automatic round_cycle(string phase, bit start, int patch, int stamp_cycle);
    round_event = '0;
    round_event.start = start;
    round_event.last_round = !start;
    round_event.patch = patch_t'(patch);
    round_event.stamp = stamp_t'(stamp_of(stamp_cycle));
    free_cycle(phase);
    round_event = '0;
  endtask

  // the most extras that rules 1, 2 and 4 give a job of W = 2 placed alone, with credit 30
  function automatic int expected_alone(int placed_at, int deadline, int limit);
    int spare;
    int count;
    spare = deadline - placed_at - charge(2, 0) - int'(WIND_DOWN) - MARGIN;
    count = extras_within(later(spare, 0), 2);
    if (count > 30) count = 30;
    if (count > int'(maximum) - int'(guaranteed)) count = int'(maximum) - int'(guaranteed);
    while (limit != NEVER && count > 0 && placed_at + charge(2, count) + MARGIN > limit) count--;
    return count;
  endfunction

  // Patches 0 to E - 2 hold long reservations with extras, placed one at a time from fill_at.
  task automatic fill_engines(string phase, int fill_at, int must_end_after);
    int patch;
    int engine;
    while (cycle < fill_at) phase_quiet(phase);
    for (int p = 0; p < E - 1; p++) begin
      phase_request[p] = phase_job(cycle);
      phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
      if (patch != p || cycle - 2 + charge(8, phase_extra) <= must_end_after)
        $fatal(1, "%s: filler patch %0d on engine %0d with %0d extras ends by %0d", phase, patch,
               engine, phase_extra, must_end_after);
      repeat (20) phase_quiet(phase);
    end
  endtask

  // Patch E + 1's start round predicts its first job (W - 1) P_PERIOD + FORM after its stamp, and
  // patch E, placed alone on the last free engine FIRST_LEAD cycles before that, gets extras only
  // up to it. No prediction is made with P_PERIOD zero or a span of SPAN_LIMIT or more.
  localparam int FIRST_LEAD = 400;

  task automatic first_job_phase(int rounds, int period_value, bit expect_limit,
                                 inout int limited);
    string phase;
    int starter;
    int span;
    int predicted_at;
    int start_at;
    int entry_cycle;
    int placed_at;
    int patch;
    int engine;
    int expected;

    phase = $sformatf("first job, W %0d, P_PERIOD %0d", rounds, period_value);
    starter = E + 1;
    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p < E - 1) ? 32 : (p == E) ? 30 : 0);
      commit[p] = window_t'(1);
      window_rounds[p] = window_t'(2);
      period[p] = '0;
    end
    period[starter] = 16'(period_value);
    window_rounds[starter] = window_t'(rounds);
    phase_idle = '0;
    phase_take = '1;

    // the start round leaves the ingress five cycles after its stamp, before the engines fill
    span = (rounds - 1) * period_value;
    start_at = cycle + 20;
    predicted_at = later(start_at + span + FORM, start_at + 1800);
    start_at = predicted_at - span - FORM;
    while (cycle < start_at + 5) phase_quiet(phase);
    round_cycle(phase, 1'b1, starter, start_at);
    fill_engines(phase, predicted_at - 1600, predicted_at);

    entry_cycle = predicted_at - FIRST_LEAD - 7;
    while (cycle < entry_cycle) phase_quiet(phase);
    phase_request[E] = phase_job(cycle);
    phase_request[E].window = window_t'(2);
    phase_request[E].flits = JOB_LEN_W'(job_flits(2));
    phase_request[E].final_job = 1'b0;
    phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
    placed_at = cycle - 2;
    expected = expected_alone(placed_at, entry_cycle - FORM + int'(DEADLINE_CYCLES),
                              expect_limit ? predicted_at : NEVER);
    if (patch != E || phase_extra != expected) begin
      $fatal(1, "%s: patch %0d placed at %0d with %0d extras, the first job at %0d gives %0d", phase,
             patch, placed_at, phase_extra, predicted_at, expected);
    end
    if (expect_limit && expected < expected_alone(placed_at, entry_cycle - FORM +
                                                  int'(DEADLINE_CYCLES), NEVER))
      limited++;
    if (trace) $display("%s: placed %0d cycles before the first job with %0d extras", phase,
                        predicted_at - placed_at, phase_extra);
  endtask

  // Patch E + 1 ends an experiment and starts the next before its final job is placed. Patch E,
  // placed first, must find the final job's prediction passed and get no extras, and patch E + 2,
  // placed after the final job, gets extras up to the new first job.
  task automatic start_while_ending_phase(int period_value, output int first_extra);
    string phase;
    int starter;
    int c0;
    int predicted_at;
    int final_placed;
    int placed_at;
    int entry_cycle;
    int patch;
    int engine;
    int expected;

    phase = $sformatf("start while ending, P_PERIOD %0d", period_value);
    starter = E + 1;
    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p < E - 1 || p == E || p == E + 2) ? ((p < E - 1) ? 32 : 30) : 0);
      commit[p] = window_t'(1);
      window_rounds[p] = window_t'(2);
      period[p] = '0;
    end
    period[starter] = 16'(period_value);
    phase_idle = '0;
    phase_take = '1;
    fill_engines(phase, cycle + 20, cycle + 1200);

    // the end round, then the start round one round period after it in stamps
    c0 = cycle + 20;
    while (cycle < c0) phase_quiet(phase);
    round_cycle(phase, 1'b0, starter, c0 - 200);
    repeat (19) phase_quiet(phase);
    round_cycle(phase, 1'b1, starter, c0 + 15);

    // patch E: the final job's prediction at c0 + 72 has passed and needs the last engine
    while (cycle < c0 + 100) phase_quiet(phase);
    phase_request[E] = phase_job(cycle);
    phase_request[E].window = window_t'(2);
    phase_request[E].flits = JOB_LEN_W'(job_flits(2));
    phase_request[E].final_job = 1'b0;
    phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
    if (patch != E || phase_extra != 0)
      $fatal(1, "%s: patch %0d placed at %0d with %0d extras before the final job", phase, patch,
             cycle - 2, phase_extra);

    // the final job follows on the same engine, and then patch E + 2
    phase_request[starter] = timed_job(c0 - 200 + int'(DEADLINE_CYCLES), 2, 1'b1);
    phase_request[starter].valid = 1'b1;
    phase_wait_grant(phase, cycle + charge(2, 0), patch, engine);
    final_placed = cycle - 2;
    if (patch != starter || phase_extra != 0)
      $fatal(1, "%s: patch %0d placed as the final job with %0d extras", phase, patch, phase_extra);
    entry_cycle = cycle;
    phase_request[E+2] = phase_job(entry_cycle);
    phase_request[E+2].window = window_t'(2);
    phase_request[E+2].flits = JOB_LEN_W'(job_flits(2));
    phase_request[E+2].final_job = 1'b0;
    phase_wait_grant(phase, final_placed + charge(2, 0), patch, engine);
    placed_at = cycle - 2;
    predicted_at = later(c0 + 15 + 600 + FORM, final_placed + charge(2, 0) + int'(WIND_DOWN));
    expected = expected_alone(placed_at, entry_cycle - FORM + int'(DEADLINE_CYCLES),
                              (period_value != 0) ? predicted_at : NEVER);
    if (patch != E + 2 || phase_extra != expected) begin
      $fatal(1, "%s: patch %0d placed at %0d with %0d extras, the held first job at %0d gives %0d",
             phase, patch, placed_at, phase_extra, predicted_at, expected);
    end
    first_extra = phase_extra;
    if (trace) $display("%s: final job placed at %0d, next job %0d cycles before the first job with %0d extras",
                        phase, final_placed, predicted_at - placed_at, phase_extra);
  endtask

  // Patch 0 is placed alone with extras, or with the pass and no extras, and ends its experiment
  // afterwards. The engine's timetable of that placement is kept for the end round.
  localparam int OWN_LATENCY = 7;
  // placements and revocations are at least this far apart
  localparam int SETTLE_GAP = 9;

  int own_placed;
  int own_reserved;
  int own_job_end;
  int own_guaranteed_end;

  task automatic own_place(string phase, bit pass_only);
    int entry_cycle;
    int patch;
    int engine;
    int expected;

    single_patch_phase(iter_t'(30));
    osd_enable[0] = pass_only;

    entry_cycle = cycle;
    phase_request[0] = timed_job(entry_cycle - FORM + int'(DEADLINE_CYCLES), 2, 1'b0);
    phase_request[0].valid = 1'b1;
    phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
    own_placed = cycle - 2;
    expected = pass_only ? 0 : expected_alone(own_placed, entry_cycle - FORM +
                                              int'(DEADLINE_CYCLES), NEVER);
    if (patch != 0 || engine != 0 || phase_extra != expected || phase_osd != pass_only)
      $fatal(1, "%s: patch %0d on engine %0d with %0d extras and pass %0d, expected %0d and %0d",
             phase, patch, engine, phase_extra, phase_osd, expected, pass_only);
    own_reserved = own_placed + charge_with(2, phase_extra, phase_osd);
    own_job_end = own_reserved + int'(WIND_DOWN);
    own_guaranteed_end = own_placed + int'(CHARGE_LOAD) + int'(guaranteed) * slots(2) +
        int'(PIPE_DEPTH);
  endtask

  // Patch 0's end round leaves the ingress at event_at with stamp end_stamp. While the job end
  // lies after the final job's entry, the job gives up what it reserved, down to its guaranteed
  // part, in the decision in the next cycle, unless its reservation ends within REVOKE + 1 cycles
  // of that decision. The job end then follows the cut.
  task automatic own_end_round(string phase, int event_at, int end_stamp, inout int revoked);
    int decided_at;
    int revoked_at;
    int expected_end;
    bit expect_cut;

    decided_at = event_at + 1;
    expect_cut = own_job_end > end_stamp + FORM && own_reserved > decided_at + REVOKE;
    expected_end = expect_cut ? later(decided_at + REVOKE, own_guaranteed_end +
                                      int'(CHARGE_UNLOAD)) + int'(WIND_DOWN) : own_job_end;
    if (event_at <= cycle) $fatal(1, "%s: end round at %0d already passed", phase, event_at);
    while (cycle < event_at) phase_quiet(phase);
    revoked_at = -1;
    round_cycle(phase, 1'b0, 0, end_stamp);
    while (!due[0][0]) begin
      if (cycle > own_job_end + 2) $fatal(1, "cycle %0d: %s: no job end", cycle, phase);
      free_cycle(phase);
      if (free_patch >= 0) $fatal(1, "cycle %0d: %s: placement of patch %0d", cycle, phase, free_patch);
      if (free_revoked != '0) begin
        if (free_revoked != E'(1) || revoked_at >= 0)
          $fatal(1, "cycle %0d: %s: revocation %b", cycle, phase, free_revoked);
        revoked_at = cycle - 1;
      end
    end
    if ((revoked_at >= 0) != expect_cut || (expect_cut && revoked_at != decided_at + 1) ||
        cycle < expected_end || cycle > expected_end + 2) begin
      $fatal(1, "%s: placed at %0d, reserved to %0d, guaranteed to %0d, job end %0d; end round at %0d stamped %0d: revoke at %0d, job end at %0d, expected %0s and job end %0d",
             phase, own_placed, own_reserved, own_guaranteed_end, own_job_end, event_at, end_stamp,
             revoked_at, cycle, expect_cut ? $sformatf("a revoke at %0d", decided_at + 1) : "none",
             expected_end);
    end
    if (expect_cut) revoked++;
    if (trace) $display("%s: end round at %0d, %0s, job end %0d cycles after the final entry", phase,
                        event_at - own_placed, expect_cut ? "revoked" : "kept",
                        expected_end - end_stamp - FORM);
    osd_enable = '0;
  endtask

  // the end round while the patch's own job holds extras or the pass
  task automatic own_extras_phases();
    int revoked;
    revoked = 0;
    // within the guaranteed part and after it, stamped as the ingress does
    own_place("own extras in the guaranteed part", 1'b0);
    own_end_round("own extras in the guaranteed part", own_placed + 30, own_placed + 25, revoked);
    if (own_job_end <= own_placed + 25 + FORM || own_placed + 31 + REVOKE >= own_guaranteed_end +
        int'(CHARGE_UNLOAD))
      $fatal(1, "own extras: the first end round does not fall in the guaranteed part");
    own_place("own extras after the guaranteed part", 1'b0);
    own_end_round("own extras after the guaranteed part", own_placed + 300, own_placed + 295,
                  revoked);
    // the job end at the final job's entry and one cycle after it
    own_place("own extras, job end at the final entry", 1'b0);
    own_end_round("own extras, job end at the final entry", own_job_end - FORM + 5,
                  own_job_end - FORM, revoked);
    own_place("own extras, job end after the final entry", 1'b0);
    own_end_round("own extras, job end after the final entry", own_job_end - FORM + 4,
                  own_job_end - FORM - 1, revoked);
    // a reserved pass and no extras
    own_place("own pass", 1'b1);
    own_end_round("own pass", own_placed + 150, own_placed + 145, revoked);
    // reservations that end within REVOKE + 1 cycles of the decision and one cycle later
    own_place("own extras ending at the decision", 1'b0);
    own_end_round("own extras ending at the decision", own_reserved - REVOKE - 1,
                  own_reserved - REVOKE - 301, revoked);
    own_place("own extras ending after the decision", 1'b0);
    own_end_round("own extras ending after the decision", own_reserved - REVOKE - 2,
                  own_reserved - REVOKE - 302, revoked);
    if (revoked != 5) $fatal(1, "own extras: %0d of 5 end rounds revoked", revoked);
    $display("own extras: 5 of 7 end rounds revoked, in and after the guaranteed part, one cycle past the final entry, the pass alone and one cycle past REVOKE + 1");
  endtask

  // Patch 0's end round is seen first, and its regular job is then placed alone. Its extras and
  // pass must leave the final job's entry free: limit is the end round's entry less WIND_DOWN.
  task automatic own_limit_phase(string phase, bit pass_on, int room, int lead,
                                 output int placed_extra, output bit placed_osd);
    int entry_cycle;
    int event_at;
    int expected_at;
    int limit;
    int end_stamp;
    int patch;
    int engine;
    int placed_at;
    int expected;
    bit expected_osd;

    single_patch_phase(iter_t'(30));
    osd_enable[0] = pass_on;

    // the round leaves the ingress lead cycles before the entry, the job is placed 7 cycles after
    event_at = cycle + 20;
    entry_cycle = event_at + lead;
    expected_at = entry_cycle + OWN_LATENCY;
    limit = expected_at + charge(2, 0) + MARGIN + room;
    end_stamp = limit + int'(WIND_DOWN) - FORM;
    while (cycle < event_at) phase_quiet(phase);
    round_cycle(phase, 1'b0, 0, end_stamp);
    while (cycle < entry_cycle) phase_quiet(phase);
    phase_request[0] = timed_job(entry_cycle - FORM + int'(DEADLINE_CYCLES), 2, 1'b0);
    phase_request[0].valid = 1'b1;
    phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
    placed_at = cycle - 2;
    placed_extra = phase_extra;
    placed_osd = phase_osd;
    if (patch != 0 || placed_at != expected_at)
      $fatal(1, "%s: patch %0d placed at %0d, expected at %0d", phase, patch, placed_at,
             expected_at);

    // the pass when it fits alone, otherwise the most extras that fit
    expected_osd = pass_on && room >= pass_cycles(2, 1'b1);
    expected = expected_osd ? 0 :
        expected_alone(placed_at, entry_cycle - FORM + int'(DEADLINE_CYCLES), limit);
    if (placed_extra != expected || placed_osd != expected_osd) begin
      $fatal(1, "%s: placed at %0d with %0d extras and pass %0d, the end round stamped %0d gives %0d and %0d",
             phase, placed_at, placed_extra, placed_osd, end_stamp, expected, expected_osd);
    end

    // the job then keeps what it reserved
    repeat (30) begin
      free_cycle(phase);
      if (free_revoked != '0) $fatal(1, "cycle %0d: %s: revocation %b", cycle, phase, free_revoked);
    end
    if (trace) $display("%s: room %0d, %0d extras and pass %0d", phase, room, placed_extra,
                        placed_osd);
    osd_enable = '0;
  endtask

  // at the edge of an extra and of the pass, and with the end round stamped as the ingress does
  task automatic own_limit_phases();
    int extra;
    bit osd;
    int unlimited;
    own_limit_phase("own limit, one cycle short", 1'b0, extra_cycles(2, 6) - 1, 40, extra, osd);
    if (extra != 5) $fatal(1, "own limit: %0d extras one cycle short of six", extra);
    own_limit_phase("own limit, exact", 1'b0, extra_cycles(2, 6), 40, extra, osd);
    if (extra != 6) $fatal(1, "own limit: %0d extras where six fit exactly", extra);
    own_limit_phase("own limit, pass one cycle short", 1'b1, pass_cycles(2, 1'b1) - 1, 40, extra,
                    osd);
    own_limit_phase("own limit, pass", 1'b1, pass_cycles(2, 1'b1), 40, extra, osd);
    if (!osd) $fatal(1, "own limit: no pass where it fits exactly");
    // stamped five cycles before it leaves the ingress, 40 cycles before the entry
    own_limit_phase("own limit, stamped by the ingress", 1'b0,
                    -(OWN_LATENCY + charge(2, 0) + MARGIN + int'(WIND_DOWN) - FORM + 45), 40, extra,
                    osd);
    unlimited = expected_alone(cycle, cycle + 2000, NEVER);
    if (extra != 0 || unlimited == 0)
      $fatal(1, "own limit: %0d extras after the end round, %0d without it", extra, unlimited);
    $display("own limit: 5, 6, 10 and the pass at the edges of the final entry, none after an end round 45 cycles before the placement");
  endtask

  // Patch 0's regular job is placed alone a given number of cycles after its end round leaves the
  // ingress. From OWN_LIMIT_AGE cycles on, rule 4 leaves room for five extras before the final
  // job's entry. A job placed sooner takes every extra of its headroom, and the end round's
  // revocation cuts it to its guaranteed part in the first settled cycle after the placement.
  task automatic own_edge_phase(int after);
    string phase;
    int entry_cycle;
    int event_at;
    int expected_at;
    int limit;
    int end_stamp;
    int deadline;
    int placed_at;
    int placed_extra;
    int expected;
    int expected_end;
    int revoked_at;
    bit limited;
    bit expect_cut;

    phase = $sformatf("own limit, placed %0d cycles after the end round", after);
    single_patch_phase(iter_t'(30));

    entry_cycle = cycle + 20;
    expected_at = entry_cycle + OWN_LATENCY;
    event_at = expected_at - after;
    limit = expected_at + charge(2, 0) + MARGIN + extra_cycles(2, 6) - 1;
    end_stamp = limit + int'(WIND_DOWN) - FORM;
    deadline = entry_cycle - FORM + int'(DEADLINE_CYCLES);
    limited = after >= OWN_LIMIT_AGE;

    // the end round and the request in their own cycles, whichever comes first
    placed_at = -1;
    while (placed_at < 0) begin
      if (cycle > expected_at + 2) $fatal(1, "cycle %0d: %s: no placement", cycle, phase);
      if (cycle == event_at) begin
        round_event = '0;
        round_event.last_round = 1'b1;
        round_event.patch = patch_t'(0);
        round_event.stamp = stamp_t'(stamp_of(end_stamp));
      end
      if (cycle == entry_cycle) begin
        phase_request[0] = timed_job(deadline, 2, 1'b0);
        phase_request[0].valid = 1'b1;
      end
      free_cycle(phase);
      round_event = '0;
      if (free_revoked != '0) $fatal(1, "cycle %0d: %s: revocation %b", cycle, phase, free_revoked);
      if (free_patch >= 0) placed_at = cycle - 1;
    end
    free_extra = -1;
    free_cycle(phase);
    placed_extra = free_extra;
    if (free_patch != -1 || free_engine != 0 || placed_at != expected_at)
      $fatal(1, "%s: engine %0d placed at %0d, expected engine 0 at %0d", phase, free_engine,
             placed_at, expected_at);
    expected = expected_alone(placed_at, deadline, limited ? limit : NEVER);
    if (placed_extra != expected)
      $fatal(1, "%s: %0d extras, the end round stamped %0d gives %0d", phase, placed_extra,
             end_stamp, expected);

    // a job end past the final entry is cut in the first settled cycle, and the pulse follows
    expect_cut = placed_at + charge(2, expected) + int'(WIND_DOWN) > end_stamp + FORM;
    if (expect_cut == limited)
      $fatal(1, "%s: the stimulus gives a job end %0s the final entry", phase,
             expect_cut ? "past" : "before");
    expected_end = expect_cut ? later(placed_at + SETTLE_GAP + REVOKE, placed_at + charge(2, 0)) +
        int'(WIND_DOWN) : placed_at + charge(2, expected) + int'(WIND_DOWN);
    revoked_at = -1;
    while (!due[0][0]) begin
      if (cycle > placed_at + charge(2, expected) + int'(WIND_DOWN) + 2)
        $fatal(1, "cycle %0d: %s: no job end", cycle, phase);
      free_cycle(phase);
      if (free_patch >= 0) $fatal(1, "cycle %0d: %s: placement of patch %0d", cycle, phase, free_patch);
      if (free_revoked != '0) begin
        if (free_revoked != E'(1) || revoked_at >= 0)
          $fatal(1, "cycle %0d: %s: revocation %b", cycle, phase, free_revoked);
        revoked_at = cycle - 1;
      end
    end
    if ((revoked_at >= 0) != expect_cut || (expect_cut && revoked_at != placed_at + SETTLE_GAP + 1) ||
        cycle < expected_end || cycle > expected_end + 2)
      $fatal(1, "%s: placed at %0d with %0d extras, revoke at %0d, job end at %0d, expected %0s and job end %0d",
             phase, placed_at, placed_extra, revoked_at, cycle,
             expect_cut ? $sformatf("a revoke at %0d", placed_at + SETTLE_GAP + 1) : "none",
             expected_end);
    if (trace) $display("%s: %0d extras, revoke at %0d", phase, placed_extra, revoked_at);
  endtask

  // placements from 4 to 10 cycles after the end round leaves the ingress
  task automatic own_edge_phases();
    for (int after = 4; after <= 10; after++) own_edge_phase(after);
    $display("own limit edges: placements 4 and 5 cycles after the end round revoked in the first settled cycle, 6 to 10 limited to 5 extras");
  endtask

  // the prediction of a patch in both runs, read from the timetable
  task automatic check_prediction(string phase, int p, int expected);
    if (!g_run[0].dut.u_timetable.predicted_o[p] ||
        g_run[0].dut.u_timetable.prediction_passed_o[p] ||
        g_run[0].dut.u_timetable.prediction_o[p] != stamp_t'(stamp_of(expected)) ||
        !g_run[1].dut.u_timetable.predicted_o[p] ||
        g_run[1].dut.u_timetable.prediction_passed_o[p] ||
        g_run[1].dut.u_timetable.prediction_o[p] != stamp_t'(stamp_of(expected))) begin
      $fatal(1, "cycle %0d: %s: patch %0d predicted %0d, passed %0d, at stamps %h and %h, expected %h (cycle %0d)",
             cycle, phase, p, g_run[0].dut.u_timetable.predicted_o[p],
             g_run[0].dut.u_timetable.prediction_passed_o[p],
             g_run[0].dut.u_timetable.prediction_o[p], g_run[1].dut.u_timetable.prediction_o[p],
             stamp_t'(stamp_of(expected)), expected);
    end
  endtask

  // Patch 0's regular job A predicts the entry of its next job B, so that A's prediction has passed
  // when B is placed. B's end round leaves the ingress a cycle before B's placement, in the same
  // cycle or a cycle after. B's next job is predicted at max(min(r_p, s_end + FORM), E_p) in each
  // case, with the end round stamped as the ingress does, so late that its entry lies between E_p
  // and r_p, or after r_p.
  localparam int END_PERIOD = 1000;

  task automatic end_at_placement_phase(int after, int stamping);
    string phase;
    int entry_cycle;
    int expected_at;
    int event_at;
    int end_stamp;
    int deadline;
    int placed_at;
    int regular_part;
    int end_part;
    int expected;
    int patch;
    int engine;
    bit passed_before;

    phase = $sformatf("end round %0d cycles before the placement, %0s", after,
                      (stamping == 0) ? "stamped by the ingress" :
                      (stamping == 1) ? "entry before r_p" : "entry after r_p");
    single_patch_phase(iter_t'(0));
    period[0] = 16'(END_PERIOD);

    // job A, whose prediction is job B's entry
    entry_cycle = cycle + 20;
    while (cycle < entry_cycle) phase_quiet(phase);
    phase_request[0] = timed_job(entry_cycle - FORM + int'(DEADLINE_CYCLES), 2, 1'b0);
    phase_request[0].valid = 1'b1;
    phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
    if (patch != 0 || cycle - 2 != entry_cycle + OWN_LATENCY)
      $fatal(1, "%s: job A of patch %0d placed at %0d", phase, patch, cycle - 2);
    check_prediction(phase, 0, entry_cycle + END_PERIOD);

    // job B and its end round
    entry_cycle += END_PERIOD;
    expected_at = entry_cycle + OWN_LATENCY;
    event_at = expected_at - after;
    deadline = entry_cycle - FORM + int'(DEADLINE_CYCLES);
    regular_part = entry_cycle + END_PERIOD;
    end_stamp = (stamping == 0) ? event_at - 5 :
        (stamping == 1) ? expected_at + 500 - FORM : regular_part + 200 - FORM;
    end_part = end_stamp + FORM;
    expected = later((end_part < regular_part) ? end_part : regular_part,
                     expected_at + charge(2, 0) + int'(WIND_DOWN));

    placed_at = -1;
    while (placed_at < 0 || cycle <= event_at + 4 || cycle <= placed_at + 4) begin
      if (cycle > expected_at + 8 && placed_at < 0) $fatal(1, "cycle %0d: %s: no placement", cycle, phase);
      if (cycle == event_at) begin
        round_event = '0;
        round_event.last_round = 1'b1;
        round_event.patch = patch_t'(0);
        round_event.stamp = stamp_t'(stamp_of(end_stamp));
      end
      if (cycle == entry_cycle) begin
        phase_request[0] = timed_job(deadline, 2, 1'b0);
        phase_request[0].valid = 1'b1;
      end
      passed_before = g_run[0].dut.u_timetable.prediction_passed_o[0] &&
          g_run[1].dut.u_timetable.prediction_passed_o[0];
      free_cycle(phase);
      round_event = '0;
      if (free_revoked != '0) $fatal(1, "cycle %0d: %s: revocation %b", cycle, phase, free_revoked);
      if (free_patch >= 0) begin
        if (placed_at >= 0 || free_patch != 0)
          $fatal(1, "cycle %0d: %s: placement of patch %0d", cycle, phase, free_patch);
        if (!passed_before)
          $fatal(1, "cycle %0d: %s: job B placed before job A's prediction passed", cycle, phase);
        placed_at = cycle - 1;
      end
    end
    if (placed_at != expected_at)
      $fatal(1, "%s: placed at %0d, expected at %0d", phase, placed_at, expected_at);
    check_prediction(phase, 0, expected);
    if (trace) $display("%s: next job predicted %0d cycles after the placement", phase,
                        expected - placed_at);
  endtask

  task automatic end_at_placement_phases();
    for (int after = -1; after <= 1; after++) begin
      for (int stamping = 0; stamping <= 2; stamping++) end_at_placement_phase(after, stamping);
    end
    $display("end round at a placement: after a passed prediction, the next job predicted at max(min(r_p, s_end + FORM), E_p) with the round a cycle before, in the same cycle and a cycle after");
  endtask

  // Patch 0 ends an experiment, and the next one starts and ends before the final job is placed,
  // as a start round and an end round or as one round with both. The final placement keeps the
  // patch ending with the new end round, so the next job is predicted from that round, or from the
  // start round where it is earlier, and the final job's extras past the new entry are cut.
  task automatic restart_while_ending_phase(bit one_round, int period_value);
    string phase;
    int end_stamp;
    int start_stamp;
    int next_end_stamp;
    int entry_cycle;
    int deadline;
    int expected_at;
    int placed_at;
    int patch;
    int engine;
    int round_part;
    int first_part;
    int expected;
    int uncut_end;
    int cut_end;
    int revoked_at;

    phase = one_round ? "one round with both flags while ending" :
        $sformatf("start and end rounds while ending, P_PERIOD %0d", period_value);
    single_patch_phase(iter_t'(30));
    period[0] = 16'(period_value);

    end_stamp = cycle + 15;
    entry_cycle = end_stamp + FORM;
    expected_at = entry_cycle + OWN_LATENCY;
    deadline = end_stamp + int'(DEADLINE_CYCLES);
    start_stamp = end_stamp + 20;
    next_end_stamp = expected_at + 400 - FORM;
    first_part = start_stamp + period_value + FORM;
    round_part = next_end_stamp + FORM;
    if (!one_round && period_value != 0 && first_part < round_part) round_part = first_part;

    while (cycle < end_stamp + 5) phase_quiet(phase);
    round_cycle(phase, 1'b0, 0, end_stamp);
    if (!one_round) begin
      while (cycle < start_stamp + 5) phase_quiet(phase);
      round_cycle(phase, 1'b1, 0, start_stamp);
    end
    while (cycle < end_stamp + 125) phase_quiet(phase);
    round_event = '0;
    round_event.start = one_round;
    round_event.last_round = 1'b1;
    round_event.patch = patch_t'(0);
    round_event.stamp = stamp_t'(stamp_of(next_end_stamp));
    phase_quiet(phase);
    round_event = '0;

    // the old final job, placed alone with every extra of its credit
    while (cycle < entry_cycle) phase_quiet(phase);
    phase_request[0] = timed_job(deadline, 2, 1'b1);
    phase_request[0].valid = 1'b1;
    phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
    placed_at = cycle - 2;
    expected = expected_alone(placed_at, deadline, NEVER);
    if (patch != 0 || placed_at != expected_at || phase_extra != expected)
      $fatal(1, "%s: patch %0d placed at %0d with %0d extras, expected at %0d with %0d", phase,
             patch, placed_at, phase_extra, expected_at, expected);
    uncut_end = placed_at + charge(2, phase_extra) + int'(WIND_DOWN);
    cut_end = later(placed_at + SETTLE_GAP + REVOKE, placed_at + charge(2, 0)) + int'(WIND_DOWN);
    if (uncut_end <= next_end_stamp + FORM || cut_end >= round_part)
      $fatal(1, "%s: the stimulus does not separate the job ends from the new entry", phase);
    repeat (3) free_cycle(phase);
    check_prediction(phase, 0, later(round_part, uncut_end));

    // the kept end round cuts the final job in the first settled cycle after its placement
    revoked_at = -1;
    while (!due[0][0]) begin
      if (cycle > uncut_end + 2) $fatal(1, "cycle %0d: %s: no job end", cycle, phase);
      free_cycle(phase);
      if (free_patch >= 0) $fatal(1, "cycle %0d: %s: placement of patch %0d", cycle, phase, free_patch);
      if (free_revoked != '0) begin
        if (free_revoked != E'(1 << engine) || revoked_at >= 0)
          $fatal(1, "cycle %0d: %s: revocation %b", cycle, phase, free_revoked);
        revoked_at = cycle - 1;
      end
      if (revoked_at >= 0 && cycle == revoked_at + 4) check_prediction(phase, 0, later(round_part, cut_end));
    end
    if (revoked_at != placed_at + SETTLE_GAP + 1 || cycle < cut_end || cycle > cut_end + 2)
      $fatal(1, "%s: placed at %0d with %0d extras, revoke at %0d, job end at %0d, expected a revoke at %0d and job end %0d",
             phase, placed_at, phase_extra, revoked_at, cycle, placed_at + SETTLE_GAP + 1, cut_end);
    if (trace) $display("%s: next job predicted %0d cycles after the final placement", phase,
                        later(round_part, cut_end) - placed_at);
  endtask

  task automatic restart_while_ending_phases();
    restart_while_ending_phase(1'b0, END_PERIOD);
    restart_while_ending_phase(1'b0, 300);
    restart_while_ending_phase(1'b1, END_PERIOD);
    $display("experiment within an ending patch: the final placement predicted the next job from the new end round, or the start round where earlier, and the new entry cut the final job's extras");
  endtask

  // ITER.guaranteed rises from 4 to 5 a few cycles after a job enters, around its placement
  task automatic guaranteed_change_phase(int change_offset);
    int entry_cycle;
    int placed_at;
    int sent;
    int engine;
    int expected_end;

    rst_n = 1'b0;
    phase_request = '0;
    phase_idle = '0;
    phase_take = '1;
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    weight = '0;
    period = '0;
    repeat (RESET_CYCLES) begin
      phase_drive();
      phase_clock();
    end
    rst_n = 1'b1;
    for (int e = 0; e < E; e++) phase_starts[e] = 0;

    entry_cycle = cycle;
    phase_request[0] = phase_job(entry_cycle);
    phase_request[0].window = window_t'(2);
    phase_request[0].flits = JOB_LEN_W'(job_flits(2));
    placed_at = -1;
    engine = 0;
    sent = 0;
    while (placed_at < 0 || cycle <= placed_at + 1) begin
      if (cycle == entry_cycle + change_offset) guaranteed = iter_t'(5);
      phase_drive();
      if (grant[0].valid) begin
        placed_at = cycle;
        engine = int'(grant[0].engine);
      end
      if (placed_at >= 0 && cycle == placed_at + 1) begin
        if (!control[0][engine].start) begin
          $fatal(1, "cycle %0d: ITER change: no sideband start", cycle);
        end
        sent = int'(control[0][engine].guaranteed);
      end
      if (placed_at < 0 && cycle > entry_cycle + FIRST_PLACEMENT)
        $fatal(1, "cycle %0d: ITER change: no placement", cycle);
      grant_seen = grant;
      phase_clock();
    end

    // the job end follows from the charge with the iterations the engine was sent
    while (!due[0][0]) begin
      if (cycle > placed_at + FIXED + 12 * slots(2) + int'(WIND_DOWN) + 2)
        $fatal(1, "cycle %0d: ITER change: no job end", cycle);
      phase_quiet("ITER change");
    end
    expected_end = placed_at + FIXED + sent * slots(2) + int'(WIND_DOWN);
    if (sent < 4 || sent > 5 || cycle < expected_end || cycle > expected_end + 2) begin
      $fatal(1, "ITER change at %0d: placed at %0d, %0d sent, job end at %0d, expected %0d",
             entry_cycle + change_offset, placed_at, sent, cycle, expected_end);
    end
    if (trace) $display("ITER change at %0d: placed at %0d, %0d sent, job end at %0d",
                        entry_cycle + change_offset, placed_at, sent, cycle);
  endtask

  // ITER falls from 4 and 36 to 5 and 7 around a placement with extras, and the job keeps the
  // setting of six cycles before its placement
  task automatic iter_extra_phase(int change_offset, inout int old_setting, inout int new_setting);
    int entry_cycle;
    int change_at;
    int placed_at;
    int sent;
    int extra;
    int engine;
    int expected_guaranteed;
    int expected_extra;
    int expected_end;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    weight = '0;
    weight[0] = iter_t'(10);
    period = '0;
    phase_idle = '0;
    phase_take = '1;

    // the request rises a cycle later, so that ITER can also change before it
    entry_cycle = cycle + 1;
    change_at = entry_cycle + change_offset;
    phase_request[0] = phase_job(entry_cycle);
    phase_request[0].window = window_t'(2);
    phase_request[0].flits = JOB_LEN_W'(job_flits(2));
    phase_request[0].valid = 1'b0;
    placed_at = -1;
    engine = 0;
    sent = 0;
    extra = 0;
    while (placed_at < 0 || cycle <= placed_at + 1) begin
      if (cycle == entry_cycle) phase_request[0].valid = 1'b1;
      if (cycle == change_at) begin
        guaranteed = iter_t'(5);
        maximum = iter_t'(7);
      end
      phase_drive();
      if (grant[0].valid) begin
        placed_at = cycle;
        engine = int'(grant[0].engine);
      end
      if (placed_at >= 0 && cycle == placed_at + 1) begin
        sent = int'(control[0][engine].guaranteed);
        extra = int'(control[0][engine].extra);
      end
      if (placed_at < 0 && cycle > entry_cycle + FIRST_PLACEMENT)
        $fatal(1, "cycle %0d: ITER with extras: no placement", cycle);
      grant_seen = grant;
      phase_clock();
    end

    // rule 2 leaves room for ten extras, so the credit or the headroom decides
    expected_guaranteed = (change_at <= placed_at - 6) ? 5 : 4;
    expected_extra = (change_at <= placed_at - 6) ? 2 : 10;
    if (sent != expected_guaranteed || extra != expected_extra) begin
      $fatal(1, "ITER with extras: written at %0d, placed at %0d with %0d and %0d extras, expected %0d and %0d",
             change_at, placed_at, sent, extra, expected_guaranteed, expected_extra);
    end
    while (!due[0][0]) begin
      if (cycle > placed_at + FIXED + 20 * slots(2) + 3 * 32 + int'(WIND_DOWN) + 2)
        $fatal(1, "cycle %0d: ITER with extras: no job end", cycle);
      phase_quiet("ITER with extras");
    end
    expected_end = placed_at + FIXED + sent * slots(2) + extra_cycles(2, extra) + int'(WIND_DOWN);
    if (cycle < expected_end || cycle > expected_end + 2) begin
      $fatal(1, "ITER with extras: placed at %0d, job end at %0d, expected %0d", placed_at, cycle,
             expected_end);
    end
    if (change_at <= placed_at - 6) new_setting++;
    else old_setting++;
  endtask

  // Patch 0 has the pass on and is placed at a known cycle t against a deadline (rule 2) or an
  // uncovered prediction (rule 4) that leaves charge(8, 0) plus T_OSD(8) plus slack cycles. Under
  // rule 2 the patch is then halted after its guaranteed part, which must revoke what it reserved.
  localparam int PASS_WEIGHT = 16;
  localparam int PASS_PERIOD = 1600;
  localparam int PASS_LATENCY = 7;
  // patches 1, 2, 5 and 3 take engines 0 to 3 in that order
  localparam int PASS_ORDER[4] = '{1, 2, 5, 3};

  task automatic pass_edge_phase(bit by_prediction, int slack, int allowed_extras,
                                 output bit placed_osd, output int placed_extra);
    int entry_cycle;
    int expected_at;
    int placed_at;
    int engine;
    int patch;
    int guaranteed_done;
    int halted_at;
    int revoked_at;
    int room;
    string phase;

    phase = by_prediction ? "pass under rule 4" : "pass under rule 2";
    phase_reset();
    guaranteed = iter_t'(12);
    maximum = iter_t'(32);
    weight = '0;
    weight[0] = iter_t'(PASS_WEIGHT);
    period = '0;
    for (int p = 0; p < P; p++) commit[p] = window_t'(1);
    osd_enable = '0;
    osd_enable[0] = 1'b1;
    osd_extras = '0;
    osd_extras[0] = iter_t'(allowed_extras);
    phase_idle = '0;
    phase_take = '1;
    room = charge(8, 0) + pass_cycles(8, 1'b1) + slack;

    if (by_prediction) begin
      // engines 0, 1 and 3 hold long reservations, and patch 5 on engine 2 predicts its next job
      for (int p = 1; p <= 3; p++) weight[p] = iter_t'(32);
      period[5] = 16'(PASS_PERIOD);
      foreach (PASS_ORDER[k]) begin
        int p;
        p = PASS_ORDER[k];
        phase_request[p] = phase_job(cycle);
        if (p == 5) begin
          phase_request[p].window = window_t'(2);
          phase_request[p].flits = JOB_LEN_W'(job_flits(2));
          phase_request[p].final_job = 1'b0;
          entry_cycle = cycle;
        end
        phase_wait_grant(phase, cycle + FIRST_PLACEMENT, patch, engine);
        if (patch != p || engine != k) $fatal(1, "%s: patch %0d on engine %0d", phase, patch, engine);
      end
      // the prediction lies PASS_PERIOD after the entry of patch 5's job
      expected_at = entry_cycle + PASS_PERIOD - room - MARGIN;
    end else begin
      expected_at = cycle + 2 + PASS_LATENCY;
    end

    entry_cycle = expected_at - PASS_LATENCY;
    if (entry_cycle <= cycle) $fatal(1, "%s: entry %0d already passed", phase, entry_cycle);
    phase_request[0] = timed_job(by_prediction ? entry_cycle - FORM + int'(DEADLINE_CYCLES) :
                                 expected_at + room + int'(WIND_DOWN) + MARGIN, 8, 1'b1);
    placed_at = -1;
    engine = 0;
    while (placed_at < 0 || cycle <= placed_at + 1) begin
      if (cycle == entry_cycle) phase_request[0].valid = 1'b1;
      phase_drive();
      if (grant[0].valid) begin
        placed_at = cycle;
        engine = int'(grant[0].engine);
        if (grant[0].patch != '0) $fatal(1, "%s: patch %0d placed", phase, grant[0].patch);
      end
      if (placed_at >= 0 && cycle == placed_at + 1) begin
        placed_osd = control[0][engine].osd;
        placed_extra = int'(control[0][engine].extra);
      end
      if (placed_at < 0 && cycle > expected_at + FIRST_PLACEMENT)
        $fatal(1, "cycle %0d: %s: no placement", cycle, phase);
      grant_seen = grant;
      phase_clock();
    end
    if (placed_at != expected_at)
      $fatal(1, "%s: placed at %0d, the edge needs %0d", phase, placed_at, expected_at);
    if (trace) $display("%s: slack %0d, pass %0d with %0d extras", phase, slack, placed_osd,
                        placed_extra);

    // a halt past the guaranteed part revokes the pass like extras
    if (!by_prediction) begin
      guaranteed_done = placed_at + int'(CHARGE_LOAD) + 12 * slots(8) + int'(PIPE_DEPTH);
      halted_at = guaranteed_done + 10;
      revoked_at = -1;
      while (cycle < halted_at + 20) begin
        if (cycle == halted_at) phase_halt[0] = 1'b1;
        phase_drive();
        for (int e = 0; e < E; e++) begin
          if (control[0][e].revoke) begin
            if (e != engine || revoked_at >= 0)
              $fatal(1, "cycle %0d: %s: revoke of engine %0d", cycle, phase, e);
            revoked_at = cycle;
          end
        end
        grant_seen = grant;
        phase_clock();
      end
      if ((placed_osd || placed_extra != 0) != (revoked_at >= 0) ||
          (revoked_at >= 0 && (revoked_at < halted_at + 2 || revoked_at > halted_at + 10)))
        $fatal(1, "%s: pass %0d and %0d extras, halt at %0d, revoke at %0d", phase, placed_osd,
               placed_extra, halted_at, revoked_at);
      phase_halt = '0;
    end
    osd_enable = '0;
    osd_extras = '0;
  endtask

  // the pass at the edge of a rule: fits by one cycle, exactly, and misses by one
  task automatic pass_edges();
    int slacks[4];
    bit osd;
    int extra;
    int expected_extra;
    bit expected_osd;
    int checked;
    slacks = '{-1, 0, extra_cycles(8, 1) - 1, extra_cycles(8, 1)};
    checked = 0;
    for (int rule = 0; rule < 2; rule++) begin
      foreach (slacks[k]) begin
        pass_edge_phase(rule == 1, slacks[k], 3, osd, extra);
        expected_osd = slacks[k] >= 0 && PASS_WEIGHT >= pass_credit(8);
        if (expected_osd) begin
          expected_extra = extras_within(slacks[k], 8);
          if (expected_extra > 3) expected_extra = 3;
        end else begin
          expected_extra = extras_within(pass_cycles(8, 1'b1) + slacks[k], 8);
        end
        if (expected_extra > PASS_WEIGHT - (expected_osd ? pass_credit(8) : 0))
          expected_extra = PASS_WEIGHT - (expected_osd ? pass_credit(8) : 0);
        if (osd != expected_osd || extra != expected_extra)
          $fatal(1, "pass at rule %0d with slack %0d: pass %0d and %0d extras, expected %0d and %0d",
                 rule == 1 ? 4 : 2, slacks[k], osd, extra, expected_osd, expected_extra);
        checked++;
      end
    end
    $display("pass edges: %0d placements at rules 2 and 4, slack -1, 0, %0d and %0d, T_OSD(8) %0d",
             checked, extra_cycles(8, 1) - 1, extra_cycles(8, 1), pass_cycles(8, 1'b1));
  endtask

  // a job of the given window and deadline whose request is raised later
  function automatic fbp_job_request_t timed_job(int deadline, int window, bit final_job);
    fbp_job_request_t job;
    job = '0;
    job.deadline = stamp_t'(stamp_of(deadline));
    job.window = window_t'(window);
    job.flits = JOB_LEN_W'(job_flits(window));
    job.final_job = final_job;
    return job;
  endfunction

  // one cycle of a free-running phase: drive, note a grant and its sideband, clock
  int free_patch;
  int free_engine;
  int free_extra;
  bit [E-1:0] free_revoked;

  task automatic free_cycle(string phase);
    phase_drive();
    free_patch = -1;
    free_revoked = '0;
    for (int e = 0; e < E; e++) begin
      free_revoked[e] = control[0][e].revoke;
      if (control[0][e].start) free_extra = int'(control[0][e].extra);
    end
    if (grant[0].valid) begin
      free_patch  = int'(grant[0].patch);
      free_engine = int'(grant[0].engine);
      if (!phase_request[free_patch].valid)
        $fatal(1, "cycle %0d: %s: grant to patch %0d without a request", cycle, phase, free_patch);
      if (cycle - phase_last_grant < READER_CYCLES)
        $fatal(1, "cycle %0d: %s: grant %0d cycles after the last", cycle, phase,
               cycle - phase_last_grant);
      phase_last_grant = cycle;
      if (trace) $display("cycle %0d %s: grant patch %0d engine %0d", cycle, phase, free_patch,
                          free_engine);
    end
    grant_seen = grant;
    phase_clock();
  endtask

  // Eight patches end one round after an aligned window, with 12 guaranteed iterations. The
  // second wave's last job must not reserve extras that a final job needs, and every final record
  // meets its deadline.
  localparam int FINAL_DEADLINE = DEADLINE_CYCLES + ROUND_PERIOD;
  localparam int ALIGNED_GUARANTEED = 12;
  localparam int STAGE_AGE = 7;

  // Placements of the scheduling chapter's budget, from the aligned round: the first wave as the
  // jobs enter, one settling time apart, then each wave as the engines of the one before open.
  function automatic int aligned_placement(int index);
    int wave;
    int slot;
    int placed_at;
    wave = index / E;
    slot = index % E;
    placed_at = FORM + STAGE_AGE + slot * SETTLE_GAP;
    for (int k = 1; k <= wave; k++) placed_at += charge((k < 3) ? 8 : 5, 0) - OVERLAP;
    return placed_at;
  endfunction

  task automatic aligned_final_phase();
    int aligned;
    int placed[P];
    int extra_at[P];
    int final_placed[P];
    int final_extra[P];
    int regular_count;
    int final_count;
    int last_regular;
    int latest_record;
    int cap;
    int budget;
    int open_patch;
    int open_kind;

    phase_reset();
    guaranteed = iter_t'(ALIGNED_GUARANTEED);
    maximum = iter_t'(int'(guaranteed) + 32);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'(16);
      commit[p] = window_t'(4);
      period[p] = 16'(ROUND_PERIOD);
    end
    phase_idle = '0;
    phase_take = '1;
    aligned = cycle + 20;
    for (int p = 0; p < P; p++) begin
      phase_request[p] = timed_job(aligned + int'(DEADLINE_CYCLES), 8, 1'b0);
      placed[p] = -1;
      final_placed[p] = -1;
    end
    regular_count = 0;
    final_count = 0;
    last_regular = -1;
    open_patch = -1;
    open_kind = 0;

    while (final_count < P) begin
      if (cycle > aligned + FINAL_DEADLINE) $fatal(1, "aligned final flush: not every final job placed");

      // the end rounds leave the ingress one after another, well before the final jobs enter
      round_event = '0;
      if (cycle >= aligned + ROUND_PERIOD + 5 && cycle < aligned + ROUND_PERIOD + 5 + 30 * P &&
          (cycle - aligned - ROUND_PERIOD - 5) % 30 == 0) begin
        round_event.last_round = 1'b1;
        round_event.patch = patch_t'((cycle - aligned - ROUND_PERIOD - 5) / 30);
        round_event.stamp = stamp_t'(stamp_of(aligned + ROUND_PERIOD));
      end

      // a request rises once its rounds are formed and, for the final job, once the regular job
      // is committed, a few cycles after its reservation
      for (int p = 0; p < P; p++) begin
        if (placed[p] < 0) begin
          phase_request[p].valid = cycle >= aligned + FORM - 3;
        end else if (final_placed[p] < 0 && cycle > placed[p] + 1) begin
          phase_request[p] = timed_job(aligned + FINAL_DEADLINE, 5, 1'b1);
          phase_request[p].valid = cycle >= aligned + ROUND_PERIOD + FORM - 3 &&
              cycle >= placed[p] + charge(8, extra_at[p]) + 10;
        end
      end

      free_cycle("aligned final flush");
      if (open_patch >= 0) begin
        if (open_kind == 0) extra_at[open_patch] = free_extra;
        else final_extra[open_patch] = free_extra;
        open_patch = -1;
      end
      if (free_patch >= 0) begin
        if (placed[free_patch] < 0) begin
          placed[free_patch] = cycle - 1;
          regular_count++;
          if (regular_count == P) last_regular = free_patch;
          open_kind = 0;
        end else begin
          final_placed[free_patch] = cycle - 1;
          final_count++;
          open_kind = 1;
        end
        open_patch = free_patch;
      end
    end
    free_cycle("aligned final flush");
    final_extra[open_patch] = free_extra;

    // rules 1 and 2 alone leave the last regular job room for extras, which the predicted final
    // jobs must take away
    cap = extras_within(aligned + int'(DEADLINE_CYCLES) - placed[last_regular] -
                        charge(8, 0) - int'(WIND_DOWN) - MARGIN, 8);
    if (cap > 16) cap = 16;
    if (cap < 1) $fatal(1, "aligned final flush: rule 2 leaves the last regular job no extras");
    // the budget's sum ends the last final job without extras by the final deadline
    budget = aligned_placement(4 * E - 1) + charge(5, 0) + int'(WIND_DOWN);
    if (budget > FINAL_DEADLINE)
      $fatal(1, "aligned final flush: the budget ends the last final record at %0d, after %0d",
             budget, FINAL_DEADLINE);

    // every placement at its place in the budget
    begin
      int order[$];
      for (int p = 0; p < P; p++) order.push_back(placed[p] - aligned);
      for (int p = 0; p < P; p++) order.push_back(final_placed[p] - aligned);
      order.sort();
      foreach (order[k]) begin
        if (order[k] != aligned_placement(k))
          $fatal(1, "aligned final flush: placement %0d at %0d, the budget places it at %0d", k,
                 order[k], aligned_placement(k));
      end
    end

    latest_record = 0;
    for (int p = 0; p < P; p++) begin
      int record;
      if (placed[p] >= aligned + FORM + 7 + 4 * PLACEMENT_GAP && extra_at[p] != 0) begin
        $fatal(1, "aligned final flush: second-wave job of patch %0d placed at %0d with %0d extras",
               p, placed[p] - aligned, extra_at[p]);
      end
      record = final_placed[p] + charge(5, final_extra[p]) + int'(WIND_DOWN);
      if (record > aligned + FINAL_DEADLINE)
        $fatal(1, "aligned final flush: final record of patch %0d can come at %0d", p,
               record - aligned);
      if (final_extra[p] == 0 && record > aligned + budget)
        $fatal(1, "aligned final flush: final record of patch %0d at %0d, past the budget's %0d", p,
               record - aligned, budget);
      latest_record = later(latest_record, record - aligned);
    end
    $display("aligned final flush (G %0d): last regular job placed at %0d with %0d extras where rule 2 allows %0d, budget %0d, last final record by %0d",
             guaranteed, placed[last_regular] - aligned, extra_at[last_regular], cap, budget,
             latest_record);
  endtask

  // Four final jobs that were never predicted fall due within 30 cycles of one another, while
  // every engine runs reserved extras. One decision revokes all four engines.
  task automatic joint_revocation_phase();
    int deadline[E];
    int placed[P];
    int decisions;
    int revoked;
    int first_revoke;
    int latest;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p < E) ? 30 : 0);
      period[p] = '0;
      placed[p] = -1;
    end
    phase_idle = '0;
    phase_take = '1;

    // each engine takes a job alone, so each reserves extras
    for (int p = 0; p < E; p++) begin
      int patch;
      int engine;
      phase_request[p] = phase_job(cycle);
      phase_request[p].window = window_t'(2);
      phase_request[p].flits = JOB_LEN_W'(job_flits(2));
      phase_wait_grant("joint revocation", cycle + FIRST_PLACEMENT, patch, engine);
      if (patch != p || phase_extra == 0)
        $fatal(1, "joint revocation: patch %0d placed with %0d extras", patch, phase_extra);
      placed[p] = cycle - 2;
      repeat (20) phase_quiet("joint revocation");
    end

    // the final jobs of the other patches arrive together with deadlines 10 cycles apart
    for (int k = 0; k < E; k++) begin
      deadline[k] = cycle + 700 + 10 * k;
      phase_request[E+k] = timed_job(deadline[k], 2, 1'b1);
      phase_request[E+k].valid = 1'b1;
    end
    decisions = 0;
    revoked = 0;
    first_revoke = -1;
    while (placed[E] < 0 || placed[E+1] < 0 || placed[E+2] < 0 || placed[E+3] < 0) begin
      if (cycle > deadline[E-1]) $fatal(1, "joint revocation: the final jobs were not placed");
      free_cycle("joint revocation");
      if (free_revoked != '0) begin
        decisions++;
        revoked += $countones(free_revoked);
        if (first_revoke < 0) first_revoke = cycle - 2;
      end
      if (free_patch >= E) begin
        placed[free_patch] = cycle - 1;
      end
    end
    if (decisions != 1 || revoked != E)
      $fatal(1, "joint revocation: %0d engines revoked in %0d decisions", revoked, decisions);
    latest = 0;
    for (int k = 0; k < E; k++) begin
      int record;
      record = placed[E+k] + charge(2, 0) + int'(WIND_DOWN);
      if (record > deadline[k])
        $fatal(1, "joint revocation: final job %0d can record at %0d, deadline %0d", k, record,
               deadline[k]);
      latest = later(latest, record - deadline[k]);
    end
    $display("joint revocation: %0d engines revoked in one decision at %0d, finals placed %0d to %0d after it, records %0d cycles before their deadlines at the least",
             revoked, first_revoke - deadline[0], placed[E] - first_revoke,
             placed[E+3] - first_revoke, -latest);
  endtask

  // An engine held past its reservation, stored (V3) or decoding (V2), takes no part: it does not
  // count as ending soon, so an urgent job revokes instead of waiting for it, and it takes no job
  // until it unloads.
  task automatic held_engine_phase();
    int patch;
    int engine;
    int held;
    int deadline;
    int placed_at;
    int revoked_at;
    int released_at;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(36);
    for (int p = 0; p < P; p++) begin
      weight[p] = iter_t'((p < E - 1) ? 30 : 0);
      period[p] = '0;
    end
    phase_idle = '0;
    phase_take = '1;

    // three engines run extras, and the last engine's job stays stored behind a held result
    for (int p = 0; p < E; p++) begin
      phase_request[p] = phase_job(cycle);
      phase_request[p].window = window_t'(2);
      phase_request[p].flits = JOB_LEN_W'(job_flits(2));
      phase_wait_grant("held engine", cycle + FIRST_PLACEMENT, patch, engine);
      if (patch != p || (p < E - 1) == (phase_extra == 0))
        $fatal(1, "held engine: patch %0d placed with %0d extras", patch, phase_extra);
      if (p == E - 1) held = engine;
      repeat (20) phase_quiet("held engine");
    end
    phase_stored[held] = 1'b1;

    // an unpredicted job falls urgent once the held engine's reservation has long ended
    deadline = cycle + 500;
    phase_request[E] = timed_job(deadline, 2, 1'b1);
    phase_request[E].valid = 1'b1;
    placed_at = -1;
    revoked_at = -1;
    while (placed_at < 0) begin
      if (cycle > deadline) $fatal(1, "held engine: the urgent job waited for the stored engine");
      free_cycle("held engine");
      if (free_revoked != '0) begin
        if (revoked_at >= 0 || free_revoked[held]) $fatal(1, "held engine: revocation %b", free_revoked);
        revoked_at = cycle - 2;
      end
      if (free_patch >= 0) begin
        if (free_patch != E || free_engine == held || revoked_at < 0)
          $fatal(1, "held engine: patch %0d placed on engine %0d", free_patch, free_engine);
        placed_at = cycle - 1;
        if (placed_at + charge(2, 0) + int'(WIND_DOWN) > deadline)
          $fatal(1, "held engine: the urgent job can record after its deadline");
      end
    end
    $display("held engine: stored engine %0d not counted, engine revoked %0d and job placed %0d cycles before the deadline",
             held, deadline - revoked_at, deadline - placed_at);

    // the stored job begins decoding and decodes long past its reservation, as do the other
    // engines: no job goes to an engine until it unloads, whatever waits
    phase_stored[held] = 1'b0;
    phase_decoding = '1;
    phase_request[E+1] = phase_job(cycle);
    phase_request[E+1].window = window_t'(2);
    phase_request[E+1].flits = JOB_LEN_W'(job_flits(2));
    repeat (300) begin
      free_cycle("decoding engine");
      if (free_patch >= 0) $fatal(1, "decoding engine: patch %0d placed on engine %0d", free_patch,
                                  free_engine);
    end
    released_at = cycle;
    phase_decoding[held] = 1'b0;
    if (phase_request[E+1].valid == 1'b0) $fatal(1, "decoding engine: the job was placed");
    phase_wait_grant("decoding engine", released_at + 3, patch, engine);
    if (patch != E + 1 || engine != held)
      $fatal(1, "decoding engine: patch %0d placed on engine %0d after the unload", patch, engine);
    phase_decoding = '0;
    $display("decoding engine: engine %0d took the waiting job %0d cycles after it began to unload",
             held, cycle - 2 - released_at);
  endtask

  // An engine that opens again with its job's flits still counted loses to an empty engine of
  // higher index. No flit drains in these phases, so the count stays up.
  task automatic occupancy_phase();
    int patch;
    int first;
    int engine;
    int placed_at;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(4);
    weight = '0;
    period = '0;
    phase_idle = '1;
    phase_take = '1;

    phase_request[0] = phase_job(cycle);
    phase_request[0].window = window_t'(2);
    phase_request[0].flits = JOB_LEN_W'(job_flits(2));
    phase_wait_grant("occupancy", cycle + FIRST_PLACEMENT, patch, first);
    placed_at = cycle - 2;
    if (patch != 0 || first != 0)
      $fatal(1, "occupancy: patch %0d placed on engine %0d, expected engine 0", patch, first);

    while (cycle < placed_at + charge(2, 0) - OVERLAP) phase_quiet("occupancy");
    phase_request[1] = phase_job(cycle);
    phase_request[1].window = window_t'(2);
    phase_request[1].flits = JOB_LEN_W'(job_flits(2));
    phase_wait_grant("occupancy", cycle + FIRST_PLACEMENT, patch, engine);
    if (patch != 1 || engine != 1) begin
      $fatal(1, "occupancy: patch %0d placed on engine %0d, expected engine 1 past engine 0 with %0d flits",
             patch, engine, job_flits(2));
    end
    $display("occupancy: engine 0 open with %0d flits counted, next job placed on engine %0d",
             job_flits(2), engine);
  endtask

  // The engines open with drawn flits left in their channels, and every engine opens before a
  // set of jobs asks, so the lowest occupancy picks the engines. Engine 0 never holds the lowest
  // count, so the first grant of a round always passes over it. Every third round two other
  // engines share the lowest count.
  localparam int CHOICE_ROUNDS = 9;
  localparam int RESIDUE_MAX = 19;

  task automatic occupancy_choice_phase(output int decided, output int tied_rounds);
    int patch;
    int engine;
    int base;
    int decided_before;
    int residue[E];
    int opened;
    int entry_cycle;

    phase_reset();
    guaranteed = iter_t'(4);
    maximum = iter_t'(4);
    weight = '0;
    period = '0;
    phase_idle = '1;
    phase_take = '1;
    phase_decoding = '0;
    for (int run = 0; run < RUNS; run++) for (int e = 0; e < E; e++) drains_owed[run][e] = 0;
    decided = 0;
    tied_rounds = 0;

    // one full window on every engine, in index order while every channel is empty
    entry_cycle = cycle;
    for (int e = 0; e < E; e++) phase_request[E + e] = phase_job(entry_cycle + e);
    for (int e = 0; e < E; e++) begin
      phase_wait_grant("occupancy choice", entry_cycle + FIRST_PLACEMENT + e * PLACEMENT_GAP,
                       patch, engine);
      if (engine != e)
        $fatal(1, "occupancy choice: fill job placed on engine %0d, expected %0d", engine, e);
    end

    for (int round = 0; round < CHOICE_ROUNDS; round++) begin
      bit tie;
      int low;
      int other;
      int swap;

      // residues: distinct counts, or two engines past engine 0 tied on the lowest
      tie = round % 3 == 2;
      if (tie) begin
        low = range(1, E - 1);
        other = range(1, E - 2);
        if (other >= low) other++;
        residue[low] = range(0, 3);
        residue[other] = residue[low];
        for (int e = 0; e < E; e++) begin
          if (e != low && e != other) residue[e] = range(residue[low] + 1, RESIDUE_MAX);
        end
        tied_rounds++;
      end else begin
        for (int e = 0; e < E; e++) residue[e] = e * 5 + range(0, 4);
        for (int e = E - 1; e > 0; e--) begin
          swap = range(0, e);
          low = residue[e];
          residue[e] = residue[swap];
          residue[swap] = low;
        end
        low = 0;
        for (int e = 1; e < E; e++) if (residue[e] < residue[low]) low = e;
        if (low == 0) begin
          swap = range(1, E - 1);
          low = residue[0];
          residue[0] = residue[swap];
          residue[swap] = low;
        end
      end

      // drain each channel down to its residue, then wait for every engine to open
      for (int run = 0; run < RUNS; run++) begin
        for (int e = 0; e < E; e++) begin
          if (choice_occupancy[run][e] < residue[e])
            $fatal(1, "occupancy choice: engine %0d holds %0d flits, fewer than %0d", e,
                   choice_occupancy[run][e], residue[e]);
          drains_owed[run][e] = choice_occupancy[run][e] - residue[e];
        end
      end
      opened = 0;
      for (int e = 0; e < E; e++) opened = later(opened, choice_reserved[0][e] - OVERLAP);
      forever begin
        int owed;
        owed = 0;
        for (int e = 0; e < E; e++) owed += drains_owed[0][e];
        if (cycle >= opened && owed == 0) break;
        phase_quiet("occupancy choice");
      end
      repeat (JOB_STAGES + 1) phase_quiet("occupancy choice");
      for (int e = 0; e < E; e++) begin
        if (choice_occupancy[0][e] != residue[e] || int'(occupancy[0][e]) != residue[e])
          $fatal(1, "occupancy choice: engine %0d opens with %0d flits, drawn %0d", e,
                 occupancy[0][e], residue[e]);
      end

      // one job for each engine, in deadline order, from the patches idle since two rounds
      base = (round % 2 == 0) ? 0 : E;
      decided_before = choice_decided[0];
      entry_cycle = cycle;
      for (int k = 0; k < E; k++) begin
        int window;
        window = range(2, 8);
        phase_request[base + k] = phase_job(entry_cycle + k);
        phase_request[base + k].window = window_t'(window);
        phase_request[base + k].flits = JOB_LEN_W'(job_flits(window));
      end
      for (int k = 0; k < E; k++) begin
        phase_wait_grant("occupancy choice", entry_cycle + FIRST_PLACEMENT + k * PLACEMENT_GAP,
                         patch, engine);
        if (patch != base + k)
          $fatal(1, "occupancy choice: patch %0d placed, expected patch %0d", patch, base + k);
      end
      if (choice_decided[0] == decided_before)
        $fatal(1, "occupancy choice: round %0d (residues %p) left every engine to the index",
               round, residue);
      decided += choice_decided[0] - decided_before;
    end
    $display("occupancy choice: %0d of %0d grants decided by occupancy in %0d rounds, %0d with a tie on the lowest",
             decided, CHOICE_ROUNDS * E, CHOICE_ROUNDS, tied_rounds);
  endtask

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
      window_rounds[p] = window_t'(RUN_WINDOW);
      period[p] = 16'(ROUND_PERIOD);
    end
    // one patch without prediction
    period[P-1] = '0;
    // The pass on every other patch. The heavy patches may add many extras, so that their long
    // reservations are still revoked, and the others a few. The counts leave the random stream
    // alone.
    for (int p = 0; p < P; p++) begin
      osd_enable[p] = p % 2 == 1;
      osd_extras[p] = iter_t'((p < P / 2) ? 32 : (seed + p) % 5);
    end
    flush = '0;
    phase_halt = '0;
    make_jobs();
    // the halt falls in the guaranteed part or after it, drawn apart from the random stream
    halt_delay = 40 + (seed * 97) % (charge(8, 0) + 21);
    halt_after_placement = seed % 2 == 0;
    directed_setup();
    for (int p = 0; p < P; p++) begin
      credit[p] = 0;
      job_end_valid[p] = 1'b0;
      predicted[p] = 1'b0;
      waiting[p] = 1'b0;
      ending[p] = 1'b0;
      end_round_at[p] = -1000;
      start_held[p] = 1'b0;
      restarted[p] = 1'b0;
      end_held[p] = 1'b0;
      first_kind[p] = 1'b0;
      for (int run = 0; run < RUNS; run++) begin
        next_job[run][p] = 0;
        outstanding[run][p] = 1'b0;
        granted_seen[run][p] = 1'b0;
        committed_at[run][p] = -1;
        commit_due[run][p] = -1;
        data_ready[run][p] = jobs[p][0].last_stamp + ((run == 0) ? 10 : FORM - 3);
      end
    end
    own_revocations = 0;
    own_in_guaranteed = 0;
    for (int p = 0; p < P; p++) engine_of_patch[p] = -1;
    for (int e = 0; e < E; e++) begin
      held_back_since[e] = -1;
      reserved_end[e] = 0;
      guaranteed_end[e] = 0;
      extras_of[e] = 0;
      osd_of[e] = 1'b0;
      for (int run = 0; run < RUNS; run++) begin
        engine_idle_from[run][e] = 0;
        engine_ending_from[run][e] = 0;
        engine_busy_from[run][e] = 0;
        engine_stored_from[run][e] = 0;
        engine_stored_until[run][e] = 0;
        drains_owed[run][e] = 0;
        drain_from[run][e] = 0;
        drain_history[run][e] = 0;
      end
    end
    grants = 0;
    extras_granted = 0;
    passes_granted = 0;
    passes_refused = 0;
    passes_with_extras = 0;
    passes_revoked = 0;
    revocations = 0;
    joint_revocations = 0;
    first_predictions = 0;
    held_starts = 0;
    pinned_limited = 0;
    first_limited = 0;
    own_limited = 0;
    end_ambiguous = 0;
    end_seen_at = -1000;
    last_grant = -1000;
    round_event = '0;
    end_events.sort() with (item.at);
    rule4_limited = 0;
    rule2_exact = 0;
    passed_exact = 0;
    late_placements = 0;
    flushes = 0;
    grant_open = 1'b0;
    choice_ties = 0;
    choice_by_occupancy = 0;
    for (int k = 0; k < SCHEDULERS; k++) begin
      choice_grants[k] = 0;
      choice_decided[k] = 0;
    end

    rst_n = 1'b0;
    cycle = 0;
    stamp = stamp_t'(stamp_of(0));
    for (int run = 0; run < RUNS; run++) drive_run(run);
    directed_drive();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    phase_take = '0;
    phase_stored = '0;
    phase_decoding = '0;
    phase_last_grant = -1000;
    for (int e = 0; e < E; e++) begin
      phase_starts[e] = 0;
      phase_store_from[e] = 0;
      phase_store_until[e] = 0;
    end

    // +choice_only plays the occupancy rounds alone, to show what they catch by themselves
    if ($test$plusargs("choice_only")) begin
      int tied_rounds;
      occupancy_choice_phase(choice_decided_directed, tied_rounds);
      $display("occupancy rounds alone: %0d grants decided by occupancy, no other check run",
               choice_decided_directed);
      $finish;
    end

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      stamp = stamp_t'(stamp_of(cycle));

      // The extras of last cycle's grant are on the sideband now. The grant is checked before
      // this cycle's flush and end round, which the scheduler only sees after the placement.
      if (grant_open) begin
        if (!control[0][grant_engine].start) $fatal(1, "no sideband start after a grant");
        check_grant(grant_cycle, grant_patch, grant_engine, pending_extra(grant_engine),
                    pending_osd(grant_engine));
        grant_open = 1'b0;
      end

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
          ending[p] = 1'b0;
          start_held[p] = 1'b0;
          restarted[p] = 1'b0;
          end_held[p] = 1'b0;
          credit[p] = 0;
          if (waiting[p]) entry_of[p] = jobs[p][j].last_stamp + FORM;
          flushes++;
        end
      end

      // at most one start or end round a cycle, and none of a patch being flushed
      round_event = '0;
      foreach (end_events[k]) begin
        if (end_events[k].at <= cycle && !flush[end_events[k].patch]) begin
          round_event.start = end_events[k].start;
          round_event.last_round = !end_events[k].start;
          round_event.patch = patch_t'(end_events[k].patch);
          round_event.stamp = stamp_t'(stamp_of(end_events[k].last_stamp));
          if (end_events[k].start) begin
            see_start_round(cycle, end_events[k].patch, end_events[k].last_stamp);
          end else begin
            see_end_round(cycle, end_events[k].patch, end_events[k].last_stamp);
          end
          end_events.delete(k);
          break;
        end
      end

      for (int run = 0; run < RUNS; run++) drive_run(run);
      if (cycle < DIRECTED_END) directed_drive();
      #0.5;
      if (cycle < DIRECTED_END) directed_check();

      // both runs decide alike
      if (grant[0].valid != grant[1].valid || (grant[0].valid && grant[0] != grant[1])) begin
        $fatal(1, "cycle %0d: grants differ between the runs: %p and %p", cycle, grant[0],
               grant[1]);
      end
      if (due[0] != due[1]) $fatal(1, "cycle %0d: job ends differ between the runs", cycle);
      if (control[0] != control[1]) begin
        $fatal(1, "cycle %0d: sidebands differ between the runs", cycle);
      end

      for (int run = 0; run < RUNS; run++) begin
        choice_step(run, $sformatf("run %0d", run), cycle, !rst_n, grant[run], request[run],
                    status[run], drain[run], control[run], occupancy[run]);
      end
      if (cycle < DIRECTED_END) begin
        choice_step(STALL_SCHEDULER, "stalled case", cycle, !rst_n, stall_grant, stall_request,
                    stall_status, '0, stall_control, stall_occupancy);
        choice_step(HALT_SCHEDULER, "halt case", cycle, !rst_n, halt_grant, halt_request,
                    halt_status, '0, halt_control, halt_occupancy);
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

      // A single revocation of an engine that holds back its own patch's final job is that
      // patch's, and every other one is made for waiting jobs. Such an engine must give up its
      // extras within a settling time for each engine.
      begin
        bit [E-1:0] revoked;
        int own;
        for (int e = 0; e < E; e++) revoked[e] = control[0][e].revoke;
        own = -1;
        if ($onehot(revoked)) begin
          for (int e = 0; e < E; e++) if (revoked[e] && holds_back_final(cycle - 1, e)) own = e;
        end
        if (own >= 0) own_revoke(cycle - 1, own);
        else if (revoked != '0) check_revokes(cycle - 1, revoked);
        for (int e = 0; e < E; e++) begin
          if (!holds_back_final(cycle, e)) begin
            held_back_since[e] = -1;
          end else if (held_back_since[e] < 0) begin
            held_back_since[e] = cycle;
          end else if (cycle - held_back_since[e] > OWN_RELEASE) begin
            $fatal(1, "cycle %0d: engine %0d keeps extras past its patch's final entry since %0d",
                   cycle, e, held_back_since[e]);
          end
        end
      end
      check_tags();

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

      for (int e = 0; e < E; e++) if (control[0][e].start) phase_starts[e]++;
      grant_seen   = grant;
      control_seen = control;
      @(posedge clk);
      #0.1;
      for (int run = 0; run < RUNS; run++) update_run(run);
      if (cycle < DIRECTED_END) directed_update();
      if (cycle == DIRECTED_END - 1) directed_finish();
    end

    // The engines report the starts of the last placements before the directed phases drive
    // them, so that neither run keeps a pending flag from the traffic. The jobs still waiting
    // are dropped, as the phases drop them.
    flush = '0;
    round_event = '0;
    repeat (TRAFFIC_TAIL) begin
      stamp = stamp_t'(stamp_of(cycle));
      if (grant_open) begin
        if (!control[0][grant_engine].start) $fatal(1, "no sideband start after a grant");
        check_grant(grant_cycle, grant_patch, grant_engine, pending_extra(grant_engine),
                    pending_osd(grant_engine));
        grant_open = 1'b0;
      end
      for (int run = 0; run < RUNS; run++) begin
        drive_run(run);
        request[run] = '0;
      end
      #0.5;
      if (grant[0].valid || grant[1].valid)
        $fatal(1, "cycle %0d: placement after the traffic", cycle);
      if (due[0] != due[1] || control[0] != control[1])
        $fatal(1, "cycle %0d: the runs differ after the traffic", cycle);
      for (int run = 0; run < RUNS; run++) begin
        choice_step(run, $sformatf("run %0d", run), cycle, !rst_n, grant[run], request[run],
                    status[run], drain[run], control[run], occupancy[run]);
      end
      for (int e = 0; e < E; e++) if (control[0][e].start) phase_starts[e]++;
      grant_seen   = grant;
      control_seen = control;
      @(posedge clk);
      #0.1;
      for (int run = 0; run < RUNS; run++) update_run(run);
      cycle++;
    end

    // the count still holds the drain events in the pipe, one per job stage
    for (int run = 0; run < RUNS; run++) begin
      for (int e = 0; e < E; e++) begin
        int in_pipe;
        in_pipe = $countones(drain_history[run][e] & ((32'd1 << CFG.job_stages) - 1));
        if (drains_owed[run][e] == 0 && int'(occupancy[run][e]) != in_pipe) begin
          $fatal(1, "run %0d engine %0d occupancy %0d with every flit drained, %0d in the pipe", run,
                 e, occupancy[run][e], in_pipe);
        end
      end
    end
    osd_enable = '0;
    osd_extras = '0;
    idle_phase();
    reset_phase();
    long_wait_phase();
    overdue_order_phase();
    stored_phase();
    begin
      int limited;
      int free;
      limited = 0;
      free = 0;
      for (int offset = -4; offset <= 4; offset++) halt_prediction_phase(offset, limited, free);
      if (limited == 0 || free == 0)
        $fatal(1, "halt prediction: %0d placements limited, %0d free", limited, free);
      $display("halt prediction: %0d placements limited, %0d free of it", limited, free);
    end
    aligned_final_phase();
    joint_revocation_phase();
    held_engine_phase();
    for (int offset = -2; offset <= 6; offset++) passing_prediction_phase(offset);
    $display("passing prediction: placements from 2 cycles before to 6 cycles after it checked");
    pinned_wrap_phase();
    begin
      int limited;
      int with_period;
      int without_period;
      limited = 0;
      first_job_phase(3, ROUND_PERIOD, 1'b1, limited);
      first_job_phase(8, ROUND_PERIOD, 1'b1, limited);
      first_job_phase(3, 0, 1'b0, limited);
      first_job_phase(2, SPAN_LIMIT - 1, 1'b1, limited);
      first_job_phase(2, SPAN_LIMIT, 1'b0, limited);
      first_job_phase(3, SPAN_LIMIT / 2, 1'b0, limited);
      if (limited != 3) $fatal(1, "first job: %0d of 3 placements limited", limited);
      start_while_ending_phase(ROUND_PERIOD, with_period);
      start_while_ending_phase(0, without_period);
      if (with_period >= without_period)
        $fatal(1, "start while ending: %0d extras with the held first job, %0d without", with_period,
               without_period);
      $display("first jobs: %0d of 3 placements limited at W 3 and 8 and a span of %0d, none with P_PERIOD 0 and spans of %0d and more; held start round: %0d extras where %0d without it",
               limited, SPAN_LIMIT - 1, SPAN_LIMIT, with_period, without_period);
    end
    own_extras_phases();
    own_limit_phases();
    own_edge_phases();
    end_at_placement_phases();
    restart_while_ending_phases();
    for (int offset = 0; offset <= 9; offset++) guaranteed_change_phase(offset);
    $display("ITER change: sent iterations match the charge around a placement");
    begin
      int old_setting;
      int new_setting;
      old_setting = 0;
      new_setting = 0;
      for (int offset = -1; offset <= 9; offset++) iter_extra_phase(offset, old_setting, new_setting);
      if (old_setting == 0 || new_setting == 0)
        $fatal(1, "ITER with extras: %0d jobs with the old setting, %0d with the new", old_setting,
               new_setting);
      $display("ITER with extras: %0d jobs charged with the old setting, %0d with the new",
               old_setting, new_setting);
    end

    pass_edges();
    occupancy_phase();
    begin
      int tied_rounds;
      occupancy_choice_phase(choice_decided_directed, tied_rounds);
    end

    $display("%0d grants, %0d with extras, %0d exact under rule 2, %0d of them after a prediction",
             grants, extras_granted, rule2_exact, passed_exact);
    $display("%0d limited by rule 4, %0d revocations (%0d decisions with more than one), %0d flushes",
             rule4_limited, revocations, joint_revocations, flushes);
    $display("%0d placements near a start or end round checked without rule 4", end_ambiguous);
    $display("%0d first jobs predicted, %0d of them from start rounds held behind a final job; rule 4 limited %0d placements at a first job and %0d at a passed prediction",
             first_predictions, held_starts, first_limited, pinned_limited);
    $display("%0d own extras revoked at an end round, %0d of them in the guaranteed part; %0d placements limited by their own final entry",
             own_revocations, own_in_guaranteed, own_limited);
    if (own_revocations == 0) $fatal(1, "no end round revoked the extras of its own patch");
    $display("engine choice checked on %0d, %0d, %0d and %0d grants, %0d on a tie, %0d past a fuller engine",
             choice_grants[0], choice_grants[1], choice_grants[STALL_SCHEDULER],
             choice_grants[HALT_SCHEDULER], choice_ties, choice_by_occupancy);
    if (flushes == 0) $fatal(1, "no flush");
    if (grants < 200) $fatal(1, "only %0d grants", grants);
    if (extras_granted == 0) $fatal(1, "no extra iteration was reserved");
    $display("%0d passes reserved, %0d of them with extras, %0d refused, %0d revoked",
             passes_granted, passes_with_extras, passes_refused, passes_revoked);
    if (passes_granted == 0 || passes_with_extras == 0 || passes_refused == 0 || passes_revoked == 0)
      $fatal(1, "the pass was not reserved, refused and revoked in the random run");
    if (rule2_exact == 0) $fatal(1, "no placement was checked exactly");
    if (rule4_limited == 0) $fatal(1, "rule 4 never limited the extras");
    if (revocations == 0) $fatal(1, "no revocation");
    $display("seed %0d: occupancy decided the engine of %0d of %0d grants, %0d of them in the directed rounds",
             seed, choice_decided[0] + choice_decided[STALL_SCHEDULER] +
             choice_decided[HALT_SCHEDULER], choice_grants[0] + choice_grants[STALL_SCHEDULER] +
             choice_grants[HALT_SCHEDULER], choice_decided_directed);
    if (choice_ties == 0 || choice_by_occupancy == 0)
      $fatal(1, "engine choice: %0d grants on a tie, %0d past a fuller engine", choice_ties,
             choice_by_occupancy);
    $display("PASS tb_fair_sched");
    $finish;
  end

endmodule
