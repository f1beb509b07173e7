`timescale 1ns / 100ps

module tb_fair_sched;
  import fbp_pkg::*;

  localparam fbp_cfg_t CFG = FBP_DEFAULT_CFG;
  localparam int unsigned P = CFG.patches;
  localparam int unsigned E = CFG.engines;
  localparam int unsigned OCCUPANCY_W = JOB_LEN_W + 2;
  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned FIXED = CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  stamp_t stamp;
  fbp_job_request_t [P-1:0] request;
  fbp_job_grant_t grant;
  logic [E-1:0] drain;
  fbp_engine_to_sched_t [E-1:0] engine_status;
  fbp_sched_to_engine_t [E-1:0] engine_control;
  iter_t guaranteed;
  iter_t maximum;
  iter_t [P-1:0] weight;
  logic [E-1:0][OCCUPANCY_W-1:0] occupancy;

  fbp_fair_sched #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .stamp_i     (stamp),
      .request_i   (request),
      .grant_o     (grant),
      .drain_i     (drain),
      .engine_i    (engine_status),
      .engine_o    (engine_control),
      .guaranteed_i(guaranteed),
      .maximum_i   (maximum),
      .weight_i    (weight),
      .occupancy_o (occupancy)
  );

  // reference state, written from the scheduling chapter
  int unsigned cycle;
  int unsigned seed;
  int unsigned grants;
  bit requests_on;
  int unsigned first_grant_cycle;
  int unsigned extras_granted;
  int reserved_until[E];
  bit pending[E];
  int model_occupancy[E];
  int credit[P];
  int valid_since[P];
  int drains_left[E];
  int busy_left[E];
  int stuck_engine;
  int stuck_grants;
  bit granted[P];
  int drain_due[E][$];
  int last_grant_patch;
  int last_grant_engine;
  int last_grant_cycle;
  int last_grant_window;
  int last_grant_deadline;
  bit last_grant_others;

  function automatic int slots(int window);
    return (window * 8 > int'(PIPE_DEPTH)) ? window * 8 : int'(PIPE_DEPTH);
  endfunction

  function automatic int charge(int window, int extra);
    return int'(FIXED) + (int'(guaranteed) + extra) * slots(window);
  endfunction

  function automatic int distance(stamp_t to, stamp_t from);
    return int'(signed'(16'(to - from)));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // the model and monitors keep their state in blocking assignments
  /* verilator lint_off BLKSEQ */

  // candidates as the scheduler's first stage saw them
  logic [P-1:0] candidates_now;
  logic [P-1:0] candidates_1;
  logic [P-1:0] candidates_2;
  logic [P-1:0] seen_before;

  always_comb begin
    for (int p = 0; p < P; p++) candidates_now[p] = request[p].valid;
  end

  // checks at every edge, against the state before it
  always @(posedge clk) begin
    seen_before = candidates_2;
    candidates_2 <= candidates_1;
    candidates_1 <= candidates_now;
    if (rst_n) begin
      for (int e = 0; e < E; e++) begin
        if (int'(occupancy[e]) != model_occupancy[e]) begin
          $fatal(1, "engine %0d occupancy %0d, expected %0d", e, occupancy[e], model_occupancy[e]);
        end
      end
      if (grant.valid) begin
        automatic int p = int'(grant.patch);
        automatic int e = int'(grant.engine);
        automatic int best_free_occupancy = 1 << 30;
        if (!request[p].valid || granted[p])
          $fatal(
              1,
              "grant to patch %0d without a request (valid %0d granted %0d drop_at %0d cycle %0d)",
              p,
              request[p].valid,
              granted[p],
              drop_at[p],
              cycle
          );
        if (pending[e] || int'(cycle) < reserved_until[e]) begin
          $fatal(1, "grant to engine %0d before its reservation ends", e);
        end
        for (int other = 0; other < E; other++) begin
          if (!pending[other] && int'(cycle) >= reserved_until[other] &&
              model_occupancy[other] < best_free_occupancy) begin
            best_free_occupancy = model_occupancy[other];
          end
        end
        if (model_occupancy[e] != best_free_occupancy) begin
          $fatal(1, "engine %0d chosen with occupancy %0d, lowest eligible %0d", e,
                 model_occupancy[e], best_free_occupancy);
        end
        // the scheduler chose from the requests it saw two cycles before the grant
        last_grant_others = 1'b0;
        for (int other = 0; other < P; other++) begin
          if (other != p && candidates_now[other]) last_grant_others = 1'b1;
          if (other != p && seen_before[other]) begin
            if (distance(request[other].deadline, request[p].deadline) < 0) begin
              $fatal(
                  1,
                  "patch %0d granted before patch %0d with an earlier deadline (%0d vs %0d, stamp %0d, since %0d)",
                  p, other, request[p].deadline, request[other].deadline, stamp,
                  valid_since[other]);
            end
          end
        end
        if (first_grant_cycle == 0) first_grant_cycle = cycle;
        if (e == stuck_engine) stuck_grants++;
        last_grant_patch = p;
        last_grant_engine = e;
        last_grant_cycle = cycle;
        last_grant_window = int'(request[p].window);
        last_grant_deadline = distance(request[p].deadline, stamp);
        granted[p] = 1'b1;
        pending[e] = 1'b1;
        candidates_1[p] <= 1'b0;
        candidates_2[p] <= 1'b0;
        model_occupancy[e] += int'(request[p].flits);
        drains_left[e] = int'(request[p].flits);
        grants++;
      end
      for (int e = 0; e < E; e++) begin
        while (drain_due[e].size() != 0 && drain_due[e][0] <= int'(cycle)) begin
          void'(drain_due[e].pop_front());
          model_occupancy[e]--;
        end
      end
    end
  end

  // the sideband start of the grant one cycle later carries the reserved extras
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < E; e++) begin
        if (engine_control[e].start) begin
          automatic int x = int'(engine_control[e].extra);
          automatic int p = last_grant_patch;
          automatic int available = credit[p] + int'(weight[p]);
          automatic int headroom = (maximum > guaranteed) ? int'(maximum) - int'(guaranteed) : 0;
          automatic int expected_x = 0;
          if (e != last_grant_engine || cycle != last_grant_cycle + 1) begin
            $fatal(1, "start on engine %0d without its grant", e);
          end
          if (engine_control[e].guaranteed != guaranteed) $fatal(1, "guaranteed budget wrong");
          if (available > int'(MAX_EXTRA)) available = int'(MAX_EXTRA);
          if (!last_grant_others) begin
            for (int count = 1; count <= int'(MAX_EXTRA); count++) begin
              if (count <= headroom && count <= available && charge(
                      last_grant_window, count
                  ) + int'(WIND_DOWN) <= last_grant_deadline) begin
                expected_x = count;
              end
            end
          end
          if (x != expected_x) begin
            $fatal(
                1,
                "patch %0d reserved %0d extras, expected %0d (deadline in %0d, window %0d, available %0d, others %0d, dut credit %0d)",
                p, x, expected_x, last_grant_deadline, last_grant_window, available,
                last_grant_others, dut.credit_q[p]);
          end
          credit[p] = available - x;
          reserved_until[e] = int'(cycle) - 1 + charge(last_grant_window, x);
          extras_granted += x;
          // a stuck engine never takes its job, so its job stays pending
          if (e != stuck_engine)
            busy_left[e] = $urandom_range(charge(last_grant_window, x) - 20, 10);
        end
      end
    end
  end

  // engine and channel behaviour
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < E; e++) begin
        automatic bit drained = (drains_left[e] > 0) && ($urandom_range(3) != 0);
        if (drained) drains_left[e]--;
        drain[e] <= drained;
        if (drained) drain_due[e].push_back(int'(cycle) + CFG.job_stages + 1);
        if (busy_left[e] > 0) begin
          busy_left[e]--;
          engine_status[e].idle <= 1'b0;
          pending[e] = 1'b0;
        end else begin
          engine_status[e].idle <= 1'b1;
        end
      end
    end
  end

  // request sources: a request drops at its grant, as the window manager's does
  int drop_at[P];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < P; p++) begin
        if (grant.valid && int'(grant.patch) == p) begin
          request[p].valid <= 1'b0;
          drop_at[p] = cycle + 3;
        end else if (granted[p] && cycle >= drop_at[p]) begin
          granted[p] = 1'b0;
        end else if (!granted[p] && !request[p].valid && requests_on && $urandom_range(
                400
            ) == 0) begin
          automatic int window = $urandom_range(8, 2);
          request[p].valid <= 1'b1;
          request[p].window <= window_t'(window);
          request[p].flits <= JOB_LEN_W'(job_flits(window));
          request[p].deadline <= stamp + stamp_t'($urandom_range(2400, 700));
          request[p].final_job <= 1'b0;
          valid_since[p] = cycle + 1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp <= stamp_t'(seed);
    else stamp <= stamp + 1'b1;
  end

  /* verilator lint_on BLKSEQ */

  task automatic reset_model();
    for (int e = 0; e < E; e++) begin
      reserved_until[e] = 0;
      pending[e] = 1'b0;
      model_occupancy[e] = 0;
      drains_left[e] = 0;
      busy_left[e] = 0;
      drain_due[e].delete();
    end
    for (int p = 0; p < P; p++) begin
      credit[p] = 0;
      granted[p] = 1'b0;
      drop_at[p] = -1;
      valid_since[p] = 0;
    end
    request = '0;
    drain   = '0;
    for (int e = 0; e < E; e++) engine_status[e] = '{idle: 1'b1, default: '0};
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    grants = 0;
    extras_granted = 0;
    requests_on = 1'b1;
    first_grant_cycle = 1;
    stuck_engine = -1;
    stuck_grants = 0;
    guaranteed = iter_t'(12);
    maximum = iter_t'(32);
    for (int p = 0; p < P; p++) weight[p] = iter_t'($urandom_range(6));
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;

    repeat (60_000) @(posedge clk);

    // reset in mid-traffic, then traffic again from the first cycle
    #0.1 rst_n = 1'b0;
    reset_model();
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    guaranteed = iter_t'(4);
    maximum = iter_t'(12);
    repeat (60_000) @(posedge clk);

    // an engine idle for longer than half the stamp range is still free
    requests_on = 1'b0;
    repeat (40_000) @(posedge clk);
    first_grant_cycle = 0;
    begin
      int unsigned raised;
      raised = cycle;
      requests_on = 1'b1;
      while (first_grant_cycle == 0 && cycle < raised + 5_000) @(posedge clk);
      if (first_grant_cycle == 0 || first_grant_cycle > raised + 1_000) begin
        $fatal(1, "no grant after a long idle spell (raised %0d, granted %0d)", raised,
               first_grant_cycle);
      end
    end
    repeat (2_000) @(posedge clk);

    // an engine that never starts its job gets no second one
    stuck_engine = 0;
    stuck_grants = 0;
    repeat (20_000) @(posedge clk);
    if (stuck_grants > 1) $fatal(1, "a stuck engine got %0d jobs", stuck_grants);
    stuck_engine = -1;

    if (grants < 200) $fatal(1, "only %0d grants", grants);
    if (extras_granted == 0) $fatal(1, "no extra iteration was ever reserved");
    $display("fair_sched: %0d grants, %0d extra iterations reserved", grants, extras_granted);
    $display("PASS tb_fair_sched");
    $finish;
  end

endmodule
