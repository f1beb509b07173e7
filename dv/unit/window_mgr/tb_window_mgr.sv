module tb_window_mgr;

  import fbp_pkg::*;

  localparam fbp_cfg_t CFG = FBP_DEFAULT_CFG;
  localparam int Patches = CFG.patches;
  localparam int Engines = CFG.engines;
  localparam int MaxFlits = MAX_JOB_FLITS;
  localparam int DecisionW = MAX_WINDOW * MECHS_PER_ROUND;
  localparam int WatchdogCycles = 400000;
  localparam int HistoryRounds = HISTORY_ROUNDS;

  typedef struct packed {
    logic [DETS_PER_ROUND-1:0] detectors;
    logic [DETS_PER_ROUND-1:0] enables;
    round_t                    round;
    fbp_slot_tag_t             tag;
    stamp_t                    stamp;
    logic                      start;
    logic                      last_round;
  } round_rec_t;

  typedef struct packed {
    logic [MaxFlits*FLIT_W-1:0] data;
    logic [31:0]                grant_cycle;
    logic [7:0]                 flits;
    engine_t                    engine;
    patch_t                     patch;
  } packet_t;

  typedef struct packed {
    logic [31:0]          ready_cycle;
    patch_t               patch;
    epoch_t               epoch;
    round_t               start;
    window_t              rounds;
    logic                 final_job;
    logic [DecisionW-1:0] decisions;
  } result_t;

  typedef struct packed {
    window_t len;
    window_t rounds;
    logic    final_job;
    round_t  start;
    logic [2:0] history;
  } job_log_t;

  // clock, reset and the unit
  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  logic                            det_valid_i;
  logic                            det_ready_o;
  fbp_det_round_t                  det_round_i;
  window_t          [ Patches-1:0] patch_window_i;
  window_t          [ Patches-1:0] patch_commit_i;
  logic             [ Patches-1:0] patch_halt_i;
  logic             [ Patches-1:0] flush_i;
  fbp_job_request_t [ Patches-1:0] request_o;
  fbp_job_grant_t                  grant_i;
  logic             [ Engines-1:0] job_valid_o;
  logic             [ Engines-1:0] job_ready_i;
  fbp_job_flit_t    [ Engines-1:0] job_flit_o;
  logic                            commit_valid_i;
  logic                            commit_ready_o;
  fbp_result_flit_t                commit_flit_i;
  epoch_t           [ Patches-1:0] epoch_o;
  logic             [ Patches-1:0] packet_busy_o;
  logic             [ Patches-1:0] final_done_o;
  logic             [ Patches-1:0] outstanding_o;
  logic             [PROFILES-1:0] slot_busy_o;
  fbp_fault_event_t                fault_o;
  logic             [ Patches-1:0] count_job_o;

  fbp_window_mgr #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .det_valid_i   (det_valid_i),
      .det_ready_o   (det_ready_o),
      .det_round_i   (det_round_i),
      .patch_window_i(patch_window_i),
      .patch_commit_i(patch_commit_i),
      .patch_halt_i  (patch_halt_i),
      .flush_i       (flush_i),
      .request_o     (request_o),
      .grant_i       (grant_i),
      .job_valid_o   (job_valid_o),
      .job_ready_i   (job_ready_i),
      .job_flit_o    (job_flit_o),
      .commit_valid_i(commit_valid_i),
      .commit_ready_o(commit_ready_o),
      .commit_flit_i (commit_flit_i),
      .epoch_o       (epoch_o),
      .packet_busy_o (packet_busy_o),
      .final_done_o  (final_done_o),
      .outstanding_o (outstanding_o),
      .slot_busy_o   (slot_busy_o),
      .fault_o       (fault_o),
      .count_job_o   (count_job_o)
  );

  // the model helpers pass whole records and read only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  // random source
  int unsigned rand_state;

  function automatic int unsigned rnd();
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return rand_state;
  endfunction

  function automatic int below(int limit);
    return int'(rnd() % unsigned'(limit));
  endfunction

  // model state
  round_rec_t stored[Patches][$];
  logic [MECHS_PER_ROUND-1:0] history[Patches][$];
  int epoch_model[Patches];
  bit outstanding[Patches];
  bit halted[Patches];
  job_log_t job_log[Patches][$];

  // stimulus state
  round_rec_t pending_rounds[Patches][$];
  int round_gap[Patches];
  int gap_max[Patches];
  int send_percent;
  round_t next_round[Patches];
  bit hold_grants[Patches];
  int request_age[Patches];
  int grant_delay[Patches];
  int result_delay_max[Patches];
  int ready_percent;
  bit hold_ready[Engines];
  fbp_job_grant_t manual_grant;
  bit manual_grants;

  packet_t expected_packets[Engines][$];
  int flit_index[Engines];
  int first_delay[Engines];
  int last_delay[Engines];
  result_t results[$];
  bit result_active;
  result_t result_now;
  int result_flit;

  bit expect_final_done[Patches];
  bit expect_count_job[Patches];
  bit expect_fault;
  patch_t expect_fault_patch;
  bit possible_prev[Patches][4];
  logic [PROFILES-1:0] busy_prev[3];
  int faults_seen[Patches];
  int cycle;
  int flits_checked;
  int commits_seen;
  bit checks_on;
  bit first_cycle_round;

  // job rule of the specification
  function automatic bit next_job(int p, output int len, output int rounds, output bit final_job);
    int current;
    bit ended;
    current = stored[p].size();
    ended   = 1'b0;
    for (int i = 0; i < stored[p].size(); i++) begin
      if (stored[p][i].last_round) begin
        current = i + 1;
        ended   = 1'b1;
        break;
      end
    end
    final_job = 1'b0;
    len = 0;
    rounds = 0;
    if (ended && current <= int'(patch_window_i[p])) begin
      final_job = 1'b1;
      len = current;
      rounds = current;
      return 1'b1;
    end
    if (current >= int'(patch_window_i[p])) begin
      len = int'(patch_window_i[p]);
      rounds = int'(patch_commit_i[p]);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit job_possible(int p);
    int len, rounds;
    bit final_job;
    if (outstanding[p] || halted[p]) return 1'b0;
    return next_job(p, len, rounds, final_job);
  endfunction

  // expected packet from the layout of the specification
  function automatic packet_t build_packet(int p, engine_t engine, output job_log_t entry);
    packet_t packet;
    fbp_job_header_t header;
    fbp_job_tags_t tags;
    logic [MAX_WINDOW*DETS_PER_ROUND-1:0] syndrome;
    logic [MAX_WINDOW*DETS_PER_ROUND-1:0] enables;
    logic [HISTORY_FLITS*FLIT_W-1:0] past;
    int len, rounds, sections, f, have;
    bit final_job;
    if (!next_job(p, len, rounds, final_job)) $fatal(1, "grant for patch %0d without a job", p);
    header = '0;
    header.patch = patch_t'(p);
    header.epoch = epoch_t'(epoch_model[p]);
    header.window_start = stored[p][0].round;
    header.window_rounds = window_t'(len);
    header.commit_rounds = window_t'(rounds);
    header.final_job = final_job;
    header.deadline = stored[p][len-1].stamp + 16'd2400;
    tags = '0;
    syndrome = '0;
    enables = '0;
    for (int k = 0; k < len; k++) begin
      tags.tags[k] = stored[p][k].tag;
      syndrome[k*DETS_PER_ROUND+:DETS_PER_ROUND] = stored[p][k].detectors;
      enables[k*DETS_PER_ROUND+:DETS_PER_ROUND] = stored[p][k].enables;
    end
    past = '0;
    if ($test$plusargs("debug"))
      $display("grant patch %0d len %0d history %0d", p, len, history[p].size());
    have = history[p].size();
    for (int h = 0; h < HistoryRounds; h++) begin
      int index;
      index = have - HistoryRounds + h;
      if (index >= 0) past[h*MECHS_PER_ROUND+:MECHS_PER_ROUND] = history[p][index];
    end
    sections = (len * DETS_PER_ROUND + FLIT_W - 1) / FLIT_W;
    packet = '0;
    packet.patch = patch_t'(p);
    packet.engine = engine;
    packet.data[0+:FLIT_W] = header;
    packet.data[FLIT_W+:FLIT_W] = tags;
    f = 2;
    for (int i = 0; i < sections; i++) begin
      packet.data[f*FLIT_W+:FLIT_W] = syndrome[i*FLIT_W+:FLIT_W];
      f++;
    end
    for (int i = 0; i < sections; i++) begin
      packet.data[f*FLIT_W+:FLIT_W] = enables[i*FLIT_W+:FLIT_W];
      f++;
    end
    for (int i = 0; i < HISTORY_FLITS; i++) begin
      packet.data[f*FLIT_W+:FLIT_W] = past[i*FLIT_W+:FLIT_W];
      f++;
    end
    packet.flits = 8'(f);
    if (f != int'(job_flits(len))) $fatal(1, "model packet length %0d", f);
    if (request_o[p].deadline != header.deadline || request_o[p].final_job != final_job ||
        int'(request_o[p].window) != len ||
        int'(request_o[p].flits) != f) begin
      $fatal(1, "patch %0d request %p, expected deadline %h final %0d flits %0d", p, request_o[p],
             header.deadline, final_job, f);
    end
    entry = '{
        len: window_t'(len),
        rounds: window_t'(rounds),
        final_job: final_job,
        start: header.window_start,
        history: 3'(have > HISTORY_ROUNDS ? HISTORY_ROUNDS : have)
    };
    return packet;
  endfunction

  function automatic logic [FLIT_W-1:0] result_data(result_t result, int index);
    fbp_result_header_t header;
    if (index == 0) begin
      header = '0;
      header.patch = result.patch;
      header.epoch = result.epoch;
      header.window_start = result.start;
      header.commit_rounds = result.rounds;
      header.final_job = result.final_job;
      header.converged = 1'b1;
      return header;
    end
    return result.decisions[(index-1)*FLIT_W+:FLIT_W];
  endfunction

  function automatic int result_flits(result_t result);
    return 1 + (int'(result.rounds) * MECHS_PER_ROUND + FLIT_W - 1) / FLIT_W;
  endfunction

  function automatic logic [PROFILES-1:0] model_slot_busy();
    logic [PROFILES-1:0] busy;
    busy = '0;
    for (int p = 0; p < Patches; p++) begin
      foreach (stored[p][i]) busy[stored[p][i].tag.profile] = 1'b1;
    end
    return busy;
  endfunction

  // checks against the model, then model update, on every edge
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog at cycle %0d", cycle);
    if (rst_ni && checks_on) begin
      check_outputs();
      update_model();
    end
  end

  task automatic check_outputs();
    logic [PROFILES-1:0] busy_now;
    for (int p = 0; p < Patches; p++) begin
      bit busy;
      bit possible;
      busy = 1'b0;
      for (int e = 0; e < Engines; e++) begin
        foreach (expected_packets[e][i]) if (int'(expected_packets[e][i].patch) == p) busy = 1'b1;
      end
      if (packet_busy_o[p] != busy) $fatal(1, "patch %0d packet_busy %0d", p, packet_busy_o[p]);
      if (int'(epoch_o[p]) != epoch_model[p] % 256) $fatal(1, "patch %0d epoch %0d", p, epoch_o[p]);
      if (final_done_o[p] != expect_final_done[p]) $fatal(1, "patch %0d final_done", p);
      if (outstanding_o[p] != outstanding[p])
        $fatal(1, "patch %0d outstanding %0d", p, outstanding_o[p]);
      if (count_job_o[p] != expect_count_job[p]) $fatal(1, "patch %0d count_job", p);
      possible = job_possible(p);
      if (request_o[p].valid && !possible) $fatal(1, "patch %0d request without a job", p);
      if (possible && possible_prev[p][0] && possible_prev[p][1] && possible_prev[p][2] &&
          !request_o[p].valid) begin
        $fatal(1, "patch %0d job not requested", p);
      end
      possible_prev[p][2]  = possible_prev[p][1];
      possible_prev[p][1]  = possible_prev[p][0];
      possible_prev[p][0]  = possible;
      expect_final_done[p] = 1'b0;
      expect_count_job[p]  = 1'b0;
    end
    if (fault_o.valid != expect_fault ||
        (expect_fault && (fault_o.patch != expect_fault_patch || fault_o.cause != FAULT_DET_FULL))) begin
      $fatal(1, "fault %p, expected %0d for patch %0d", fault_o, expect_fault, expect_fault_patch);
    end
    expect_fault = 1'b0;
    busy_now = model_slot_busy();
    // a slot reads busy from the cycle after its round is stored, with no gap behind the former
    if ((busy_now & ~slot_busy_o) != '0) begin
      $fatal(1, "slot_busy %b misses stored rounds %b", slot_busy_o, busy_now);
    end
    if (busy_prev[0] == busy_now && busy_prev[1] == busy_now && busy_prev[2] == busy_now &&
        slot_busy_o != busy_now) begin
      $fatal(1, "slot_busy %b, expected %b", slot_busy_o, busy_now);
    end
    busy_prev[2] = busy_prev[1];
    busy_prev[1] = busy_prev[0];
    busy_prev[0] = busy_now;
    if (!det_ready_o || !commit_ready_o) $fatal(1, "ready low out of reset");
  endtask

  task automatic update_model();
    int p;
    // formed round
    if (det_valid_i && det_ready_o) begin
      round_rec_t rec;
      p = int'(det_round_i.patch);
      rec = '{
          detectors: det_round_i.detectors,
          enables: det_round_i.enables,
          round: det_round_i.round,
          tag: '{
              profile: det_round_i.profile,
              phase: det_round_i.phase,
              since_start: det_round_i.since_start,
              since_swap: det_round_i.since_swap
          },
          stamp: det_round_i.stamp,
          start: det_round_i.start,
          last_round: det_round_i.last_round
      };
      if (!halted[p]) begin
        if (stored[p].size() == DET_SLOTS) begin
          expect_fault = 1'b1;
          expect_fault_patch = patch_t'(p);
          faults_seen[p]++;
        end else begin
          stored[p].push_back(rec);
        end
      end
    end

    // grant
    if (grant_i.valid) begin
      packet_t  packet;
      job_log_t entry;
      p = int'(grant_i.patch);
      if (!request_o[p].valid) $fatal(1, "testbench granted an idle request");
      packet = build_packet(p, grant_i.engine, entry);
      packet.grant_cycle = 32'(cycle);
      expected_packets[int'(grant_i.engine)].push_back(packet);
      job_log[p].push_back(entry);
      outstanding[p] = 1'b1;
      expect_count_job[p] = 1'b1;
      request_age[p] = 0;
      grant_delay[p] = below(12);
    end
    for (int q = 0; q < Patches; q++) begin
      if (request_o[q].valid) request_age[q]++;
    end

    // job flits, one stream per engine
    for (int e = 0; e < Engines; e++) begin
      if (job_valid_o[e] && job_ready_i[e]) begin
        packet_t packet;
        if (expected_packets[e].size() == 0) $fatal(1, "engine %0d flit without a grant", e);
        packet = expected_packets[e][0];
        if (job_flit_o[e].data != packet.data[flit_index[e]*FLIT_W+:FLIT_W] ||
            job_flit_o[e].dest != packet.engine ||
            job_flit_o[e].last != (flit_index[e] == int'(packet.flits) - 1)) begin
          $fatal(1, "engine %0d patch %0d flit %0d: %h last %0d dest %0d, expected %h", e,
                 packet.patch, flit_index[e], job_flit_o[e].data, job_flit_o[e].last,
                 job_flit_o[e].dest, packet.data[flit_index[e]*FLIT_W+:FLIT_W]);
        end
        if (flit_index[e] == 0) first_delay[e] = cycle - int'(packet.grant_cycle);
        flit_index[e]++;
        flits_checked++;
        if (job_flit_o[e].last) begin
          job_log_t entry;
          result_t  result;
          last_delay[e] = cycle - int'(packet.grant_cycle);
          void'(expected_packets[e].pop_front());
          flit_index[e] = 0;
          p = int'(packet.patch);
          entry = job_log[p][job_log[p].size()-1];
          if (!halted[p]) begin
            result.ready_cycle = 32'(cycle + 1 + below(result_delay_max[p] + 1));
            result.patch = packet.patch;
            result.epoch = epoch_t'(epoch_model[p]);
            result.start = entry.start;
            result.rounds = entry.rounds;
            result.final_job = entry.final_job;
            result.decisions = '0;
            for (int i = 0; i < int'(entry.rounds) * MECHS_PER_ROUND / 32; i++) begin
              result.decisions[i*32+:32] = rnd();
            end
            results.push_back(result);
          end
        end
      end
    end

    // result decisions
    if (commit_valid_i && commit_ready_o) begin
      if (commit_flit_i.data != result_data(result_now, result_flit)) $fatal(1, "testbench result");
      result_flit++;
      if (commit_flit_i.last) begin
        p = int'(result_now.patch);
        for (int s = 0; s < int'(result_now.rounds); s++) begin
          void'(stored[p].pop_front());
          history[p].push_back(result_now.decisions[s*MECHS_PER_ROUND+:MECHS_PER_ROUND]);
          if (history[p].size() > HISTORY_ROUNDS) void'(history[p].pop_front());
        end
        if (result_now.final_job) begin
          history[p].delete();
          expect_final_done[p] = 1'b1;
        end
        outstanding[p] = 1'b0;
        result_active  = 1'b0;
        commits_seen++;
      end
    end

    // flush
    for (int q = 0; q < Patches; q++) begin
      if (flush_i[q]) begin
        stored[q].delete();
        history[q].delete();
        outstanding[q] = 1'b0;
        epoch_model[q]++;
      end
    end
  endtask

  // the drivers set inputs with blocking assignments just after the falling edge, half a cycle
  // before the edge that samples them
  /* verilator lint_off BLKSEQ */

  // drivers act just after the falling edge, behind the test sequences
  always @(negedge clk_i) begin
    #1;
    if (!first_cycle_round) begin
      det_valid_i = 1'b0;
      det_round_i = 'x;
      if (rst_ni && below(100) < send_percent) begin
        automatic int start = below(Patches);
        for (int i = 0; i < Patches; i++) begin
          automatic int p = (start + i) % Patches;
          if (round_gap[p] == 0 && pending_rounds[p].size() != 0) begin
            drive_round(p, pending_rounds[p].pop_front());
            round_gap[p] = below(gap_max[p] + 1);
            break;
          end
        end
      end
      for (int p = 0; p < Patches; p++) if (round_gap[p] != 0) round_gap[p]--;
    end
  end

  task automatic drive_round(int p, round_rec_t rec);
    det_valid_i = 1'b1;
    det_round_i = '{
        patch: patch_t'(p),
        round: rec.round,
        start: rec.start,
        last_round: rec.last_round,
        stamp: rec.stamp,
        profile: rec.tag.profile,
        phase: rec.tag.phase,
        since_start: rec.tag.since_start,
        since_swap: rec.tag.since_swap,
        detectors: rec.detectors,
        enables: rec.enables
    };
  endtask

  function automatic int queued_packets();
    int total = 0;
    for (int e = 0; e < Engines; e++) total += expected_packets[e].size();
    return total;
  endfunction

  // Scheduler. An engine is granted once its packet is out, as the scheduler's stored rule
  // gives, except that one grant in ten may queue behind a packet still under way.
  always @(negedge clk_i) begin
    #1;
    grant_i = '0;
    if (manual_grants) begin
      grant_i = manual_grant;
      manual_grant = '0;
    end else if (rst_ni && checks_on && queued_packets() < Engines) begin
      automatic int start = below(Patches);
      automatic int engine = below(Engines);
      automatic bit queue_behind = below(10) == 0;
      for (int k = 0; k < Engines && !queue_behind; k++) begin
        if (expected_packets[(engine+k)%Engines].size() == 0) begin
          engine = (engine + k) % Engines;
          break;
        end
      end
      for (int i = 0; i < Patches; i++) begin
        automatic int p = (start + i) % Patches;
        if (request_o[p].valid && !hold_grants[p] && request_age[p] >= grant_delay[p]) begin
          grant_i = '{valid: 1'b1, patch: patch_t'(p), engine: engine_t'(engine)};
          break;
        end
      end
    end
    for (int e = 0; e < Engines; e++) job_ready_i[e] = !hold_ready[e] && below(100) < ready_percent;
  end

  // engines and commit unit
  always @(negedge clk_i) begin
    #1;
    commit_valid_i = 1'b0;
    commit_flit_i  = 'x;
    if (rst_ni && checks_on) begin
      if (!result_active && results.size() != 0) begin
        automatic int pick = below(results.size());
        if (int'(results[pick].ready_cycle) <= cycle) begin
          result_now = results[pick];
          results.delete(pick);
          result_active = 1'b1;
          result_flit   = 0;
        end
      end
      if (result_active && below(100) < 80) begin
        commit_valid_i = 1'b1;
        commit_flit_i = '{
            source: '0,
            last: result_flit == result_flits(result_now) - 1,
            data: result_data(result_now, result_flit)
        };
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // stimulus helpers
  function automatic round_rec_t make_round(int p, bit start, bit last_round);
    round_rec_t rec;
    rec.detectors = {rnd(), rnd(), rnd()};
    rec.enables = {rnd(), rnd(), rnd()};
    rec.round = next_round[p];
    rec.tag = fbp_slot_tag_t'(rnd());
    rec.stamp = stamp_t'(rnd());
    rec.start = start;
    rec.last_round = last_round;
    next_round[p] = next_round[p] + 1'b1;
    return rec;
  endfunction

  task automatic queue_experiment(int p, int len, bit ends);
    next_round[p] = round_t'(rnd());
    for (int i = 0; i < len; i++) begin
      pending_rounds[p].push_back(make_round(p, i == 0, ends && i == len - 1));
    end
  endtask

  task automatic clear_all();
    for (int p = 0; p < Patches; p++) begin
      stored[p].delete();
      history[p].delete();
      pending_rounds[p].delete();
      job_log[p].delete();
      epoch_model[p] = 0;
      outstanding[p] = 1'b0;
      halted[p] = 1'b0;
      hold_grants[p] = 1'b0;
      request_age[p] = 0;
      grant_delay[p] = 0;
      round_gap[p] = 0;
      result_delay_max[p] = 60;
      gap_max[p] = 300;
      expect_final_done[p] = 1'b0;
      expect_count_job[p] = 1'b0;
      faults_seen[p] = 0;
      for (int i = 0; i < 4; i++) possible_prev[p][i] = 1'b0;
      patch_halt_i[p] = 1'b0;
      flush_i[p] = 1'b0;
      patch_window_i[p] = 4'd8;
      patch_commit_i[p] = 4'd4;
    end
    for (int i = 0; i < 3; i++) busy_prev[i] = '0;
    for (int e = 0; e < Engines; e++) begin
      expected_packets[e].delete();
      flit_index[e]  = 0;
      first_delay[e] = -1;
      last_delay[e]  = -1;
      hold_ready[e]  = 1'b0;
    end
    manual_grants = 1'b0;
    manual_grant  = '0;
    flits_checked = 0;
    commits_seen  = 0;
    results.delete();
    result_active = 1'b0;
    expect_fault  = 1'b0;
    send_percent  = 60;
    ready_percent = 70;
  endtask

  task automatic reset_unit();
    @(negedge clk_i);
    checks_on = 1'b0;
    rst_ni = 1'b0;
    clear_all();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    checks_on = 1'b1;
  endtask

  task automatic set_window(int p, int window, int depth);
    patch_window_i[p] = window_t'(window);
    patch_commit_i[p] = window_t'(depth);
  endtask

  function automatic bit quiet();
    if (queued_packets() != 0 || results.size() != 0 || result_active) return 1'b0;
    for (int p = 0; p < Patches; p++) begin
      if (pending_rounds[p].size() != 0 || outstanding[p]) return 1'b0;
      if (job_possible(p) && !hold_grants[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string name, int limit);
    int idle;
    idle = 0;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk_i);
      idle = quiet() ? idle + 1 : 0;
      if (idle == 20) return;
    end
    for (int p = 0; p < Patches; p++) begin
      $display("patch %0d pending %0d stored %0d outstanding %0d possible %0d request %0d busy %0d",
               p, pending_rounds[p].size(), stored[p].size(), outstanding[p], job_possible(p),
               request_o[p].valid, packet_busy_o[p]);
    end
    $display("packets %0d results %0d active %0d", queued_packets(), results.size(), result_active);
    $fatal(1, "%s did not drain in %0d cycles", name, limit);
  endtask

  task automatic halt_and_flush(int p);
    @(negedge clk_i);
    patch_halt_i[p] = 1'b1;
    halted[p] = 1'b1;
    for (int i = results.size() - 1; i >= 0; i--) begin
      if (int'(results[i].patch) == p) results.delete(i);
    end
    for (int i = 0; i < 2000; i++) begin
      if (!packet_busy_o[p] && !(result_active && int'(result_now.patch) == p)) break;
      @(negedge clk_i);
    end
    if (packet_busy_o[p]) $fatal(1, "patch %0d packet never finished", p);
    flush_i[p] = 1'b1;
    @(negedge clk_i);
    flush_i[p] = 1'b0;
    repeat (2) @(negedge clk_i);
    patch_halt_i[p] = 1'b0;
    halted[p] = 1'b0;
  endtask

  task automatic expect_no_faults();
    for (int p = 0; p < Patches; p++) if (faults_seen[p] != 0) $fatal(1, "fault on patch %0d", p);
  endtask

  function automatic int count_final(int p);
    int finals = 0;
    foreach (job_log[p][i]) if (job_log[p][i].final_job) finals++;
    return finals;
  endfunction

  // named tests
  task automatic test_first_windows();
    reset_unit();
    set_window(0, 8, 4);
    gap_max[0]   = 0;
    send_percent = 100;
    queue_experiment(0, 7, 1'b0);
    repeat (60) @(negedge clk_i);
    if (request_o[0].valid || job_log[0].size() != 0) $fatal(1, "job before W rounds");
    pending_rounds[0].push_back(make_round(0, 1'b0, 1'b1));
    repeat (8) @(negedge clk_i);
    if (job_log[0].size() != 1 || job_log[0][0].final_job != 1'b1 || job_log[0][0].len != 8) begin
      $fatal(1, "first window of eight rounds missing");
    end
    send_percent = 50;
    gap_max[0]   = 300;
    for (int p = 0; p < Patches; p++) begin
      int window = 2 + below(7);
      if (p != 0) set_window(p, window, 1 + below(window - 1));
      queue_experiment(p, 1 + below(30), 1'b1);
    end
    drain("first_windows", 40000);
    for (int p = 1; p < Patches; p++) begin
      if (job_log[p].size() == 0 || count_final(p) != 1) $fatal(1, "patch %0d jobs", p);
    end
    expect_no_faults();
    $display("test first_windows done, %0d flits checked, %0d results committed", flits_checked,
             commits_seen);
  endtask

  task automatic expect_final_shape(int p, int normals, int final_len);
    if (job_log[p].size() != normals + 1) begin
      $fatal(1, "patch %0d has %0d jobs, expected %0d", p, job_log[p].size(), normals + 1);
    end
    for (int i = 0; i < normals; i++) begin
      if (job_log[p][i].final_job || job_log[p][i].len != patch_window_i[p]) begin
        $fatal(1, "patch %0d job %0d not a normal window", p, i);
      end
    end
    if (!job_log[p][normals].final_job || int'(job_log[p][normals].len) != final_len) begin
      $fatal(1, "patch %0d final job of %0d rounds", p, job_log[p][normals].len);
    end
  endtask

  task automatic test_r2_final_flush();
    reset_unit();
    set_window(0, 2, 1);
    set_window(1, 8, 4);
    set_window(2, 8, 4);
    set_window(3, 2, 1);
    for (int p = 0; p < 4; p++) begin
      hold_grants[p] = 1'b1;
      gap_max[p] = 10;
    end
    queue_experiment(0, 7, 1'b1);
    queue_experiment(1, 14, 1'b1);
    queue_experiment(2, 5, 1'b1);
    queue_experiment(3, 1, 1'b1);
    for (int i = 0; i < 20000; i++) begin
      if (pending_rounds[0].size() + pending_rounds[1].size() + pending_rounds[2].size() == 0)
        break;
      @(negedge clk_i);
    end
    repeat (10) @(negedge clk_i);
    for (int p = 0; p < 4; p++) hold_grants[p] = 1'b0;
    drain("r2_final_flush", 20000);
    expect_final_shape(0, 5, 2);
    expect_final_shape(1, 2, 6);
    expect_final_shape(2, 0, 5);
    expect_final_shape(3, 0, 1);

    // a slow job lets the end round arrive behind it
    for (int p = 0; p < 2; p++) job_log[p].delete();
    result_delay_max[0] = 400;
    result_delay_max[1] = 900;
    gap_max[0] = 40;
    gap_max[1] = 600;
    queue_experiment(0, 9, 1'b1);
    queue_experiment(1, 21, 1'b1);
    drain("r2_final_flush slow", 60000);
    for (int p = 0; p < 2; p++) begin
      int last = job_log[p].size() - 1;
      if (count_final(p) != 1 || !job_log[p][last].final_job) $fatal(1, "patch %0d final", p);
      if (job_log[p][last].len > patch_window_i[p]) $fatal(1, "final job longer than W");
    end
    expect_no_faults();
    $display("test r2_final_flush done, %0d flits checked, %0d results committed", flits_checked,
             commits_seen);
  endtask

  task automatic test_new_experiment_before_final_commit();
    int first_b;
    round_t b_start;
    reset_unit();
    set_window(0, 4, 2);
    hold_grants[0] = 1'b1;
    gap_max[0] = 10;
    queue_experiment(0, 6, 1'b1);
    queue_experiment(0, 9, 1'b1);
    b_start = pending_rounds[0][6].round;
    result_delay_max[0] = 0;
    for (int i = 0; i < 5000 && pending_rounds[0].size() != 0; i++) @(negedge clk_i);
    hold_grants[0] = 1'b0;
    result_delay_max[0] = 500;
    drain("new_experiment_before_final_commit", 20000);
    first_b = -1;
    foreach (job_log[0][i]) if (job_log[0][i].start == b_start && first_b < 0) first_b = i;
    if (first_b != 2) $fatal(1, "first job of the new experiment is job %0d", first_b);
    if (!job_log[0][1].final_job || job_log[0][1].len != 4) $fatal(1, "old final job");
    if (job_log[0][first_b].history != 0) $fatal(1, "new experiment started with history");

    // the end round arrives while the old final is pending, the next start right behind it
    job_log[0].delete();
    set_window(1, 8, 3);
    result_delay_max[1] = 800;
    queue_experiment(1, 10, 1'b1);
    queue_experiment(1, 3, 1'b1);
    queue_experiment(1, 12, 1'b1);
    drain("new_experiment_before_final_commit chain", 40000);
    if (count_final(1) != 3) $fatal(1, "three experiments need three final jobs");
    expect_no_faults();
    $display(
        "test new_experiment_before_final_commit done, %0d flits checked, %0d results committed",
        flits_checked, commits_seen);
  endtask

  task automatic test_r3_flush_epoch();
    reset_unit();
    for (int p = 0; p < Patches; p++) begin
      set_window(p, 2 + below(7), 1);
      set_window(p, int'(patch_window_i[p]), 1 + below(int'(patch_window_i[p]) - 1));
      queue_experiment(p, 40, 1'b1);
    end
    for (int n = 0; n < 4; n++) begin
      int old_epoch;
      bit seen;
      seen = 1'b0;
      for (int i = 0; i < 20000; i++) begin
        @(negedge clk_i);
        for (int e = 0; e < Engines; e++) begin
          if (expected_packets[e].size() != 0 && int'(expected_packets[e][0].patch) == 3 &&
              flit_index[e] > 2) begin
            seen = 1'b1;
          end
        end
        if (seen) break;
      end
      if (!seen) $fatal(1, "no packet of patch 3 to flush under");
      old_epoch = int'(epoch_o[3]);
      if (!packet_busy_o[3]) $fatal(1, "packet in flight not reported busy");
      halt_and_flush(3);
      if (int'(epoch_o[3]) != (old_epoch + 1) % 256) $fatal(1, "epoch did not advance");
      if (stored[3].size() != 0) $fatal(1, "model kept rounds");
      pending_rounds[3].delete();
      queue_experiment(3, 30, 1'b1);
    end
    drain("r3_flush_epoch", 60000);
    expect_no_faults();
    $display("test r3_flush_epoch done, %0d flits checked, %0d results committed", flits_checked,
             commits_seen);
  endtask

  task automatic test_det_memory_full();
    reset_unit();
    hold_grants[5] = 1'b1;
    gap_max[5] = 5;
    set_window(5, 8, 4);
    queue_experiment(5, 20, 1'b0);
    for (int p = 0; p < Patches; p++) if (p != 5) queue_experiment(p, 25, 1'b1);
    for (int i = 0; i < 20000 && faults_seen[5] == 0; i++) @(negedge clk_i);
    if (faults_seen[5] == 0) $fatal(1, "no DET_FULL fault");
    halt_and_flush(5);
    hold_grants[5] = 1'b0;
    pending_rounds[5].delete();
    queue_experiment(5, 12, 1'b1);
    drain("det_memory_full", 40000);
    for (int p = 0; p < Patches; p++) begin
      if (p != 5 && faults_seen[p] != 0) $fatal(1, "fault on patch %0d", p);
    end
    $display("test det_memory_full done, %0d flits checked, %0d results committed", flits_checked,
             commits_seen);
  endtask

  task automatic test_r1_history_fold_data();
    int full;
    reset_unit();
    for (int p = 0; p < Patches; p++) begin
      set_window(p, 8, p % 7 + 1);
      gap_max[p] = 500;
      queue_experiment(p, 30 + below(20), 1'b1);
    end
    drain("r1_history_fold_data", 80000);
    for (int p = 0; p < Patches; p++) begin
      full = 0;
      foreach (job_log[p][i]) if (job_log[p][i].history == 3'd6) full++;
      if (full == 0) $fatal(1, "patch %0d never carried six history rounds", p);
    end
    expect_no_faults();
    $display("test r1_history_fold_data done, %0d flits checked, %0d results committed",
             flits_checked, commits_seen);
  endtask

  task automatic test_reset_mid_packet();
    bit seen;
    round_rec_t rec;
    reset_unit();
    for (int p = 0; p < Patches; p++) queue_experiment(p, 20, 1'b1);
    seen = 1'b0;
    for (int i = 0; i < 20000; i++) begin
      @(negedge clk_i);
      for (int e = 0; e < Engines; e++) if (flit_index[e] > 3 && job_valid_o[e]) seen = 1'b1;
      if (seen) break;
    end
    if (!seen) $fatal(1, "no packet to reset under");
    #2 rst_ni = 1'b0;
    checks_on = 1'b0;
    @(negedge clk_i);
    clear_all();
    for (int p = 0; p < Patches; p++) set_window(p, 2, 1);
    repeat (2) @(negedge clk_i);
    if (job_valid_o != '0 || packet_busy_o != '0) $fatal(1, "state survived reset");

    // a round in the first cycle after reset
    first_cycle_round = 1'b1;
    rec = make_round(2, 1'b1, 1'b0);
    drive_round(2, rec);
    rst_ni = 1'b1;
    checks_on = 1'b1;
    @(negedge clk_i);
    first_cycle_round = 1'b0;
    det_valid_i = 1'b0;
    if (stored[2].size() != 1) $fatal(1, "round after reset not taken");
    pending_rounds[2].push_back(make_round(2, 1'b0, 1'b1));
    for (int p = 0; p < Patches; p++) if (p != 2) queue_experiment(p, 15, 1'b1);
    drain("reset_mid_packet", 40000);
    if (count_final(2) != 1) $fatal(1, "patch 2 did not finish after reset");
    expect_no_faults();
    $display("test reset_mid_packet done, %0d flits checked, %0d results committed", flits_checked,
             commits_seen);
  endtask

  task automatic test_random();
    reset_unit();
    ready_percent = 50;
    for (int p = 0; p < Patches; p++) begin
      int window = 2 + below(7);
      set_window(p, window, 1 + below(window - 1));
      result_delay_max[p] = below(300);
      gap_max[p] = 600;
      for (int n = 0; n < 3; n++) queue_experiment(p, 1 + below(25), 1'b1);
    end
    drain("random", 150000);
    expect_no_faults();
    $display("test random done, %0d flits checked, %0d results committed", flits_checked,
             commits_seen);
  endtask

  // packet timing, each engine always ready
  localparam int FirstFlitCycles = 4;
  localparam int LastFlitCycles = FirstFlitCycles + MaxFlits - 1;
  localparam int GatherCycles = 8;

  task automatic wait_requests(int first, int count);
    for (int i = 0; i < 5000; i++) begin
      bit all_raised = 1'b1;
      for (int p = first; p < first + count; p++) if (!request_o[p].valid) all_raised = 1'b0;
      if (all_raised) return;
      @(negedge clk_i);
    end
    $fatal(1, "requests of patches %0d to %0d never rose", first, first + count - 1);
  endtask

  task automatic grant_now(int p, int engine);
    manual_grant = '{valid: 1'b1, patch: patch_t'(p), engine: engine_t'(engine)};
    @(negedge clk_i);
  endtask

  task automatic wait_packets_out(string name);
    for (int i = 0; i < 2000 && queued_packets() != 0; i++) @(negedge clk_i);
    if (queued_packets() != 0) $fatal(1, "%s: packets not out", name);
  endtask

  task automatic expect_delays(string name, int engine, int first, int last);
    if (first_delay[engine] != first || last_delay[engine] != last) begin
      $fatal(
          1,
          "%s: engine %0d first flit %0d and last flit %0d cycles after its grant, expected %0d and %0d",
          name, engine, first_delay[engine], last_delay[engine], first, last);
    end
  endtask

  task automatic test_aligned_wave();
    int first_max;
    int last_max;
    reset_unit();
    ready_percent = 100;
    manual_grants = 1'b1;
    for (int p = 0; p < Patches; p++) begin
      set_window(p, 8, 4);
      gap_max[p] = 0;
      queue_experiment(p, 8, 1'b0);
    end
    send_percent = 100;
    wait_requests(0, Patches);

    // two waves of grants nine cycles apart, as the scheduler places them
    first_max = 0;
    last_max  = 0;
    for (int wave = 0; wave < Patches / Engines; wave++) begin
      for (int e = 0; e < Engines; e++) begin
        grant_now(wave * Engines + e, e);
        repeat (8) @(negedge clk_i);
      end
      wait_packets_out("aligned_wave");
      for (int e = 0; e < Engines; e++) begin
        expect_delays("aligned_wave", e, FirstFlitCycles, LastFlitCycles);
        if (first_delay[e] > first_max) first_max = first_delay[e];
        if (last_delay[e] > last_max) last_max = last_delay[e];
      end
    end

    // grants in consecutive cycles share the reader, one job every eight cycles
    drain("aligned_wave commits", 5000);
    for (int p = 0; p < Engines; p++) begin
      for (int i = 0; i < 4; i++) pending_rounds[p].push_back(make_round(p, 1'b0, 1'b0));
    end
    wait_requests(0, Engines);
    for (int e = 0; e < Engines; e++) grant_now(e, e);
    wait_packets_out("aligned_wave burst");
    for (int e = 0; e < Engines; e++) begin
      expect_delays("aligned_wave burst", e, FirstFlitCycles + (GatherCycles - 1) * e,
                    LastFlitCycles + (GatherCycles - 1) * e);
    end
    manual_grants = 1'b0;
    drain("aligned_wave", 20000);
    expect_no_faults();
    $display(
        "test aligned_wave done, first flit at most %0d and last flit at most %0d cycles after the grant over %0d jobs",
        first_max, last_max, Patches);
  endtask

  // V2: a stream held by its engine must not hold the packets of the others
  task automatic test_v2_held_engine();
    reset_unit();
    ready_percent = 100;
    manual_grants = 1'b1;
    for (int p = 0; p < Engines; p++) begin
      set_window(p, 8, 4);
      gap_max[p] = 0;
      queue_experiment(p, 8, 1'b0);
    end
    send_percent = 100;
    wait_requests(0, Engines);
    hold_ready[0] = 1'b1;
    grant_now(0, 0);
    repeat (200) @(negedge clk_i);
    for (int e = 1; e < Engines; e++) begin
      grant_now(e, e);
      repeat (8) @(negedge clk_i);
    end
    repeat (40) @(negedge clk_i);
    for (int e = 1; e < Engines; e++) begin
      if (expected_packets[e].size() != 0) $fatal(1, "v2_held_engine: engine %0d packet held", e);
      expect_delays("v2_held_engine", e, FirstFlitCycles, LastFlitCycles);
    end
    if (expected_packets[0].size() != 1 || flit_index[0] != 0 || !job_valid_o[0]) begin
      $fatal(1, "v2_held_engine: engine 0 packet moved while held");
    end
    if (!packet_busy_o[0]) $fatal(1, "v2_held_engine: held packet not reported busy");
    repeat (3000) @(negedge clk_i);
    hold_ready[0] = 1'b0;
    manual_grants = 1'b0;
    drain("v2_held_engine", 20000);
    expect_no_faults();
    $display("test v2_held_engine done, %0d flits checked, %0d results committed", flits_checked,
             commits_seen);
  endtask

  initial begin
    int seed;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rand_state = 32'h9e37_79b9 ^ unsigned'(seed * 7919);
    if (!$value$plusargs("test=%s", name)) name = "all";
    cycle = 0;
    rst_ni = 1'b0;
    checks_on = 1'b0;
    first_cycle_round = 1'b0;
    det_valid_i = 1'b0;
    commit_valid_i = 1'b0;
    grant_i = '0;
    job_ready_i = '0;
    clear_all();
    if (name == "all" || name == "first_windows") test_first_windows();
    if (name == "all" || name == "r2_final_flush") test_r2_final_flush();
    if (name == "all" || name == "new_experiment_before_final_commit") begin
      test_new_experiment_before_final_commit();
    end
    if (name == "all" || name == "r3_flush_epoch") test_r3_flush_epoch();
    if (name == "all" || name == "det_memory_full") test_det_memory_full();
    if (name == "all" || name == "r1_history_fold_data") test_r1_history_fold_data();
    if (name == "all" || name == "reset_mid_packet") test_reset_mid_packet();
    if (name == "all" || name == "random") test_random();
    if (name == "all" || name == "aligned_wave") test_aligned_wave();
    if (name == "all" || name == "v2_held_engine") test_v2_held_engine();
    $display("PASS tb_window_mgr");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
