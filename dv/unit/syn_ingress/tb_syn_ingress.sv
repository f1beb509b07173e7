// verilator lint_off UNUSEDSIGNAL
// integer helper arguments index arrays of PATCHES entries, so their upper bits go unused
module tb_syn_ingress;

  import fbp_pkg::*;

  parameter int unsigned PATCHES = 8;

  localparam fbp_cfg_t CFG = '{
      patches: PATCHES,
      window_rounds: 8,
      engines: 4,
      msg_width: 6,
      job_stages: 4,
      table_stages: 4,
      result_stages: 4
  };
  localparam int unsigned BEATS = ROUND_BEATS;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned DRAIN_CYCLES = 20_000;
  localparam int unsigned INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;

  typedef logic [INDEX_W-1:0] index_t;

  // patch states and verdicts of the model
  typedef enum int {
    M_DISABLED = 0,
    M_ARMED    = 1,
    M_RUNNING  = 2,
    M_ENDING   = 3,
    M_FAULTED  = 4
  } model_state_e;

  typedef enum int {
    V_ACCEPT,
    V_DROP,
    V_REPEAT,
    V_MISSING,
    V_SHARE,
    V_RANGE
  } verdict_e;

  // packet shapes of the driver
  typedef enum int {
    K_GOOD,
    K_SHORT,
    K_LONG,
    K_CHANGE,
    K_RESERVED
  } kind_e;

  typedef struct packed {
    round_t                            round;
    logic                              start;
    logic                              last_round;
    stamp_t                            stamp;
    logic [BEATS-1:0][AXIS_DATA_W-1:0] data;
    int unsigned                       commit_cycle;
  } round_rec_t;

  typedef struct packed {
    int unsigned            gap;
    logic [AXIS_DATA_W-1:0] data;
    fbp_syn_user_t          user;
    logic                   last;
  } tx_beat_t;

  // dut
  logic                                clk;
  logic                                rst_ni;
  fbp_syn_req_t                        syn_req;
  fbp_syn_rsp_t                        syn_rsp;
  stamp_t                              stamp;
  logic                                global_enable;
  logic             [PATCHES-1:0]      patch_enable;
  logic             [PATCHES-1:0]      patch_halt;
  logic             [PATCHES-1:0]      flush;
  logic             [PATCHES-1:0]      final_done;
  logic                                round_valid;
  logic                                round_ready;
  fbp_round_beat_t                     round_beat;
  fbp_fault_event_t                    fault;
  logic             [PATCHES-1:0][2:0] patch_state;
  round_t           [PATCHES-1:0]      expected_round;
  logic             [PATCHES-1:0]      count_round;
  logic             [PATCHES-1:0]      count_drop;
  logic             [PATCHES-1:0]      count_repeat;
  logic                                count_malformed;

  fbp_syn_ingress #(
      .CFG(CFG)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .syn_req_i        (syn_req),
      .syn_rsp_o        (syn_rsp),
      .stamp_i          (stamp),
      .global_enable_i  (global_enable),
      .patch_enable_i   (patch_enable),
      .patch_halt_i     (patch_halt),
      .flush_i          (flush),
      .final_done_i     (final_done),
      .round_valid_o    (round_valid),
      .round_ready_i    (round_ready),
      .round_beat_o     (round_beat),
      .fault_o          (fault),
      .patch_state_o    (patch_state),
      .expected_round_o (expected_round),
      .count_round_o    (count_round),
      .count_drop_o     (count_drop),
      .count_repeat_o   (count_repeat),
      .count_malformed_o(count_malformed)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // random numbers, xorshift64*
  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned urand(int unsigned n);
    logic [63:0] value;
    value = rand64();
    return (n == 0) ? 0 : 32'(value % 64'(n));
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + urand(high - low + 1);
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return urand(1000) < per_mille;
  endfunction

  // test bookkeeping
  bit          trace;
  string       test_name;
  int unsigned cycle;
  stamp_t      stamp_base;

  // tallies of the model, cleared by each test
  int unsigned tally_commit;
  int unsigned tally_drop;
  int unsigned tally_repeat;
  int unsigned tally_missing;
  int unsigned tally_share;
  int unsigned tally_malformed;
  int unsigned tally_traceless;
  int unsigned tally_orphan;
  int unsigned tally_withdrawn;
  int unsigned tally_delivered;
  int unsigned tally_ending_to_running;
  int unsigned tally_ending_to_armed;
  int unsigned tally_flush;
  int unsigned tally_fair_checks;
  int unsigned tally_max_wait;

  // coverage peeks into the dut, never used for expected values
  int unsigned cover_dead;
  int unsigned cover_orphan_issue;

  task automatic fail(string message);
    $display("ERROR cycle %0d test %s: %s", cycle, test_name, message);
    $fatal(1, "tb_syn_ingress failed");
  endtask

  // driver
  tx_beat_t drive_q    [$];
  bit       drive_hold;

  // ready of the former
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_LOW
  } ready_mode_e;
  ready_mode_e                                     ready_mode;
  int unsigned                                     ready_per_mille;

  // register unit: halts and flushes
  bit                                              csr_auto;
  bit                                              halt_fault         [PATCHES];
  bit                                              halt_soft          [PATCHES];
  bit                                              halt_external      [PATCHES];
  bit                                              flush_pending      [PATCHES];
  int unsigned                                     flush_at           [PATCHES];
  bit                                              flush_force        [PATCHES];
  int unsigned                                     last_flush_cycle;

  // window manager: final_done after a delivered end round
  bit                                              wm_auto;
  int unsigned                                     wm_low;
  int unsigned                                     wm_high;
  int unsigned                                     wm_due             [PATCHES] [$];
  bit                                              done_force         [PATCHES];

  // reset request and enables from the tests, applied by the driver
  bit                                              reset_request;
  logic                                            global_enable_set;
  logic             [PATCHES-1:0]                  patch_enable_set;

  // model of the patches
  model_state_e                                    m_state            [PATCHES];
  round_t                                          m_expected         [PATCHES];
  int unsigned                                     m_ends             [PATCHES];
  round_rec_t                                      m_share            [PATCHES] [$];

  // model of the packet in progress
  bit                                              pk_open;
  fbp_syn_user_t                                   pk_user;
  bit                                              pk_same;
  int unsigned                                     pk_beats;
  bit                                              pk_flushed;
  verdict_e                                        pk_verdict;
  logic             [  BEATS-1:0][AXIS_DATA_W-1:0] pk_data;

  // model of the round being delivered
  bit                                              d_cur_valid;
  round_rec_t                                      d_cur;
  int unsigned                                     d_cur_patch;
  bit                                              d_cur_orphan;
  int unsigned                                     d_next_beat;
  bit                                              d_prev_stalled;
  fbp_round_beat_t                                 d_prev_beat;
  bit                                              d_offer_open;
  int unsigned                                     d_offer_cycle;
  bit                                              d_last_valid;
  int unsigned                                     d_last_patch;
  int unsigned                                     d_last_offer_cycle;

  // outputs expected in the next cycle
  logic             [PATCHES-1:0]                  e_round;
  logic             [PATCHES-1:0]                  e_drop;
  logic             [PATCHES-1:0]                  e_repeat;
  logic                                            e_malformed;
  fbp_fault_event_t                                e_fault;

  // per-test arrival record for the stamp test
  int unsigned                                     delivered_wait     [      $];

  task automatic clear_tallies();
    tally_commit = 0;
    tally_drop = 0;
    tally_repeat = 0;
    tally_missing = 0;
    tally_share = 0;
    tally_malformed = 0;
    tally_traceless = 0;
    tally_orphan = 0;
    tally_withdrawn = 0;
    tally_delivered = 0;
    tally_ending_to_running = 0;
    tally_ending_to_armed = 0;
    tally_flush = 0;
    tally_fair_checks = 0;
    tally_max_wait = 0;
    delivered_wait.delete();
  endtask

  task automatic model_reset();
    for (int p = 0; p < PATCHES; p++) begin
      m_state[p] = M_DISABLED;
      m_expected[p] = '0;
      m_ends[p] = 0;
      m_share[p].delete();
      wm_due[p].delete();
      halt_fault[p] = 1'b0;
      halt_soft[p] = 1'b0;
      flush_pending[p] = 1'b0;
    end
    pk_open = 1'b0;
    d_cur_valid = 1'b0;
    d_prev_stalled = 1'b0;
    d_offer_open = 1'b0;
    d_last_valid = 1'b0;
    e_round = '0;
    e_drop = '0;
    e_repeat = '0;
    e_malformed = 1'b0;
    e_fault = '{valid: 1'b0, patch: '0, cause: FAULT_NONE};
  endtask

  // first-beat checks, from the interface chapter
  function automatic verdict_e judge(fbp_syn_user_t user);
    int unsigned p;
    logic [15:0] ahead;
    bit full;
    if (32'(user.patch) >= PATCHES) return V_RANGE;
    p = 32'(user.patch);
    if (!global_enable || !patch_enable[p]) return V_DROP;
    if (patch_halt[p] || m_state[p] == M_FAULTED) return V_DROP;
    full = m_share[p].size() >= 2;
    if (m_state[p] == M_RUNNING) begin
      if (user.start) return V_DROP;
      ahead = user.round - m_expected[p];
      if (ahead == 0) return full ? V_SHARE : V_ACCEPT;
      if (ahead <= 16'd32768) return V_MISSING;
      return V_REPEAT;
    end
    if (user.start) return full ? V_SHARE : V_ACCEPT;
    return V_DROP;
  endfunction

  // driver side
  task automatic drive();
    tx_beat_t head;

    rst_ni = !reset_request;
    global_enable = global_enable_set;
    patch_enable = patch_enable_set;
    stamp = stamp_base + stamp_t'(cycle);

    syn_req = '0;
    if (drive_q.size() != 0 && !drive_hold) begin
      head = drive_q[0];
      if (head.gap != 0) begin
        head.gap   = head.gap - 1;
        drive_q[0] = head;
      end else begin
        syn_req.tvalid = 1'b1;
        syn_req.tdata  = head.data;
        syn_req.tuser  = head.user;
        syn_req.tlast  = head.last;
      end
    end

    unique case (ready_mode)
      READY_ALWAYS: round_ready = 1'b1;
      READY_RANDOM: round_ready = chance(ready_per_mille);
      default: round_ready = 1'b0;
    endcase

    for (int p = 0; p < PATCHES; p++) begin
      flush[p] = flush_force[p] || (flush_pending[p] && flush_at[p] <= cycle);
      patch_halt[p] = halt_fault[p] || halt_soft[p] || halt_external[p];
      flush_force[p] = 1'b0;
      final_done[p] = done_force[p];
      done_force[p] = 1'b0;
      if (wm_due[p].size() != 0 && wm_due[p][0] <= cycle) begin
        final_done[p] = 1'b1;
        void'(wm_due[p].pop_front());
      end
    end
  endtask

  task automatic expect_meta(round_rec_t rec, bit orphan);
    int unsigned b;
    b = 32'(round_beat.beat);
    if (round_beat.round != rec.round || round_beat.start != rec.start ||
        round_beat.last_round != rec.last_round) begin
      fail($sformatf(
           "patch %0d round %0d/%0d/%0d offered, expected round %0d/%0d/%0d",
           round_beat.patch,
           round_beat.round,
           round_beat.start,
           round_beat.last_round,
           rec.round,
           rec.start,
           rec.last_round
           ));
    end
    if (round_beat.stamp != rec.stamp) begin
      fail($sformatf(
           "patch %0d round %0d stamp %0d, expected arrival stamp %0d",
           round_beat.patch,
           round_beat.round,
           round_beat.stamp,
           rec.stamp
           ));
    end
    if (round_beat.last != (b == BEATS - 1)) fail("last flag not on the fifth beat");
    if (!orphan && round_beat.data != rec.data[b]) begin
      fail($sformatf(
           "patch %0d round %0d beat %0d data %h, expected %h",
           round_beat.patch,
           round_beat.round,
           b,
           round_beat.data,
           rec.data[b]
           ));
    end
  endtask

  // one cycle of the model, with the inputs and outputs of that cycle
  task automatic evaluate();
    bit                             started        [PATCHES];
    int                             release_patch;
    bit                             commit;
    int unsigned                    commit_patch;
    round_rec_t                     commit_rec;
    bit                             faulted;
    int unsigned                    fault_patch;
    logic             [PATCHES-1:0] next_round;
    logic             [PATCHES-1:0] next_drop;
    logic             [PATCHES-1:0] next_repeat;
    logic                           next_malformed;
    fbp_fault_event_t               next_fault;
    round_rec_t                     rec;
    bit                             orphan;
    bit                             withdrawable;
    int unsigned                    p;

    if (!rst_ni) begin
      model_reset();
      if (syn_rsp.tready) fail("tready high in reset");
      if (round_valid) fail("round offered in reset");
      if (fault.valid || count_round != 0 || count_drop != 0 || count_repeat != 0 ||
          count_malformed) begin
        fail("event pulse in reset");
      end
      for (int q = 0; q < PATCHES; q++) begin
        if (patch_state[q] != 3'(M_DISABLED)) fail("patch state not DISABLED in reset");
      end
      return;
    end

    if (trace) begin
      $display(
          "cycle %0d in %0d %h %0d en %b halt %b flush %b done %b out %0d/%0d %0d:%0d:%0d fault %0d",
          cycle, syn_req.tvalid, syn_req.tuser, syn_req.tlast, patch_enable, patch_halt, flush,
          final_done, round_valid, round_ready, round_beat.patch, round_beat.round,
          round_beat.beat, fault.valid);
    end

    // registered outputs against the model of the previous cycle
    if (!syn_rsp.tready) fail("tready low out of reset");
    if (count_round != e_round)
      fail($sformatf("count_round %b, expected %b", count_round, e_round));
    if (count_drop != e_drop) fail($sformatf("count_drop %b, expected %b", count_drop, e_drop));
    if (count_repeat != e_repeat) begin
      fail($sformatf("count_repeat %b, expected %b", count_repeat, e_repeat));
    end
    if (count_malformed != e_malformed) begin
      fail($sformatf("count_malformed %b, expected %b", count_malformed, e_malformed));
    end
    if (fault.valid != e_fault.valid ||
        (e_fault.valid && (fault.patch != e_fault.patch || fault.cause != e_fault.cause))) begin
      fail($sformatf(
           "fault %0d/%0d/%0d, expected %0d/%0d/%0d",
           fault.valid,
           fault.patch,
           fault.cause,
           e_fault.valid,
           e_fault.patch,
           e_fault.cause
           ));
    end
    for (int q = 0; q < PATCHES; q++) begin
      if (patch_state[q] != 3'(m_state[q])) begin
        fail($sformatf("patch %0d state %0d, expected %0d", q, patch_state[q], m_state[q]));
      end
      if (expected_round[q] != m_expected[q]) begin
        fail($sformatf(
             "patch %0d expected round %0d, model %0d", q, expected_round[q], m_expected[q]));
      end
    end

    // output side, where a round has begun once its first beat is taken
    for (int q = 0; q < PATCHES; q++) begin
      started[q] = (round_valid && round_ready && 32'(round_beat.patch) == q) ||
          (d_cur_valid && d_cur_patch == q);
    end
    withdrawable  = round_valid && !d_cur_valid && flush[index_t'(round_beat.patch)];
    release_patch = -1;

    if (d_prev_stalled && (!round_valid || round_beat != d_prev_beat)) begin
      fail("offered beat changed or withdrawn before ready");
    end

    if (round_valid) begin
      p = 32'(round_beat.patch);
      if (p >= PATCHES) fail("round of a patch out of range");
      if (d_cur_valid) begin
        if (p != d_cur_patch || 32'(round_beat.beat) != d_next_beat) begin
          fail($sformatf(
               "beat %0d of patch %0d inside round of patch %0d, expected beat %0d",
               round_beat.beat,
               p,
               d_cur_patch,
               d_next_beat
               ));
        end
        expect_meta(d_cur, d_cur_orphan);
        rec = d_cur;
        orphan = d_cur_orphan;
      end else begin
        if (round_beat.beat != '0) fail("round does not begin with beat 0");
        if (m_share[p].size() != 0) begin
          rec = m_share[p][0];
          orphan = 1'b0;
        end else begin
          fail($sformatf("round %0d of patch %0d offered, none stored", round_beat.round, p));
        end
        expect_meta(rec, orphan);

        // a patch is served twice in a row only when no other patch had a round waiting
        if (!d_offer_open) begin
          d_offer_open  = 1'b1;
          d_offer_cycle = cycle;
          if (d_last_valid && d_last_patch == p && last_flush_cycle < d_last_offer_cycle &&
              !orphan) begin
            tally_fair_checks++;
            for (int q = 0; q < PATCHES; q++) begin
              if (q != p) begin
                foreach (m_share[q][i]) begin
                  if (m_share[q][i].commit_cycle < d_last_offer_cycle) begin
                    fail($sformatf("patch %0d served twice while patch %0d waited", p, q));
                  end
                end
              end
            end
          end
        end
      end

      if (round_ready) begin
        if (round_beat.beat == '0) begin
          d_cur_valid        = 1'b1;
          d_cur              = rec;
          d_cur_patch        = p;
          d_cur_orphan       = orphan;
          d_last_offer_cycle = d_offer_cycle;
          d_offer_open       = 1'b0;
        end
        d_next_beat = 32'(round_beat.beat) + 1;
        if (round_beat.last) begin
          d_cur_valid  = 1'b0;
          d_last_valid = 1'b1;
          d_last_patch = p;
          tally_delivered++;
          delivered_wait.push_back(32'(16'(stamp - rec.stamp)));
          if (32'(16'(stamp - rec.stamp)) > tally_max_wait)
            tally_max_wait = 32'(16'(stamp - rec.stamp));
          if (d_cur_orphan) begin
            tally_orphan++;
          end else begin
            release_patch = int'(p);
            if (rec.last_round && wm_auto) begin
              wm_due[p].push_back(cycle + urange(wm_low, wm_high));
            end
          end
        end
      end
    end
    d_prev_stalled = round_valid && !round_ready && !withdrawable;
    if (withdrawable && !round_ready) begin
      d_offer_open = 1'b0;
      tally_withdrawn++;
    end
    d_prev_beat = round_beat;

    // input side
    commit = 1'b0;
    faulted = 1'b0;
    commit_patch = 0;
    fault_patch = 0;
    commit_rec = '0;
    next_round = '0;
    next_drop = '0;
    next_repeat = '0;
    next_malformed = 1'b0;
    next_fault = '{valid: 1'b0, patch: '0, cause: FAULT_NONE};

    if (syn_req.tvalid) begin
      if (!pk_open) begin
        pk_open    = 1'b1;
        pk_user    = syn_req.tuser;
        pk_same    = 1'b1;
        pk_beats   = 0;
        pk_flushed = 1'b0;
        pk_verdict = judge(syn_req.tuser);
      end
      if (syn_req.tuser.patch != pk_user.patch || syn_req.tuser.round != pk_user.round ||
          syn_req.tuser.start != pk_user.start ||
          syn_req.tuser.last_round != pk_user.last_round) begin
        pk_same = 1'b0;
      end
      if (pk_beats < BEATS) pk_data[pk_beats] = syn_req.tdata;
      pk_beats++;
      void'(drive_q.pop_front());
    end
    if (pk_open && 32'(pk_user.patch) < PATCHES && flush[index_t'(pk_user.patch)]) begin
      pk_flushed = 1'b1;
    end

    if (syn_req.tvalid && syn_req.tlast) begin
      pk_open = 1'b0;
      p = 32'(pk_user.patch);
      if (pk_verdict == V_RANGE) begin
        next_malformed = 1'b1;
        tally_malformed++;
      end else if (pk_flushed) begin
        tally_traceless++;
      end else if (pk_beats != BEATS || !pk_same) begin
        next_drop[p] = 1'b1;
        tally_drop++;
      end else begin
        unique case (pk_verdict)
          V_ACCEPT: begin
            commit = 1'b1;
            commit_patch = p;
            commit_rec = '{
                round: pk_user.round,
                start: pk_user.start,
                last_round: pk_user.last_round,
                stamp: stamp,
                data: pk_data,
                commit_cycle: cycle
            };
            next_round[p] = 1'b1;
            tally_commit++;
          end
          V_REPEAT: begin
            next_drop[p]   = 1'b1;
            next_repeat[p] = 1'b1;
            tally_drop++;
            tally_repeat++;
          end
          V_MISSING, V_SHARE: begin
            faulted = 1'b1;
            fault_patch = p;
            next_fault = '{
                valid: 1'b1,
                patch: pk_user.patch,
                cause: (pk_verdict == V_MISSING) ? FAULT_MISSING : FAULT_SHARE
            };
            if (pk_verdict == V_MISSING) tally_missing++;
            else tally_share++;
          end
          default: begin
            next_drop[p] = 1'b1;
            tally_drop++;
          end
        endcase
      end
    end

    // state updates at the clock edge
    if (release_patch >= 0 && !flush[release_patch]) void'(m_share[release_patch].pop_front());

    for (int q = 0; q < PATCHES; q++) begin
      if (flush[q]) begin
        tally_flush++;
        last_flush_cycle = cycle;
        m_state[q] = patch_enable[q] ? M_ARMED : M_DISABLED;
        m_expected[q] = '0;
        m_ends[q] = 0;
        wm_due[q].delete();
        if (started[q] && d_cur_valid && d_cur_patch == q) d_cur_orphan = 1'b1;
        m_share[q].delete();
      end else begin
        if (final_done[q] && m_ends[q] != 0) m_ends[q]--;
        if (faulted && fault_patch == q) begin
          m_state[q] = M_FAULTED;
        end else if (commit && commit_patch == q) begin
          if (m_state[q] == M_ENDING) tally_ending_to_running++;
          m_expected[q] = commit_rec.round + 16'd1;
          if (commit_rec.last_round) begin
            m_ends[q]++;
            m_state[q] = M_ENDING;
          end else begin
            m_state[q] = M_RUNNING;
          end
          m_share[q].push_back(commit_rec);
          if (m_share[q].size() > 2) fail("model share above two rounds");
        end else begin
          unique case (m_state[q])
            M_DISABLED: if (patch_enable[q]) m_state[q] = M_ARMED;
            M_ARMED: if (!patch_enable[q]) m_state[q] = M_DISABLED;
            M_ENDING:
            if (m_ends[q] == 0) begin
              m_state[q] = M_ARMED;
              tally_ending_to_armed++;
            end
            default: ;
          endcase
        end
      end
    end

    e_round = next_round;
    e_drop = next_drop;
    e_repeat = next_repeat;
    e_malformed = next_malformed;
    e_fault = next_fault;

    // register unit reaction to faults and to its own flush pulses
    for (int q = 0; q < PATCHES; q++) begin
      if (flush[q]) begin
        halt_fault[q] = 1'b0;
        halt_soft[q] = 1'b0;
        flush_pending[q] = 1'b0;
      end
    end
    if (fault.valid) begin
      p = 32'(fault.patch);
      halt_fault[p] = 1'b1;
      if (csr_auto && !flush_pending[p]) begin
        flush_pending[p] = 1'b1;
        flush_at[p] = cycle + urange(3, 60);
      end
    end

    // coverage only
    if (dut.u_buffer.fifo_dead_q != '0) cover_dead++;
    if (dut.u_buffer.issue_fire && dut.u_buffer.issue_zero) cover_orphan_issue++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      drive();
      #1;
      evaluate();
      cycle++;
      if (cycle > WATCHDOG_CYCLES) fail("watchdog");
    end
  end

  // test helpers
  task automatic tick(int unsigned count = 1);
    repeat (count) begin
      @(negedge clk);
      #2;
    end
  endtask

  function automatic fbp_syn_user_t make_user(int unsigned patch, round_t round, bit start,
                                              bit last_round);
    fbp_syn_user_t user;
    user.patch = patch_t'(patch);
    user.round = round;
    user.start = start;
    user.last_round = last_round;
    user.reserved = '0;
    return user;
  endfunction

  // beats of one packet, with a random gap before each beat
  task automatic send(int unsigned patch, round_t round, bit start = 1'b0, bit last_round = 1'b0,
                      kind_e kind = K_GOOD, int unsigned length = BEATS,
                      int unsigned gap_permille = 200, int unsigned first_gap = 6);
    tx_beat_t beat;
    int unsigned beats;
    int unsigned change_at;

    unique case (kind)
      K_SHORT: beats = (length >= BEATS) ? urange(1, BEATS - 1) : length;
      K_LONG:  beats = (length <= BEATS) ? urange(BEATS + 1, BEATS + 3) : length;
      default: beats = BEATS;
    endcase
    change_at = urange(1, BEATS - 1);

    for (int unsigned b = 0; b < beats; b++) begin
      beat.gap  = (b == 0) ? first_gap : (chance(gap_permille) ? urange(1, 4) : 0);
      beat.data = rand64();
      beat.user = make_user(patch, round, start, last_round);
      beat.last = (b == beats - 1);
      if (kind == K_CHANGE && b >= change_at) begin
        unique case (urand(
            4
        ))
          0: beat.user.round = round + 16'd1;
          1: beat.user.start = !start;
          2: beat.user.last_round = !last_round;
          default: beat.user.patch = patch_t'(patch ^ 1);
        endcase
      end
      if (kind == K_RESERVED && b == change_at) beat.user.reserved = 2'(urange(1, 3));
      drive_q.push_back(beat);
    end
  endtask

  task automatic wait_sent(int unsigned limit = DRAIN_CYCLES);
    int unsigned waited;
    waited = 0;
    while (drive_q.size() != 0) begin
      tick();
      waited++;
      if (waited > limit) fail("driver did not finish");
    end
  endtask

  function automatic bit model_empty();
    for (int q = 0; q < PATCHES; q++) begin
      if (m_share[q].size() != 0) return 1'b0;
    end
    return !d_cur_valid;
  endfunction

  // everything sent, delivered and quiet
  task automatic drain(int unsigned limit = DRAIN_CYCLES);
    int unsigned waited;
    int unsigned quiet;
    ready_mode = READY_ALWAYS;
    wait_sent(limit);
    waited = 0;
    quiet  = 0;
    while (quiet < 8) begin
      tick();
      waited++;
      quiet = (model_empty() && !round_valid) ? quiet + 1 : 0;
      if (waited > limit) fail("output did not drain");
    end
  endtask

  task automatic soft_flush(int unsigned patch, int unsigned delay = 4);
    halt_soft[patch] = 1'b1;
    flush_pending[patch] = 1'b1;
    flush_at[patch] = cycle + delay;
  endtask

  task automatic wait_flushed(int unsigned patch);
    int unsigned waited;
    waited = 0;
    while (flush_pending[patch]) begin
      tick();
      waited++;
      if (waited > DRAIN_CYCLES) fail("flush never came");
    end
  endtask

  task automatic check_state(int unsigned patch, model_state_e state, string where);
    if (patch_state[patch] != 3'(state)) begin
      fail($sformatf(
           "%s: patch %0d state %0d, expected %0d", where, patch, patch_state[patch], state));
    end
  endtask

  task automatic check_tally(string what, int unsigned seen, int unsigned wanted);
    if (seen != wanted) fail($sformatf("%s: %0d seen, %0d intended", what, seen, wanted));
  endtask

  // reset with every agent quiet, then the patches given enabled
  task automatic start_test(string name, logic [PATCHES-1:0] enables);
    test_name = name;
    drive_q.delete();
    drive_hold = 1'b0;
    ready_mode = READY_ALWAYS;
    ready_per_mille = 1000;
    csr_auto = 1'b0;
    wm_auto = 1'b1;
    wm_low = 10;
    wm_high = 200;
    global_enable_set = 1'b1;
    patch_enable_set = enables;
    for (int q = 0; q < PATCHES; q++) begin
      halt_external[q] = 1'b0;
      flush_force[q] = 1'b0;
      done_force[q] = 1'b0;
    end
    reset_request = 1'b1;
    tick(3);
    reset_request = 1'b0;
    tick(2);
    clear_tallies();
  endtask

  task automatic finish_test();
    drain();
    $display("test %s: %0d rounds, %0d drops, %0d repeats, %0d missing, %0d share, %0d malformed",
             test_name, tally_commit, tally_drop, tally_repeat, tally_missing, tally_share,
             tally_malformed);
  endtask

  // directed tests
  task automatic test_repeated_round();
    start_test("repeated_round", '1);
    send(1, 100, 1'b1);
    send(1, 101);
    send(1, 102);
    send(1, 101);
    send(1, 100);
    send(1, 103);
    wait_sent();
    tick(4);
    if (expected_round[1] != 16'd104) fail("expected round not 104 after repeats");
    finish_test();
    check_tally("accepted", tally_commit, 4);
    check_tally("repeats", tally_repeat, 2);
    check_tally("drops", tally_drop, 2);
    check_tally("faults", tally_missing + tally_share, 0);
    check_tally("delivered", tally_delivered, 4);
  endtask

  task automatic test_missing_round();
    start_test("missing_round", '1);
    send(3, 7, 1'b1);
    send(3, 8);
    send(3, 10);
    wait_sent();
    tick(4);
    check_state(3, M_FAULTED, "after the gap");
    if (expected_round[3] != 16'd9) fail("expected round moved by the missing round");
    if (!patch_halt[3]) fail("register unit model did not halt the patch");
    send(3, 9);
    wait_sent();
    tick(4);
    soft_flush(3);
    wait_flushed(3);
    tick(2);
    check_state(3, M_ARMED, "after the flush");
    send(3, 50, 1'b1);
    send(3, 51);
    finish_test();
    check_tally("accepted", tally_commit, 4);
    check_tally("missing", tally_missing, 1);
    check_tally("drops", tally_drop, 1);
  endtask

  task automatic test_start_while_running();
    start_test("start_while_running", '1);
    send(0, 5, 1'b1);
    send(0, 6);
    send(0, 20, 1'b1);
    send(0, 6, 1'b1);
    send(0, 7);
    finish_test();
    check_tally("accepted", tally_commit, 3);
    check_tally("drops", tally_drop, 2);
    check_tally("repeats", tally_repeat, 0);
  endtask

  task automatic test_nonstart_while_armed();
    start_test("nonstart_while_armed", '1);
    send(4, 30);
    send(4, 31, 1'b0, 1'b1);
    send(4, 30, 1'b1);
    send(4, 31);
    finish_test();
    check_tally("accepted", tally_commit, 2);
    check_tally("drops", tally_drop, 2);
  endtask

  task automatic test_malformed();
    start_test("malformed", '1);
    send(2, 40, 1'b1);
    send(2, 41, 1'b0, 1'b0, K_SHORT, 3);
    send(2, 41, 1'b0, 1'b0, K_SHORT, 1);
    send(2, 41, 1'b0, 1'b0, K_LONG, 6);
    send(2, 41, 1'b0, 1'b0, K_LONG, 9);
    send(2, 41, 1'b0, 1'b0, K_CHANGE);
    // a short packet ahead of the expected round must not fault the patch
    send(2, 45, 1'b0, 1'b0, K_SHORT, 4);
    send(2, 41, 1'b0, 1'b0, K_RESERVED);
    send(15, 41, 1'b0, 1'b0, K_GOOD);
    if (PATCHES < 9) send(9, 41, 1'b1, 1'b0, K_SHORT, 2);
    send(2, 42);
    finish_test();
    check_tally("accepted", tally_commit, 3);
    check_tally("drops", tally_drop, 6);
    check_tally("malformed", tally_malformed, (PATCHES < 9) ? 2 : 1);
    check_tally("faults", tally_missing + tally_share, 0);
  endtask

  task automatic test_disabled_patch();
    start_test("disabled_patch", ~(PATCHES'(1) << 5));
    send(5, 1, 1'b1);
    wait_sent();
    tick(3);
    check_state(5, M_DISABLED, "disabled");
    patch_enable_set[5] = 1'b1;
    global_enable_set   = 1'b0;
    tick(3);
    check_state(5, M_ARMED, "enabled");
    send(5, 1, 1'b1);
    wait_sent();
    tick(3);
    global_enable_set = 1'b1;
    send(5, 1, 1'b1);
    send(5, 2);
    wait_sent();
    tick(3);
    // a running patch whose enable clears drops packets stop_cycle its flush
    patch_enable_set[5] = 1'b0;
    send(5, 3);
    finish_test();
    check_state(5, M_RUNNING, "running patch disabled without its flush");
    soft_flush(5);
    wait_flushed(5);
    tick(2);
    check_state(5, M_DISABLED, "flushed while disabled");
    check_tally("accepted", tally_commit, 2);
    check_tally("drops", tally_drop, 3);
  endtask

  task automatic test_halted_patch();
    start_test("halted_patch", '1);
    send(6, 200, 1'b1);
    send(6, 201);
    wait_sent();
    tick(2);
    halt_external[6] = 1'b1;
    tick(1);
    send(6, 202);
    send(6, 200, 1'b1);
    send(1, 9, 1'b1);
    wait_sent();
    tick(2);
    halt_external[6] = 1'b0;
    flush_force[6]   = 1'b1;
    tick(2);
    send(6, 300, 1'b1);
    finish_test();
    check_tally("accepted", tally_commit, 4);
    check_tally("drops", tally_drop, 2);
  endtask

  task automatic test_share_full();
    start_test("share_full", '1);
    ready_mode = READY_LOW;
    send(1, 10, 1'b1);
    send(2, 20, 1'b1);
    send(1, 11);
    send(3, 30, 1'b1);
    send(2, 21);
    send(1, 12);
    send(3, 31);
    send(1, 13);
    send(4, 40, 1'b1);
    wait_sent();
    tick(50);
    check_state(1, M_FAULTED, "third round into a full share");
    ready_mode = READY_ALWAYS;
    wait_sent();
    drain();
    check_tally("accepted", tally_commit, 7);
    check_tally("share faults", tally_share, 1);
    check_tally("drops", tally_drop, 1);
    check_tally("delivered", tally_delivered, 7);
    soft_flush(1);
    wait_flushed(1);

    // a first beat in the cycle the last beat of a full share leaves still finds it full
    send(2, 22);
    send(2, 23);
    drain();
    ready_mode = READY_LOW;
    send(2, 24);
    send(2, 25);
    wait_sent();
    tick(4);
    send(2, 26, 1'b0, 1'b0, K_GOOD, BEATS, 0, 0);
    drive_hold = 1'b1;
    while (!(round_valid && round_beat.patch == 4'd2 && round_beat.beat == 3'd4)) begin
      ready_mode = READY_ALWAYS;
      tick(1);
      ready_mode = READY_LOW;
      tick(1);
    end
    drive_hold = 1'b0;
    ready_mode = READY_ALWAYS;
    tick(1);
    ready_mode = READY_LOW;
    tick(20);
    finish_test();
    check_tally("accepted", tally_commit, 11);
    check_tally("share faults", tally_share, 2);
  endtask

  // rounds stored in several patches leave in ascending order from the patch after the last served
  task automatic test_service_order();
    int unsigned order[$];
    int unsigned expected[$];
    int unsigned waited;

    start_test("service_order", '1);
    send(4, 40, 1'b1);
    drain();

    ready_mode = READY_LOW;
    send(4, 41);
    wait_sent();
    tick(10);
    send(2, 20, 1'b1);
    send(6, 60, 1'b1);
    send(1, 10, 1'b1);
    wait_sent();
    tick(10);

    expected = '{4, 6, 1, 2};
    ready_mode = READY_ALWAYS;
    waited = 0;
    while (order.size() < expected.size()) begin
      tick();
      if (round_valid && round_ready && round_beat.beat == '0) order.push_back(32'(round_beat.patch));
      waited++;
      if (waited > DRAIN_CYCLES) fail("rounds not delivered");
    end
    foreach (expected[i]) begin
      if (order[i] != expected[i]) begin
        fail($sformatf("round %0d delivered from patch %0d, expected patch %0d", i, order[i],
                       expected[i]));
      end
    end
    finish_test();
    check_tally("delivered", tally_delivered, 5);
  endtask

  task automatic test_start_after_end();
    start_test("start_after_end", '1);
    wm_auto = 1'b0;
    send(2, 10, 1'b1);
    send(2, 11);
    send(2, 12, 1'b0, 1'b1);
    wait_sent();
    tick(3);
    check_state(2, M_ENDING, "after end");
    send(2, 13);
    send(2, 12, 1'b0, 1'b1);
    wait_sent();
    tick(3);
    check_state(2, M_ENDING, "non-start in ENDING");
    send(2, 500, 1'b1);
    wait_sent();
    tick(3);
    check_state(2, M_RUNNING, "start in ENDING");
    send(2, 501, 1'b0, 1'b1);
    send(2, 900, 1'b1, 1'b1);
    wait_sent();
    tick(3);
    check_state(2, M_ENDING, "three ended experiments");
    done_force[2] = 1'b1;
    tick(3);
    check_state(2, M_ENDING, "two ends pending");
    done_force[2] = 1'b1;
    tick(3);
    check_state(2, M_ENDING, "one end pending");
    send(2, 1000, 1'b1);
    wait_sent();
    tick(3);
    check_state(2, M_RUNNING, "new experiment with an end pending");
    done_force[2] = 1'b1;
    tick(3);
    check_state(2, M_RUNNING, "final_done while running");
    send(2, 1001, 1'b0, 1'b1);
    wait_sent();
    tick(3);
    check_state(2, M_ENDING, "end again");
    done_force[2] = 1'b1;
    tick(3);
    check_state(2, M_ARMED, "every end committed");
    send(2, 7, 1'b0);
    send(2, 7, 1'b1, 1'b1);
    wait_sent();
    tick(3);
    done_force[2] = 1'b1;
    finish_test();
    check_state(2, M_ARMED, "single-round experiment done");
    check_tally("accepted", tally_commit, 9);
    check_tally("drops", tally_drop, 3);
    check_tally("ENDING to RUNNING", tally_ending_to_running, 3);
    check_tally("ENDING to ARMED", tally_ending_to_armed, 2);
  endtask

  // a few patches streaming, flushes of one of them at awkward moments
  round_t stream_round[PATCHES];

  task automatic stream(int unsigned packets, logic [PATCHES-1:0] patches);
    int unsigned p;
    repeat (packets) begin
      do p = urand(PATCHES); while (!patches[p]);
      if (m_state[p] != M_RUNNING) begin
        send(p, stream_round[p], 1'b1, 1'b0, K_GOOD, BEATS, 100, urand(3));
      end else begin
        send(p, m_expected[p], 1'b0, 1'b0, K_GOOD, BEATS, 100, urand(3));
      end
      stream_round[p] = stream_round[p] + 16'd37;
      wait_sent();
    end
  endtask

  task automatic test_flush_mid_traffic();
    int unsigned orphans;
    int unsigned orphan_issue_before;
    int unsigned traceless;
    int unsigned dead_before;
    start_test("flush_mid_traffic", '1);
    csr_auto = 1'b1;
    ready_mode = READY_RANDOM;
    ready_per_mille = 450;
    foreach (stream_round[q]) stream_round[q] = 16'(q * 1000);
    dead_before = cover_dead;
    orphan_issue_before = cover_orphan_issue;

    // flush while a round of the patch is half delivered
    for (int i = 0; i < 40; i++) begin
      fork
        stream(12, PATCHES'(4'b1110));
      join_none
      begin
        int unsigned waited;
        waited = 0;
        while (!(round_valid && round_beat.patch == 4'd3 && round_beat.beat == 3'(i % 5)) &&
               waited < 400) begin
          tick();
          waited++;
        end
        flush_force[3] = 1'b1;
      end
      wait fork;
      tick(urand(20));
    end

    // flush while a packet of the patch is arriving
    for (int i = 0; i < 20; i++) begin
      send(3, 16'd5000 + 16'(i), 1'b1, 1'b0, K_GOOD, BEATS, 500);
      tick(urange(1, 6));
      flush_force[3] = 1'b1;
      wait_sent();
      tick(2);
    end

    // flush at random cycles under traffic of every patch
    for (int i = 0; i < 60; i++) begin
      fork
        stream(6, '1);
      join_none
      tick(urange(1, 60));
      flush_force[urand(PATCHES)] = 1'b1;
      wait fork;
    end
    orphans   = tally_orphan;
    traceless = tally_traceless;
    finish_test();
    if (orphans == 0) fail("no flush met a half-delivered round");
    if (cover_orphan_issue == orphan_issue_before) fail("no begun round was still being read");
    if (tally_withdrawn == 0) fail("no flush withdrew a first beat on offer");
    if (traceless == 0) fail("no flush met a packet in progress");
    if (cover_dead == dead_before) fail("no flush cancelled a round in the output buffer");
    $display("test %s: %0d begun rounds completed, %0d packets cancelled", test_name, orphans,
             traceless);
  endtask

  task automatic test_reset_mid_packet();
    start_test("reset_mid_packet", '1);
    ready_mode = READY_RANDOM;
    ready_per_mille = 500;
    send(0, 1, 1'b1);
    send(1, 1, 1'b1);
    send(0, 2);
    send(1, 2);
    send(0, 3, 1'b0, 1'b0, K_GOOD, BEATS, 0);
    while (drive_q.size() > 3) tick();
    // the rest of the packet arrives after the reset as a short packet
    reset_request = 1'b1;
    tick(3);
    reset_request = 1'b0;
    clear_tallies();
    tick(1);
    wait_sent();
    finish_test();
    check_tally("drops after reset", tally_drop, 1);
    check_tally("accepted after reset", tally_commit, 0);

    // a packet whose first beat is offered during the reset is taken in the first cycle
    start_test("first_cycle_after_reset", '1);
    reset_request = 1'b1;
    tick(2);
    send(0, 77, 1'b1, 1'b0, K_GOOD, BEATS, 0, 0);
    tick(2);
    reset_request = 1'b0;
    tick(1);
    if (drive_q.size() != BEATS - 1) fail("first beat not taken in the first cycle out of reset");
    finish_test();
    check_tally("accepted", tally_commit, 1);

    // and one whose first beat rises in that cycle
    start_test("first_cycle_after_reset_rise", '1);
    reset_request = 1'b1;
    tick(2);
    send(4, 78, 1'b1, 1'b1, K_GOOD, BEATS, 0, 0);
    reset_request = 1'b0;
    tick(1);
    finish_test();
    check_tally("accepted", tally_commit, 1);

    // reset while rounds wait in the shares and one is being delivered
    start_test("reset_with_rounds_stored", '1);
    ready_mode = READY_RANDOM;
    ready_per_mille = 100;
    for (int q = 0; q < PATCHES; q++) send(q, 16'(q), 1'b1);
    wait_sent();
    while (!round_valid) tick();
    tick(1);
    reset_request = 1'b1;
    tick(2);
    reset_request = 1'b0;
    tick(2);
    if (round_valid) fail("round offered after reset");
    send(5, 9, 1'b1);
    finish_test();
  endtask

  task automatic r5_ingress_stamp();
    start_test("r5_ingress_stamp", '1);
    stamp_base = 16'hffff - 16'(cycle) - 16'd150;
    ready_mode = READY_LOW;
    for (int r = 0; r < 2; r++) begin
      for (int q = 0; q < PATCHES; q++) begin
        send(q, 16'(100 * q + r), r == 0, 1'b0, K_GOOD, BEATS, 300, urange(0, 12));
      end
    end
    wait_sent();
    tick(600);
    ready_mode = READY_ALWAYS;
    finish_test();
    check_tally("accepted", tally_commit, 2 * PATCHES);
    check_tally("delivered", tally_delivered, 2 * PATCHES);
    foreach (delivered_wait[i]) begin
      if (delivered_wait[i] < 300) fail("round delivered too early to show the arrival stamp");
    end
    $display("test %s: every stamp equals its arrival cycle, rounds waited up to %0d cycles",
             test_name, tally_max_wait);
  endtask

  // random traffic
  task automatic random_packet();
    int unsigned p;
    int unsigned roll;
    round_t round;
    kind_e kind;

    p = urand(PATCHES);
    roll = urand(1000);
    kind = K_GOOD;
    if (roll < 25) kind = K_SHORT;
    else if (roll < 45) kind = K_LONG;
    else if (roll < 65) kind = K_CHANGE;
    else if (roll < 75) kind = K_RESERVED;
    else if (roll < 85) p = urange(PATCHES, 15);

    roll = urand(1000);
    if (p < PATCHES && m_state[p] == M_RUNNING) begin
      round = m_expected[p];
      if (roll < 30) send(p, round - 16'(urange(1, 4)), 1'b0, 1'b0, kind);
      else if (roll < 45) send(p, round + 16'(urange(1, 3)), 1'b0, 1'b0, kind);
      else if (roll < 60) send(p, round, 1'b1, 1'b0, kind);
      else if (roll < 62) send(p, round - 16'd32767, 1'b0, 1'b0, kind);
      else if (roll < 64) send(p, round + 16'd32768, 1'b0, 1'b0, kind);
      else send(p, round, 1'b0, chance(40), kind, BEATS, 150, urand(3));
    end else begin
      round = 16'(rand64());
      if (roll < 100) send(p, round, 1'b0, 1'b0, kind);
      else send(p, round, 1'b1, chance(50), kind, BEATS, 150, urand(3));
    end
  endtask

  task automatic random_events();
    int unsigned p;
    p = urand(PATCHES);
    if (chance(2) && !flush_pending[p]) soft_flush(p, urange(1, 40));
    if (chance(1)) halt_external[p] = 1'b1;
    if (halt_external[p] && chance(20)) begin
      halt_external[p] = 1'b0;
      flush_force[p]   = 1'b1;
    end
    if (chance(1)) begin
      patch_enable_set[p] = !patch_enable_set[p];
      if (!patch_enable_set[p] && !flush_pending[p]) soft_flush(p, urange(1, 20));
    end
    if (chance(1)) global_enable_set = !global_enable_set;
    if (!global_enable_set && chance(30)) global_enable_set = 1'b1;
    if (chance(3)) begin
      unique case (urand(
          5
      ))
        0: ready_mode = READY_ALWAYS;
        1: ready_mode = READY_LOW;
        default: begin
          ready_mode = READY_RANDOM;
          ready_per_mille = urange(150, 1000);
        end
      endcase
    end
    if (ready_mode == READY_LOW && chance(8)) ready_mode = READY_ALWAYS;
  endtask

  task automatic test_random(int unsigned cycles);
    int unsigned stop_cycle;
    start_test("random", '1);
    csr_auto = 1'b1;
    wm_low = 5;
    wm_high = 400;
    stop_cycle = cycle + cycles;
    while (cycle < stop_cycle) begin
      if (drive_q.size() == 0 && chance(600)) random_packet();
      random_events();
      if (cycle == stop_cycle - cycles / 2) begin
        reset_request = 1'b1;
        tick(urange(1, 3));
        reset_request = 1'b0;
      end
      tick();
    end
    for (int q = 0; q < PATCHES; q++) halt_external[q] = 1'b0;
    global_enable_set = 1'b1;
    finish_test();
    if (tally_commit < 1000 || tally_share == 0 || tally_missing == 0 || tally_repeat == 0 ||
        tally_malformed == 0 || tally_orphan == 0 || tally_traceless == 0 ||
        tally_ending_to_running == 0 || tally_ending_to_armed == 0 || tally_fair_checks == 0) begin
      fail("random traffic missed a case");
    end
    $display("test %s: %0d begun rounds completed, %0d cancelled packets, %0d fairness checks",
             test_name, tally_orphan, tally_traceless, tally_fair_checks);
  endtask

  initial begin
    int unsigned seed;
    string only;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "all";
    trace = $test$plusargs("trace");
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'h0000_0100_0000_01b3);
    if (rng_state == '0) rng_state = 64'd1;

    cycle = 0;
    stamp_base = 16'(urand(65536));
    last_flush_cycle = 0;
    cover_dead = 0;
    cover_orphan_issue = 0;
    rst_ni = 1'b0;
    syn_req = '0;
    round_ready = 1'b0;
    global_enable_set = 1'b1;
    patch_enable_set = '0;
    global_enable = 1'b1;
    patch_enable = '0;
    patch_halt = '0;
    flush = '0;
    final_done = '0;
    drive_hold = 1'b0;
    ready_mode = READY_ALWAYS;
    ready_per_mille = 1000;
    csr_auto = 1'b0;
    wm_auto = 1'b1;
    wm_low = 10;
    wm_high = 200;
    for (int q = 0; q < PATCHES; q++) begin
      halt_external[q] = 1'b0;
      flush_force[q] = 1'b0;
      done_force[q] = 1'b0;
    end
    reset_request = 1'b1;
    model_reset();
    test_name = "init";

    if (only == "all" || only == "repeated_round") test_repeated_round();
    if (only == "all" || only == "missing_round") test_missing_round();
    if (only == "all" || only == "start_while_running") test_start_while_running();
    if (only == "all" || only == "nonstart_while_armed") test_nonstart_while_armed();
    if (only == "all" || only == "malformed") test_malformed();
    if (only == "all" || only == "disabled_patch") test_disabled_patch();
    if (only == "all" || only == "halted_patch") test_halted_patch();
    if (only == "all" || only == "share_full") test_share_full();
    if (only == "all" || only == "service_order") test_service_order();
    if (only == "all" || only == "start_after_end") test_start_after_end();
    if (only == "all" || only == "flush_mid_traffic") test_flush_mid_traffic();
    if (only == "all" || only == "reset_mid_packet") test_reset_mid_packet();
    if (only == "all" || only == "r5_ingress_stamp") r5_ingress_stamp();
    if (only == "all" || only == "random") test_random(200_000);

    $display("PASS tb_syn_ingress");
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
