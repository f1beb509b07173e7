`timescale 1ns / 100ps
module tb_det_former;
  import fbp_pkg::*;

  // model functions take integer patch, profile and phase numbers and use their low bits only
  /* verilator lint_off UNUSEDSIGNAL */

  localparam fbp_cfg_t CFG = FBP_DEFAULT_CFG;
  localparam int unsigned P = CFG.patches;
  localparam int unsigned C = CHECKS_PER_ROUND;
  localparam int unsigned D = DETS_PER_ROUND;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned ROUND_PERIOD = 600;

  typedef logic [C-1:0] checks_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic round_valid;
  logic round_ready;
  fbp_round_beat_t round_beat;
  logic det_valid;
  logic det_ready;
  fbp_det_round_t det_round;
  logic table_valid;
  logic table_ready;
  fbp_table_flit_t table_flit;
  logic fence_ack;
  logic [P-1:0] pending_valid;
  profile_t [P-1:0] pending_profile;
  phase_t [P-1:0] pending_phase;
  round_t [P-1:0] pending_round;
  logic [P-1:0] select_taken;
  logic [P-1:0] flush;
  logic [P-1:0] active_valid;
  profile_t [P-1:0] active_profile;
  phase_t [P-1:0] active_phase;
  round_t [P-1:0] boundary_round;
  logic [PROFILES-1:0] profile_busy;

  fbp_det_former #(
      .CFG(CFG)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .round_valid_i    (round_valid),
      .round_ready_o    (round_ready),
      .round_beat_i     (round_beat),
      .det_valid_o      (det_valid),
      .det_ready_i      (det_ready),
      .det_round_o      (det_round),
      .table_valid_i    (table_valid),
      .table_ready_o    (table_ready),
      .table_flit_i     (table_flit),
      .fence_ack_o      (fence_ack),
      .pending_valid_i  (pending_valid),
      .pending_profile_i(pending_profile),
      .pending_phase_i  (pending_phase),
      .pending_round_i  (pending_round),
      .select_taken_o   (select_taken),
      .flush_i          (flush),
      .active_valid_o   (active_valid),
      .active_profile_o (active_profile),
      .active_phase_o   (active_phase),
      .boundary_round_o (boundary_round),
      .profile_busy_o   (profile_busy)
  );

  // reference tables, as written through the table port
  logic [15:0] def_terms[PROFILES][PHASES][D][DET_TERMS];
  int unsigned def_checks[PROFILES][PHASES];
  int unsigned def_dets[PROFILES][PHASES];
  int unsigned def_phases[PROFILES];

  // reference patch state
  bit m_started[P];
  bit m_active[P];
  int unsigned m_profile[P];
  int unsigned m_start_phase[P];
  int unsigned m_phase[P];
  round_t m_start[P];
  round_t m_boundary[P];
  checks_t m_history[P][int];
  fbp_det_round_t expected[P][$];
  bit expect_take[P];

  // observation
  fbp_det_round_t observed[$];
  int unsigned out_cycles[$];
  int unsigned cycle;
  int unsigned ready_percent;
  int unsigned fences_sent;
  int unsigned fences_acked;
  int unsigned flits_accepted;
  int unsigned outputs_seen;
  int unsigned flush_count[P];
  int unsigned seed;
  bit random_flush_on;
  bit ing_flushed[P];
  bit abort_traffic;
  int unsigned first_beat_cycle;
  int unsigned round_stalls;

  // clock, watchdog and output checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: stopped after %0d cycles", cycle);
  end

  // inputs change at the falling edge and are sampled half a cycle later, before the rising edge
  task automatic settle();
    #0.5;
  endtask

  initial begin : monitor
    forever begin
      @(negedge clk);
      settle();
      if (!rst_n) continue;
      if (round_valid && !round_ready) round_stalls++;
      if (det_valid && det_ready) begin
        int unsigned p;
        fbp_det_round_t want;
        p = int'(det_round.patch);
        if (p >= P) $fatal(1, "output of patch %0d", p);
        if (expected[p].size() == 0) $fatal(1, "unexpected round %p", det_round);
        want = expected[p].pop_front();
        if (det_round !== want) begin
          $display(
              "expected round %0d start %b last %b stamp %0d profile %0d phase %0d since %0d/%0d",
              want.round, want.start, want.last_round, want.stamp, want.profile, want.phase,
              want.since_start, want.since_swap);
          $display(
              "observed round %0d start %b last %b stamp %0d profile %0d phase %0d since %0d/%0d",
              det_round.round, det_round.start, det_round.last_round, det_round.stamp,
              det_round.profile, det_round.phase, det_round.since_start, det_round.since_swap);
          $display("detectors of the phase %0d", def_dets[want.profile][want.phase]);
          for (int unsigned d = 0; d < D; d++) begin
            if (det_round.detectors[d] !== want.detectors[d] ||
                det_round.enables[d] !== want.enables[d]) begin
              $display("  detector %0d value %b/%b enable %b/%b", d, det_round.detectors[d],
                       want.detectors[d], det_round.enables[d], want.enables[d]);
            end
          end
          $fatal(1, "round mismatch, patch %0d round %0d", p, want.round);
        end
        observed.push_back(det_round);
        out_cycles.push_back(cycle);
        outputs_seen++;
      end
      for (int unsigned p = 0; p < P; p++) begin
        if (select_taken[p]) begin
          if (!expect_take[p]) $fatal(1, "selection of patch %0d taken unexpectedly", p);
          expect_take[p]   = 1'b0;
          pending_valid[p] = 1'b0;
        end
        if (flush[p]) begin
          expected[p].delete();
          model_flush(p);
        end
      end
      if (fence_ack) fences_acked++;
      if (table_valid && table_ready) flits_accepted++;
      if (det_valid && det_round.enables != '0 && !profile_busy[det_round.profile]) begin
        $fatal(1, "profile %0d of a formed round not marked busy", det_round.profile);
      end
    end
  end

  initial begin : ready_driver
    forever begin
      @(negedge clk);
      det_ready = $urandom_range(99) < ready_percent;
    end
  end

  // reference model
  // a flush keeps the profile selection
  function automatic void model_flush(int unsigned p);
    m_started[p] = 1'b0;
    m_phase[p] = 0;
    m_start[p] = '0;
    m_boundary[p] = '0;
    m_history[p].delete();
    flush_count[p]++;
  endfunction

  function automatic int unsigned saturate(round_t distance);
    return (distance > 7) ? 7 : int'(distance);
  endfunction

  function automatic checks_t count_mask(int unsigned count);
    checks_t mask;
    for (int unsigned c = 0; c < C; c++) mask[c] = c < count;
    return mask;
  endfunction

  // profile selection, phase and boundaries of a round, then its detectors
  function automatic fbp_det_round_t model_round(int unsigned p, round_t r, bit start,
                                                 bit last_round, stamp_t stamp, checks_t bits);
    fbp_det_round_t out;
    bit fresh;
    bit take;
    bit selected;
    int unsigned profile;
    int unsigned phase;
    round_t to_start;
    round_t to_boundary;

    fresh = !m_started[p] || start;
    take  = pending_valid[p] && (fresh || (round_t'(r - pending_round[p]) < 16'h8000));
    if (take) begin
      m_active[p] = 1'b1;
      m_profile[p] = int'(pending_profile[p]);
      m_start_phase[p] = int'(pending_phase[p]);
      phase = int'(pending_phase[p]);
      expect_take[p] = 1'b1;
    end else if (fresh) begin
      phase = m_start_phase[p];
    end else begin
      phase = m_phase[p] + 1;
      if (phase >= def_phases[m_profile[p]]) phase = 0;
    end
    if (fresh) begin
      m_start[p] = r;
      m_history[p].delete();
    end
    if (fresh || take) m_boundary[p] = r;
    m_started[p] = 1'b1;
    m_phase[p] = phase;
    profile = m_profile[p];
    selected = m_active[p];

    if (selected && phase < PHASES)
      m_history[p][int'(r)] = bits & count_mask(def_checks[profile][phase]);
    else m_history[p][int'(r)] = '0;

    to_start = r - m_start[p];
    to_boundary = r - m_boundary[p];
    out = '0;
    out.patch = patch_t'(p);
    out.round = r;
    out.start = start;
    out.last_round = last_round;
    out.stamp = stamp;
    out.profile = profile_t'(profile);
    out.phase = phase_t'(phase);
    out.since_start = SINCE_W'(saturate(to_start));
    out.since_swap = SINCE_W'(saturate(to_boundary));
    if (!selected || phase >= PHASES) return out;

    for (int unsigned d = 0; d < def_dets[profile][phase]; d++) begin
      bit parity;
      bit disabled;
      parity   = 1'b0;
      disabled = 1'b0;
      for (int unsigned t = 0; t < DET_TERMS; t++) begin
        fbp_det_term_t term;
        term = def_terms[profile][phase][d][t];
        if (!term.valid) continue;
        if (round_t'(term.offset) > to_start) begin
          if (term.start_rule) disabled = 1'b1;
        end else if (round_t'(term.offset) > to_boundary) begin
          if (term.swap_rule == SWAP_KEEP)
            parity ^= outcome(p, r - round_t'(term.offset), term.check);
          else if (term.swap_rule == SWAP_DISABLE) disabled = 1'b1;
        end else begin
          parity ^= outcome(p, r - round_t'(term.offset), term.check);
        end
      end
      out.enables[d]   = !disabled;
      out.detectors[d] = !disabled && parity;
    end
    return out;
  endfunction

  function automatic bit outcome(int unsigned p, round_t r, logic [CHECK_W-1:0] check);
    if (!m_history[p].exists(int'(r))) $fatal(1, "model read round %0d of patch %0d", r, p);
    if (int'(check) >= C) return 1'b0;
    return m_history[p][int'(r)][check];
  endfunction

  // table port
  task automatic send_flit(fbp_table_kind_e kind, int unsigned profile, int unsigned phase,
                           int unsigned index, logic [TABLE_DATA_W-1:0] data, int unsigned gaps);
    @(negedge clk);
    if (gaps > 0 && $urandom_range(99) < gaps) repeat ($urandom_range(3, 1)) @(negedge clk);
    table_valid = 1'b1;
    table_flit.kind = kind;
    table_flit.profile = profile_t'(profile);
    table_flit.phase = phase_t'(phase);
    table_flit.index = TABLE_INDEX_W'(index);
    table_flit.data = data;
    settle();
    while (!table_ready) begin
      @(negedge clk);
      settle();
    end
    @(posedge clk);
    #0.1;
    table_valid = 1'b0;
  endtask

  task automatic send_fence(int unsigned profile);
    int unsigned guard;
    send_flit(TABLE_FENCE, profile, 7, 0, '0, 0);
    fences_sent++;
    guard = 0;
    while (fences_acked != fences_sent) begin
      @(posedge clk);
      guard++;
      if (guard > 20) $fatal(1, "fence not acknowledged");
    end
  endtask

  task automatic send_slot_header(int unsigned profile, int unsigned phases, int unsigned gaps);
    logic [TABLE_DATA_W-1:0] word;
    word = {$urandom, $urandom};
    word[7:0] = 8'(phases);
    def_phases[profile] = phases;
    send_flit(TABLE_SLOT_HEADER, profile, 7, 0, word, gaps);
  endtask

  task automatic send_phase_header(int unsigned profile, int unsigned phase, int unsigned checks,
                                   int unsigned dets, int unsigned gaps);
    logic [TABLE_DATA_W-1:0] word;
    word = {8'h0, 8'($urandom_range(8, 1)), 16'($urandom_range(288)), 16'(dets), 16'(checks)};
    def_checks[profile][phase] = checks > C ? C : checks;
    def_dets[profile][phase] = dets > D ? D : dets;
    send_flit(TABLE_PHASE_HEADER, profile, phase, 0, word, gaps);
  endtask

  // every detector word of a phase, in random order and mixed with other kinds
  task automatic send_detectors(int unsigned profile, int unsigned phase, int unsigned gaps);
    int unsigned order[$];
    for (int unsigned i = 0; i < D * WORDS_PER_DET; i++) order.push_back(i);
    order.shuffle();
    foreach (order[n]) begin
      int unsigned d;
      int unsigned w;
      logic [TABLE_DATA_W-1:0] word;
      d = order[n] / WORDS_PER_DET;
      w = order[n] % WORDS_PER_DET;
      for (int unsigned q = 0; q < TERMS_PER_WORD; q++) begin
        word[16*q+:16] = def_terms[profile][phase][d][4*w+q];
      end
      if ($urandom_range(19) == 0) begin
        send_flit(fbp_table_kind_e'(3'($urandom_range(5, 3))), profile, phase, $urandom_range(23), {
                  $urandom, $urandom}, gaps);
      end
      send_flit(TABLE_DETECTORS, profile, phase, order[n], word, gaps);
    end
  endtask

  function automatic logic [15:0] random_term(int unsigned profile, int unsigned phase);
    fbp_det_term_t term;
    int unsigned   offset;
    int unsigned   source;
    int unsigned   phases;
    term = '0;
    offset = $urandom_range(6);
    phases = def_phases[profile] == 0 ? 1 : def_phases[profile];
    source = (phase + 6 * phases - offset) % phases;
    term.valid = $urandom_range(9) < 7;
    term.offset = 3'(offset);
    term.start_rule = 1'($urandom_range(1));
    term.swap_rule = 2'($urandom_range(2));
    if ($urandom_range(9) == 0 || def_checks[profile][source] == 0) begin
      term.check = CHECK_W'($urandom_range(C - 1));
    end else begin
      term.check = CHECK_W'($urandom_range(def_checks[profile][source] - 1));
    end
    return term;
  endfunction

  task automatic load_random_profile(int unsigned profile, int unsigned phases, int unsigned gaps);
    send_slot_header(profile, phases, gaps);
    for (int unsigned ph = 0; ph < PHASES; ph++) begin
      int unsigned checks;
      int unsigned dets;
      checks = $urandom_range(3) == 0 ? C : $urandom_range(C, 1);
      dets   = $urandom_range(2) == 0 ? D : $urandom_range(D);
      send_phase_header(profile, ph, checks, dets, gaps);
    end
    for (int unsigned ph = 0; ph < PHASES; ph++) begin
      for (int unsigned d = 0; d < D; d++) begin
        for (int unsigned t = 0; t < DET_TERMS; t++)
        def_terms[profile][ph][d][t] = random_term(profile, ph);
      end
      send_detectors(profile, ph, gaps);
    end
    send_fence(profile);
  endtask

  // ingress side
  function automatic checks_t random_checks();
    checks_t bits;
    for (int unsigned w = 0; w < (C + 31) / 32; w++) bits[32*w+:32] = $urandom;
    return bits;
  endfunction

  // one round, five beats with optional gaps; the model runs in the cycle after the first beat
  task automatic send_round(int unsigned p, round_t r, bit start, bit last_round, checks_t bits,
                            int unsigned gaps, bit immediate = 1'b0);
    logic [ROUND_BEATS*AXIS_DATA_W-1:0] words;
    stamp_t stamp;
    bit killed;
    bit model_due;
    words = '0;
    words[C-1:0] = bits;
    words[ROUND_BEATS*AXIS_DATA_W-1:C] = $urandom;
    stamp = stamp_t'($urandom);
    killed = 1'b0;
    model_due = 1'b0;
    for (int unsigned b = 0; b < ROUND_BEATS; b++) begin
      if (!(immediate && b == 0)) @(negedge clk);
      if (b != 1 && gaps > 0 && $urandom_range(99) < gaps)
        repeat ($urandom_range(4, 1)) @(negedge clk);
      round_valid = 1'b1;
      round_beat.patch = patch_t'(p);
      round_beat.round = r;
      round_beat.start = start;
      round_beat.last_round = last_round;
      round_beat.stamp = stamp;
      round_beat.beat = 3'(b);
      round_beat.last = b == ROUND_BEATS - 1;
      round_beat.data = words[b*AXIS_DATA_W+:AXIS_DATA_W];
      forever begin
        settle();
        if (model_due) begin
          model_due = 1'b0;
          killed |= flush[p];
          if (!killed && !abort_traffic) begin
            expected[p].push_back(model_round(p, r, start, last_round, stamp, bits));
          end
        end
        if (abort_traffic || (round_ready && rst_n)) break;
        @(negedge clk);
      end
      if (abort_traffic) break;
      if (b == 0) begin
        killed = flush[p];
        model_due = 1'b1;
        first_beat_cycle = cycle;
      end
      @(posedge clk);
      #0.1;
      round_valid = 1'b0;
    end
    round_valid = 1'b0;
  endtask

  task automatic set_pending(int unsigned p, int unsigned profile, int unsigned phase,
                             round_t effective);
    pending_valid[p]   = 1'b1;
    pending_profile[p] = profile_t'(profile);
    pending_phase[p]   = phase_t'(phase);
    pending_round[p]   = effective;
  endtask

  task automatic drain(int unsigned limit);
    int unsigned guard;
    bit busy;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      busy = 1'b0;
      for (int unsigned p = 0; p < P; p++) if (expected[p].size() != 0) busy = 1'b1;
      if (guard > limit) $fatal(1, "rounds not delivered within %0d cycles", limit);
    end while (busy);
    repeat (3) @(posedge clk);
    if (profile_busy != '0) $fatal(1, "profiles %b busy with no round inside", profile_busy);
  endtask

  task automatic check_active(int unsigned p);
    if (active_valid[p] !== m_active[p] || (m_active[p] && int'(active_profile[p]) != m_profile[p]) ||
        int'(active_phase[p]) != m_phase[p] || boundary_round[p] !== m_boundary[p]) begin
      $fatal(1, "active state of patch %0d: %b %0d %0d %0d, expected %b %0d %0d %0d", p,
             active_valid[p], active_profile[p], active_phase[p], boundary_round[p], m_active[p],
             m_profile[p], m_phase[p], m_boundary[p]);
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    round_valid = 1'b0;
    table_valid = 1'b0;
    flush = '0;
    pending_valid = '0;
    repeat (cycles) @(negedge clk);
    for (int unsigned p = 0; p < P; p++) begin
      expected[p].delete();
      expect_take[p] = 1'b0;
      model_flush(p);
      m_active[p] = 1'b0;
      m_profile[p] = 0;
      m_start_phase[p] = 0;
    end
    for (int unsigned pr = 0; pr < PROFILES; pr++) begin
      def_phases[pr] = 0;
      for (int unsigned ph = 0; ph < PHASES; ph++) begin
        def_checks[pr][ph] = 0;
        def_dets[pr][ph]   = 0;
      end
    end
    fences_sent = 0;
    fences_acked = 0;
    rst_n = 1'b1;
  endtask

  task automatic pulse_flush(int unsigned p);
    @(negedge clk);
    flush[p] = 1'b1;
    ing_flushed[p] = 1'b1;
    @(negedge clk);
    flush[p] = 1'b0;
  endtask

  // random experiments on every patch, with swaps, ends, restarts and flushes
  task automatic random_traffic(int unsigned rounds, int unsigned gaps);
    bit running[P];
    round_t next_round[P];
    for (int unsigned p = 0; p < P; p++) begin
      running[p] = 1'b0;
      ing_flushed[p] = 1'b0;
    end
    for (int unsigned n = 0; n < rounds; n++) begin
      int unsigned p;
      bit start;
      bit last_round;
      if (abort_traffic) return;
      p = $urandom_range(P - 1);
      if (ing_flushed[p]) running[p] = 1'b0;
      ing_flushed[p] = 1'b0;
      start = !running[p];
      if (start) begin
        next_round[p] = round_t'($urandom);
        if ($urandom_range(4) != 0 || !m_active[p]) begin
          int unsigned profile;
          profile = $urandom_range(PROFILES - 1);
          set_pending(p, profile, $urandom_range(def_phases[profile] - 1), round_t'($urandom));
        end
      end else if (!pending_valid[p] && $urandom_range(9) == 0) begin
        int unsigned profile;
        profile = $urandom_range(PROFILES - 1);
        set_pending(p, profile, $urandom_range(def_phases[profile] - 1),
                    next_round[p] + round_t'($urandom_range(6)) - round_t'(2));
      end
      last_round = $urandom_range(29) == 0;
      send_round(p, next_round[p], start, last_round, random_checks(), gaps);
      running[p] = !last_round;
      next_round[p]++;
      if ($urandom_range(3) == 0) repeat ($urandom_range(40)) @(posedge clk);
    end
  endtask

  initial begin : random_flusher
    forever begin
      @(posedge clk);
      if (random_flush_on && rst_n && !abort_traffic && $urandom_range(399) == 0) begin
        pulse_flush($urandom_range(P - 1));
      end
    end
  end

  // checks of directed tests against explicit values
  function automatic fbp_det_round_t take_observed(int unsigned p, round_t r);
    fbp_det_round_t seen;
    foreach (observed[i]) begin
      if (int'(observed[i].patch) == p && observed[i].round == r) begin
        seen = observed[i];
        observed.delete(i);
        return seen;
      end
    end
    $fatal(1, "round %0d of patch %0d not observed", r, p);
    return seen;
  endfunction

  function automatic void expect_detector(fbp_det_round_t seen, int unsigned d, bit value,
                                          bit enable, string name);
    if (seen.detectors[d] !== value || seen.enables[d] !== enable) begin
      $fatal(1, "%s: round %0d detector %0d is %b/%b, expected %b/%b", name, seen.round, d,
             seen.detectors[d], seen.enables[d], value, enable);
    end
  endfunction

  // terms reaching before the start, with stale outcomes of an earlier experiment in every row
  task automatic r10_start_boundary();
    int unsigned p;
    round_t first;
    checks_t bits[8];
    p = 3;
    send_slot_header(2, 1, 0);
    send_phase_header(2, 0, C, D, 0);
    for (int unsigned d = 0; d < D; d++) begin
      for (int unsigned t = 0; t < DET_TERMS; t++) def_terms[2][0][d][t] = '0;
      def_terms[2][0][d][0] = {1'b1, 2'd0, 1'(d / 7 % 2), 3'(d % 7), CHECK_W'(3 * d % C)};
      if (d >= 48) def_terms[2][0][d][1] = {1'b1, 2'd0, 1'b0, 3'd0, CHECK_W'(C - 1 - d)};
    end
    send_detectors(2, 0, 0);
    send_fence(2);

    for (int unsigned pass = 0; pass < 3; pass++) begin
      // experiment of ones
      set_pending(p, 2, 0, '0);
      first = round_t'($urandom);
      for (int unsigned i = 0; i < 9; i++)
      send_round(p, first + round_t'(i), i == 0, i == 8, '1, 0);
      drain(2000);
      observed.delete();
      if (pass == 1) pulse_flush(p);
      if (pass != 0) set_pending(p, 2, 0, '0);

      // new experiment right behind it
      first = round_t'($urandom);
      for (int unsigned i = 0; i < 8; i++) begin
        bits[i] = random_checks();
        send_round(p, first + round_t'(i), i == 0, 1'b0, bits[i], $urandom_range(30));
      end
      drain(2000);
      for (int unsigned i = 0; i < 8; i++) begin
        fbp_det_round_t seen;
        seen = take_observed(p, first + round_t'(i));
        if (int'(seen.since_start) != i || int'(seen.since_swap) != i) begin
          $fatal(1, "r10_start_boundary: round %0d since %0d/%0d", i, seen.since_start,
                 seen.since_swap);
        end
        for (int unsigned d = 0; d < D; d++) begin
          int unsigned k;
          bit value;
          bit enable;
          k = d % 7;
          enable = 1'b1;
          value = 1'b0;
          if (k > i) enable = (d / 7 % 2) == 0;
          else value = bits[i-k][3*d%C];
          if (d >= 48) value ^= bits[i][C-1-d];
          expect_detector(seen, d, value && enable, enable, "r10_start_boundary");
        end
      end
      observed.delete();
    end
    $display("r10_start_boundary: three passes checked");
  endtask

  // swap to a new profile mid-experiment, keep, drop and disable
  task automatic swap_rules();
    int unsigned p;
    round_t first;
    round_t swap;
    checks_t bits[24];
    p = 5;
    send_slot_header(0, 1, 10);
    send_phase_header(0, 0, 200, D, 10);
    for (int unsigned d = 0; d < D; d++) begin
      for (int unsigned t = 0; t < DET_TERMS; t++) def_terms[0][0][d][t] = random_term(0, 0);
    end
    send_detectors(0, 0, 10);
    send_slot_header(1, 1, 10);
    send_phase_header(1, 0, C, D, 10);
    for (int unsigned d = 0; d < D; d++) begin
      for (int unsigned t = 0; t < DET_TERMS; t++) def_terms[1][0][d][t] = '0;
      def_terms[1][0][d][0] = {1'b1, 2'd0, 1'b0, 3'd0, CHECK_W'(d)};
      def_terms[1][0][d][5] = {1'b1, 2'(d / 6 % 3), 1'b1, 3'(1 + d % 6), CHECK_W'(150 + d)};
    end
    send_detectors(1, 0, 10);
    send_fence(1);

    set_pending(p, 0, 0, '0);
    first = round_t'($urandom);
    swap  = first + 12;
    for (int unsigned i = 0; i < 24; i++) begin
      if (i == 10) set_pending(p, 1, 0, swap);
      bits[i] = random_checks();
      send_round(p, first + round_t'(i), i == 0, 1'b0, bits[i], 20);
      if (i == 11 && active_profile[p] != 0)
        $fatal(1, "swap_rules: swapped before the effective round");
      if (i == 12) check_active(p);
    end
    drain(2000);
    for (int unsigned i = 12; i < 24; i++) begin
      fbp_det_round_t seen;
      int unsigned since_swap;
      seen = take_observed(p, first + round_t'(i));
      since_swap = i - 12;
      if (seen.profile != 1 || int'(seen.since_swap) != (since_swap > 7 ? 7 : since_swap) ||
          seen.since_start != 7) begin
        $fatal(1, "swap_rules: round %0d tagged profile %0d since %0d/%0d", i, seen.profile,
               seen.since_start, seen.since_swap);
      end
      for (int unsigned d = 0; d < D; d++) begin
        int unsigned k;
        int unsigned rule;
        int unsigned check;
        bit value;
        bit enable;
        k = 1 + d % 6;
        rule = d / 6 % 3;
        check = 150 + d;
        value = bits[i][d];
        enable = 1'b1;
        if (k > since_swap) begin
          if (rule == 0) value ^= bits[i-k][check] && check < 200;
          else if (rule == 2) enable = 1'b0;
        end else begin
          value ^= bits[i-k][check];
        end
        expect_detector(seen, d, value && enable, enable, "swap_rules");
      end
    end
    observed.delete();
    $display("swap_rules: keep, drop and disable checked over 12 rounds after the swap");
  endtask

  // a selection whose effective round lies far ahead must wait for it
  task automatic swap_far_ahead();
    int unsigned p;
    round_t first;
    p = 6;
    set_pending(p, 0, 0, '0);
    first = round_t'($urandom);
    send_round(p, first, 1'b1, 1'b0, random_checks(), 5);
    drain(2000);
    set_pending(p, 1, 0, first + round_t'(20_000));
    for (int unsigned i = 1; i < 8; i++) begin
      send_round(p, first + round_t'(i), 1'b0, 1'b0, random_checks(), 5);
    end
    drain(2000);
    if (active_profile[p] != 0) $fatal(1, "swap_far_ahead: swapped 20,000 rounds early");
    observed.delete();
    $display("swap_far_ahead: a selection 20,000 rounds ahead was not taken");
  endtask

  // phase sequence for every phase count, with and without a starting phase
  task automatic phase_wrap();
    for (int unsigned phases = 1; phases <= PHASES; phases++) begin
      int unsigned profile;
      int unsigned p;
      int unsigned first_phase;
      round_t first;
      profile = phases % PROFILES;
      p = phases % P;
      send_slot_header(profile, phases, 0);
      first_phase = $urandom_range(phases - 1);
      set_pending(p, profile, first_phase, '0);
      first = round_t'($urandom);
      for (int unsigned i = 0; i < 3 * phases + 4; i++) begin
        send_round(p, first + round_t'(i), i == 0, 1'b0, random_checks(), 0);
        if (int'(active_phase[p]) != (first_phase + i) % phases) begin
          $fatal(1, "phase_wrap: %0d phases, round %0d has phase %0d", phases, i, active_phase[p]);
        end
      end
      drain(2000);
      for (int unsigned i = 0; i < 3 * phases + 4; i++) begin
        fbp_det_round_t seen;
        seen = take_observed(p, first + round_t'(i));
        if (int'(seen.phase) != (first_phase + i) % phases) begin
          $fatal(1, "phase_wrap: %0d phases, round %0d formed with phase %0d", phases, i,
                 seen.phase);
        end
      end
      pulse_flush(p);
    end
    observed.delete();
    $display("phase_wrap: phase counts 1 to 6 checked");
  endtask

  // rounds of eight patches back to back, returns cycles per round in steady state
  task automatic back_to_back(int unsigned per_patch, output real per_round);
    int unsigned base;
    int unsigned first_out;
    int unsigned last_out;
    round_t first[P];
    for (int unsigned p = 0; p < P; p++) begin
      set_pending(p, p % 3, 0, '0);
      first[p] = round_t'($urandom);
    end
    base = out_cycles.size();
    for (int unsigned n = 0; n < per_patch; n++) begin
      for (int unsigned p = 0; p < P; p++)
      send_round(p, first[p] + round_t'(n), n == 0, 1'b0, random_checks(), 0);
    end
    drain(4000);
    first_out = out_cycles[base+P];
    last_out  = out_cycles[out_cycles.size()-1];
    per_round = real'(last_out - first_out) / real'(out_cycles.size() - base - P - 1);
    for (int unsigned p = 0; p < P; p++) pulse_flush(p);
    observed.delete();
  endtask

  // table words arriving while rounds are formed change nothing and slow nothing
  task automatic table_while_forming();
    real quiet;
    real busy;
    int unsigned accepted;
    int unsigned quiet_cycles[$];
    int unsigned busy_cycles[$];
    int unsigned base;
    ready_percent = 100;
    base = out_cycles.size();
    back_to_back(8, quiet);
    for (int unsigned i = base; i < out_cycles.size(); i++)
      quiet_cycles.push_back(out_cycles[i] - out_cycles[base]);
    accepted = flits_accepted;
    base = out_cycles.size();
    fork
      back_to_back(8, busy);
      begin
        send_slot_header(3, 2, 0);
        for (int unsigned ph = 0; ph < 2; ph++) begin
          send_phase_header(3, ph, $urandom_range(C, 1), D, 0);
          for (int unsigned d = 0; d < D; d++) begin
            for (int unsigned t = 0; t < DET_TERMS; t++)
            def_terms[3][ph][d][t] = random_term(3, ph);
          end
          send_detectors(3, ph, 0);
        end
        send_fence(3);
      end
    join
    for (int unsigned i = base; i < out_cycles.size(); i++)
      busy_cycles.push_back(out_cycles[i] - out_cycles[base]);
    if (flits_accepted - accepted < 200)
      $fatal(1, "table_while_forming: only %0d flits taken", flits_accepted - accepted);
    if (quiet_cycles.size() != busy_cycles.size())
      $fatal(1, "table_while_forming: round count changed");
    foreach (quiet_cycles[i]) if (quiet_cycles[i] != busy_cycles[i]) quiet_cycles[0] = 1;
    if (quiet_cycles[0] != 0) begin
      $fatal(1, "table_while_forming: output timing changed, %0f against %0f cycles a round", busy,
             quiet);
    end

    // the new slot forms as loaded
    set_pending(6, 3, 1, '0);
    for (int unsigned i = 0; i < 10; i++)
      send_round(6, round_t'(100 + i), i == 0, 1'b0, random_checks(), 10);
    drain(2000);
    pulse_flush(6);
    observed.delete();
    $display("table_while_forming: %0d table flits, timing unchanged at %0f cycles a round",
             flits_accepted - accepted, busy);
  endtask

  // flush of a round in capture, in forming and held at the output
  task automatic flush_mid_traffic();
    round_t r;
    int unsigned seen;
    ready_percent = 100;
    set_pending(4, 0, 0, '0);
    set_pending(5, 0, 0, '0);
    send_round(5, 16'd500, 1'b1, 1'b0, random_checks(), 0);
    r = 16'd40;

    // during the beats
    fork
      send_round(4, r, 1'b1, 1'b0, random_checks(), 0);
      begin
        repeat (2) @(posedge clk);
        pulse_flush(4);
      end
    join
    set_pending(4, 0, 0, '0);
    send_round(5, 16'd501, 1'b0, 1'b0, random_checks(), 0);

    // while forming
    send_round(4, r + 1, 1'b1, 1'b0, random_checks(), 0);
    repeat (15) @(posedge clk);
    pulse_flush(4);
    set_pending(4, 0, 0, '0);

    // held at the output behind backpressure
    drain(500);
    ready_percent = 0;
    repeat (2) @(posedge clk);
    send_round(4, r + 2, 1'b1, 1'b0, random_checks(), 0);
    send_round(5, 16'd502, 1'b0, 1'b0, random_checks(), 0);
    repeat (80) @(posedge clk);
    if (!det_valid || det_round.patch != 4) begin
      $fatal(1, "flush_mid_traffic: round not held at the output (%b %0d %0d)", det_valid,
             det_round.patch, det_round.round);
    end
    seen = outputs_seen;
    pulse_flush(4);
    ready_percent = 100;
    drain(500);
    if (outputs_seen != seen + 1)
      $fatal(1, "flush_mid_traffic: %0d rounds after the flush", outputs_seen - seen);

    // the patch starts again
    set_pending(4, 1, 0, '0);
    for (int unsigned i = 0; i < 8; i++)
      send_round(4, r + 3 + round_t'(i), i == 0, 1'b0, random_checks(), 0);
    drain(1000);
    check_active(4);
    pulse_flush(4);
    pulse_flush(5);
    observed.delete();
    $display("flush_mid_traffic: flushes in capture, forming and output checked");
  endtask

  // reset in mid-round, then a first beat in the first cycle out of reset
  task automatic reset_mid_round();
    int unsigned at;
    int unsigned released;
    ready_percent = 70;
    at = $urandom_range(300, 60);
    abort_traffic = 1'b0;
    fork
      random_traffic(80, 20);
      begin
        repeat (at) @(posedge clk);
        while (!(round_valid && round_beat.beat == 3'd2)) @(posedge clk);
        @(negedge clk);
        abort_traffic = 1'b1;
        rst_n = 1'b0;
      end
    join
    do_reset(3);
    abort_traffic = 1'b0;
    released = cycle;
    set_pending(2, 1, 0, '0);
    send_round(2, 16'd7, 1'b1, 1'b0, random_checks(), 0, 1'b1);
    if (first_beat_cycle != released) begin
      $fatal(1, "reset_mid_round: first beat taken %0d cycles after reset",
             first_beat_cycle - released);
    end
    drain(500);
    observed.delete();
    for (int unsigned pr = 0; pr < PROFILES; pr++)
      load_random_profile(pr, $urandom_range(PHASES, 1), 30);
    random_traffic(60, 20);
    drain(8000);
    observed.delete();
    $display("reset_mid_round: reset after %0d cycles of traffic", at);
  endtask

  // eight patches at one round per period, aligned and staggered
  task automatic throughput();
    real per_round;
    int unsigned worst;
    int unsigned stalls;
    round_t first[P];
    ready_percent = 100;
    back_to_back(16, per_round);
    $display("throughput: %0.2f cycles a round back to back", per_round);
    if (per_round > 26.0) $fatal(1, "throughput: %0.2f cycles a round", per_round);

    for (int unsigned p = 0; p < P; p++) begin
      set_pending(p, p % 3, 0, '0);
      first[p] = round_t'($urandom);
    end
    worst = 0;
    stalls = 0;
    round_stalls = 0;
    for (int unsigned wave = 0; wave < 12; wave++) begin
      int unsigned begin_cycle;
      begin_cycle = cycle;
      for (int unsigned p = 0; p < P; p++) begin
        int unsigned stagger;
        stagger = wave < 6 ? 0 : ROUND_PERIOD / P;
        while (cycle < begin_cycle + p * stagger) @(posedge clk);
        send_round(p, first[p] + round_t'(wave), wave == 0, 1'b0, random_checks(), 0);
      end
      drain(ROUND_PERIOD);
      if (wave >= 6) stalls += round_stalls;
      round_stalls = 0;
      if (cycle - begin_cycle > worst && wave < 6) worst = cycle - begin_cycle;
      if (cycle - begin_cycle >= ROUND_PERIOD)
        $fatal(1, "throughput: wave %0d took %0d cycles", wave, cycle - begin_cycle);
      while (cycle < begin_cycle + ROUND_PERIOD) @(posedge clk);
    end
    if (stalls != 0) $fatal(1, "throughput: staggered rounds stalled %0d times", stalls);
    for (int unsigned p = 0; p < P; p++) pulse_flush(p);
    observed.delete();
    $display("throughput: an aligned wave of eight rounds drains in %0d cycles", worst);
  endtask

  // counts above 288 checks and 96 detectors are clamped, and detector words from index 288 on
  // and phase headers of phases 6 and 7 are ignored
  task automatic table_limits();
    for (int unsigned pr = 0; pr < PROFILES; pr++) begin
      send_phase_header(pr, $urandom_range(def_phases[pr] - 1), $urandom_range(65535, C + 1),
                        $urandom_range(65535, D + 1), 0);
      for (int unsigned n = 0; n < 8; n++) begin
        send_flit(TABLE_DETECTORS, pr, $urandom_range(def_phases[pr] - 1),
                  $urandom_range((1 << TABLE_INDEX_W) - 1, D * WORDS_PER_DET), {$urandom, $urandom}, 0);
        send_flit(TABLE_PHASE_HEADER, pr, $urandom_range(7, PHASES), 0, {$urandom, $urandom}, 0);
      end
      send_fence(pr);
    end
    random_traffic(200, 10);
    drain(20000);
    for (int unsigned p = 0; p < P; p++) pulse_flush(p);
    observed.delete();
    $display("table_limits: %0d rounds checked", outputs_seen);
  endtask

  initial begin
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", only)) only = "";
    cycle = 0;
    ready_percent = 100;
    random_flush_on = 1'b0;
    abort_traffic = 1'b0;
    round_stalls = 0;

    // a falling edge applies the asynchronous reset before the first clock edge
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    round_valid = 1'b0;
    round_beat = '0;
    table_valid = 1'b0;
    table_flit = '0;
    pending_valid = '0;
    pending_profile = '0;
    pending_phase = '0;
    pending_round = '0;
    flush = '0;
    det_ready = 1'b1;
    for (int unsigned p = 0; p < P; p++) flush_count[p] = 0;
    do_reset(4);
    @(posedge clk);

    for (int unsigned pr = 0; pr < PROFILES; pr++) load_random_profile(pr, pr + 3, 30);

    if (only == "" || only == "random") begin
      ready_percent   = 60;
      random_flush_on = 1'b1;
      random_traffic(600, 25);
      random_flush_on = 1'b0;
      drain(20000);
      ready_percent = 100;
      for (int unsigned p = 0; p < P; p++) pulse_flush(p);
      observed.delete();
      $display("random: %0d rounds checked", outputs_seen);
    end
    if (only == "" || only == "r10_start_boundary") r10_start_boundary();
    if (only == "" || only == "swap_rules") swap_rules();
    if (only == "" || only == "swap_far_ahead") swap_far_ahead();
    if (only == "" || only == "phase_wrap") phase_wrap();
    if (only == "" || only == "flush_mid_traffic") flush_mid_traffic();
    if (only == "" || only == "table_while_forming") table_while_forming();
    if (only == "" || only == "throughput") throughput();
    if (only == "" || only == "reset_mid_round") reset_mid_round();
    if (only == "" || only == "table_limits") table_limits();

    $display("PASS tb_det_former");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
