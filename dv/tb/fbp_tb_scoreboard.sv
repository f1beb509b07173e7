module fbp_tb_scoreboard
  import fbp_pkg::*;
  import fbp_tb_pkg::*;
#(
    parameter int unsigned Patches = 8,
    parameter int unsigned Guaranteed = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   syn_tvalid_i,
    input logic                   syn_tready_i,
    input logic [AXIS_DATA_W-1:0] syn_tdata_i,
    input logic [ SYN_USER_W-1:0] syn_tuser_i,
    input logic                   syn_tlast_i,

    input logic                   frm_tvalid_i,
    input logic                   frm_tready_i,
    input logic [AXIS_DATA_W-1:0] frm_tdata_i,
    input logic                   frm_tlast_i,

    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic                  pready_i,
    input logic [APB_DATA_W-1:0] prdata_i,
    input logic                  pslverr_i
);

  localparam int unsigned MaxPatches = MAX_PATCHES;

  longint now = 0;

  // interface state of each patch, from the port rules
  patch_state_e state[MaxPatches];
  int unsigned expected_round[MaxPatches];
  int unsigned end_round[MaxPatches];
  bit end_seen[MaxPatches];
  int experiment[MaxPatches];
  int record_experiment[MaxPatches];
  bit enable[MaxPatches];
  int unsigned window[MaxPatches];
  int unsigned commit[MaxPatches];
  bit ctrl_enable;
  longint arrival[MaxPatches][longint];

  // counters of the register map
  int unsigned rounds_count[MaxPatches];
  int unsigned drops_count[MaxPatches];
  int unsigned repeats_count[MaxPatches];
  int unsigned faults_count[MaxPatches];
  int unsigned commits_count[MaxPatches];
  int unsigned failures_count[MaxPatches];
  int unsigned late_count[MaxPatches];
  int unsigned max_latency[MaxPatches];
  bit faulted_since_flush[MaxPatches];
  int unsigned malformed_count;

  // The flush bit is not defined for the flush that clearing enable starts, so the end of that
  // flush is taken from P_STATUS alone.
  bit implicit_flush[MaxPatches];

  // A round holds its share slot for at least seven cycles after its last beat, so a first beat
  // within ShareHeld cycles of it surely finds it there. Later releases depend on the former's
  // load, so only tests that send one patch's packets back to back rely on this rule.
  localparam int unsigned ShareSlots = 2;
  localparam int unsigned ShareHeld = 6;
  localparam int unsigned DetectorRounds = 16;

  longint share_arrival[MaxPatches][$];

  // Stored rounds are counted only where a test turns this on, because the count falls at the
  // commit and the scoreboard sees only the record that follows it.
  bit memory_check[MaxPatches];
  int unsigned stored[MaxPatches];

  // record on the frame port, from its first offer until it is taken
  bit frm_offered = 0;
  longint frm_offer_cycle;
  logic [63:0] frm_held;

  // In a fault record only these fields may be nonzero: cause, fault, first round and patch.
  localparam logic [63:0] FaultFields = 64'h01C0_0000_200F_FFFF;

  // faults and records
  // first beat of the packet that faulted the patch, or the flush write
  longint halt_time[MaxPatches];
  longint judged_beat;

  bit fault_due[MaxPatches];
  int unsigned fault_cause[MaxPatches];
  int unsigned fault_round[MaxPatches];
  bit fault_reported[MaxPatches];
  int fault_experiment[MaxPatches];
  bit carried_due[MaxPatches];
  int unsigned carried_cause[MaxPatches];
  int unsigned carried_round[MaxPatches];
  int unsigned fault_records;
  int unsigned next_round[MaxPatches];
  bit sequence_open[MaxPatches];
  expect_t expected[MaxPatches][$];
  observed_t observed[MaxPatches][$];
  bit extras[MaxPatches];
  int unsigned compared[MaxPatches];
  int unsigned extra_records[MaxPatches];

  // every record a job may report, by patch, experiment, job, node, iterations and failed flag
  typedef struct {
    int unsigned observables;
    int unsigned next;
  } outcome_t;

  outcome_t outcome[longint];
  string allowed[longint];
  int unsigned node[MaxPatches];
  int unsigned loaded_jobs[MaxPatches];
  int loaded_experiment[MaxPatches];

  // latency statistics over the test
  int unsigned latency_max = 0;
  longint latency_sum = 0;
  int unsigned latency_records = 0;
  int unsigned late_records = 0;
  int unsigned deadline = DEADLINE_CYCLES;
  longint longest_wait = 0;

  // stamp counter alignment
  bit time_known = 0;
  longint time_offset;

  function automatic void reset_model();
    for (int p = 0; p < MaxPatches; p++) begin
      state[p] = ST_DISABLED;
      expected_round[p] = 0;
      end_seen[p] = 0;
      experiment[p] = -1;
      record_experiment[p] = 0;
      enable[p] = 0;
      window[p] = 8;
      commit[p] = 4;
      arrival[p].delete();
      clear_counters(p);
      fault_due[p] = 0;
      fault_reported[p] = 0;
      carried_due[p] = 0;
      sequence_open[p] = 0;
      node[p] = 0;
      share_arrival[p].delete();
      memory_check[p] = 0;
      stored[p] = 0;
      implicit_flush[p] = 0;
    end
    ctrl_enable = 1;
    malformed_count = 0;
    fault_records = 0;
    time_known = 0;
  endfunction

  function automatic void clear_counters(int p);
    rounds_count[p] = 0;
    drops_count[p] = 0;
    repeats_count[p] = 0;
    faults_count[p] = 0;
    commits_count[p] = 0;
    failures_count[p] = 0;
    late_count[p] = 0;
    max_latency[p] = 0;
    faulted_since_flush[p] = 0;
  endfunction

  function automatic void clear_expected();
    for (int p = 0; p < MaxPatches; p++) begin
      expected[p].delete();
      observed[p].delete();
      extras[p] = 0;
      compared[p] = 0;
      extra_records[p] = 0;
      node[p] = 0;
      loaded_jobs[p] = 0;
      loaded_experiment[p] = -1;
    end
    outcome.delete();
    allowed.delete();
    latency_max = 0;
    latency_sum = 0;
    latency_records = 0;
    late_records = 0;
    longest_wait = 0;
  endfunction

  initial begin
    reset_model();
    clear_expected();
  end

  function automatic void add_expected(expect_t e);
    if (int'(e.experiment) != loaded_experiment[e.patch]) begin
      loaded_experiment[e.patch] = int'(e.experiment);
      loaded_jobs[e.patch] = 0;
    end
    e.job = loaded_jobs[e.patch]++;
    expected[e.patch].push_back(e);
  endfunction

  function automatic longint job_key(int unsigned p, int unsigned e, int unsigned job,
                                     int unsigned at);
    return (longint'(p) << 40) | (longint'(e & 8'hFF) << 32) | (longint'(job & 12'hFFF) << 20) |
        (longint'(at & 20'hFFFFF));
  endfunction

  function automatic longint outcome_key(longint job, int unsigned iterations, bit failed);
    return (job << 7) | (longint'(iterations & 6'h3F) << 1) | longint'(failed);
  endfunction

  // O patch experiment job node iterations failed observables next
  function automatic void add_outcome(string line);
    int unsigned f[8];
    longint job;
    if ($sscanf(
            line, "O %h %h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7]
        ) != 8)
      $fatal(1, "sb: unreadable outcome line: %s", line);
    job = job_key(f[0], f[1], f[2], f[3]);
    outcome[outcome_key(job, f[4], f[5][0])] = '{observables: f[6], next: f[7]};
    if (!allowed.exists(job)) allowed[job] = "";
    allowed[job] = {allowed[job], $sformatf(" %0d%s", f[4], f[5][0] ? "f" : "c")};
  endfunction

  function automatic int unsigned outstanding();
    int unsigned total = 0;
    for (int p = 0; p < MaxPatches; p++) total += expected[p].size() + fault_due[p] + carried_due[p];
    return total;
  endfunction

  function automatic void fail_fault(int p, int unsigned cause);
    state[p] = ST_FAULTED;
    fault_due[p] = 1;
    fault_cause[p] = cause;
    fault_round[p] = expected_round[p];
    fault_experiment[p] = experiment[p];
    halt_time[p] = judged_beat;
    faults_count[p]++;
    faulted_since_flush[p] = 1;
  endfunction

  function automatic bit share_full(int p, longint first_beat);
    int unsigned held = 0;
    foreach (share_arrival[p][k]) if (first_beat - share_arrival[p][k] <= ShareHeld) held++;
    return held >= ShareSlots;
  endfunction

  // an accepted round enters the share, then the detector memory
  function automatic void store_round(int p, longint stamp);
    share_arrival[p].push_back(stamp);
    if (share_arrival[p].size() > ShareSlots) void'(share_arrival[p].pop_front());
    if (memory_check[p]) begin
      stored[p]++;
      if (stored[p] > DetectorRounds) fail_fault(p, FAULT_DET_FULL);
    end
  endfunction

  // ingress rules, applied when a packet ends
  function automatic void judge_packet(logic [23:0] user, bit malformed, longint stamp,
                                       longint first_beat);
    int p = int'(user[3:0]);
    int unsigned round = user[19:4];
    bit start = user[20];
    bit last_round = user[21];
    int unsigned ahead;
    judged_beat = first_beat;
    if (p >= int'(Patches)) begin
      malformed_count++;
      return;
    end
    if (malformed) begin
      drops_count[p]++;
      return;
    end
    if (!ctrl_enable) begin
      drops_count[p]++;
      return;
    end
    case (state[p])
      ST_ARMED, ST_ENDING: begin
        if (!start) begin
          drops_count[p]++;
          return;
        end
        if (share_full(p, first_beat)) begin
          fail_fault(p, FAULT_SHARE);
          return;
        end
        experiment[p]++;
        expected_round[p] = (round + 1) & 16'hFFFF;
        end_seen[p] = last_round;
        end_round[p] = round;
        state[p] = last_round ? ST_ENDING : ST_RUNNING;
        rounds_count[p]++;
        arrival[p][round_key(experiment[p], round)] = stamp;
        store_round(p, stamp);
      end
      ST_RUNNING: begin
        if (start) begin
          drops_count[p]++;
          return;
        end
        ahead = (round - expected_round[p]) & 16'hFFFF;
        if (ahead == 0 && share_full(p, first_beat)) begin
          fail_fault(p, FAULT_SHARE);
        end else if (ahead == 0) begin
          expected_round[p] = (round + 1) & 16'hFFFF;
          rounds_count[p]++;
          arrival[p][round_key(experiment[p], round)] = stamp;
          if (last_round) begin
            state[p] = ST_ENDING;
            end_seen[p] = 1;
            end_round[p] = round;
          end
          store_round(p, stamp);
        end else if (ahead <= 32768) begin
          fail_fault(p, FAULT_MISSING);
        end else begin
          repeats_count[p]++;
          drops_count[p]++;
        end
      end
      default: drops_count[p]++;
    endcase
  endfunction

  // register writes that change the port rules
  function automatic void apb_write(logic [15:0] addr, logic [31:0] data);
    if (addr == REG_CTRL) ctrl_enable = data[0];
    if (addr >= REG_PATCH_BASE && addr < REG_PATCH_BASE + REG_PATCH_STRIDE * 16'(Patches)) begin
      int p = int'((addr - REG_PATCH_BASE) / REG_PATCH_STRIDE);
      logic [15:0] offset = (addr - REG_PATCH_BASE) % REG_PATCH_STRIDE;
      if (offset == P_CTRL) begin
        window[p] = data[7:4];
        commit[p] = data[11:8];
        if (data[16]) begin
          if (!(state[p] inside {ST_FLUSHING, ST_FAULTED})) halt_time[p] = now;
          if (state[p] != ST_FLUSHING) implicit_flush[p] = 0;
          state[p]  = ST_FLUSHING;
          enable[p] = data[0];
          return;
        end
        if (data[0] && !enable[p] && state[p] == ST_DISABLED) state[p] = ST_ARMED;
        if (!data[0] && enable[p] && state[p] inside {ST_ARMED, ST_RUNNING, ST_ENDING, ST_FAULTED}) begin
          if (state[p] != ST_FAULTED) halt_time[p] = now;
          state[p] = ST_FLUSHING;
          implicit_flush[p] = 1;
        end
        enable[p] = data[0];
      end
    end
  endfunction

  function automatic void apb_read(logic [15:0] addr, logic [31:0] data, longint cycle);
    if (addr == REG_TIME) begin
      if (!time_known) begin
        time_known  = 1;
        time_offset = cycle - longint'(data[15:0]);
      end else if (16'(cycle - time_offset) != data[15:0])
        $fatal(
            1,
            "sb: TIME read %0d in cycle %0d, expected %0d from an earlier read",
            data[15:0],
            cycle,
            16'(cycle - time_offset)
        );
    end
    if (addr >= REG_PATCH_BASE && addr < REG_PATCH_BASE + REG_PATCH_STRIDE * 16'(Patches)) begin
      int p = int'((addr - REG_PATCH_BASE) / REG_PATCH_STRIDE);
      logic [15:0] offset = (addr - REG_PATCH_BASE) % REG_PATCH_STRIDE;
      if (offset == P_CTRL && state[p] == ST_FLUSHING && !data[16] && !implicit_flush[p]) end_flush(p);
      if (offset == P_STATUS && state[p] == ST_FLUSHING && data[2:0] != 3'(ST_FLUSHING)) end_flush(p);
    end
  endfunction

  // A fault record already offered stays offered and is taken after the flush, ahead of any
  // record of a later fault. Any other fault record of the patch is discarded with the flush.
  function automatic void end_flush(int p);
    state[p] = enable[p] ? ST_ARMED : ST_DISABLED;
    clear_counters(p);
    if (fault_due[p] && frm_offered && frm_held[29] && int'(frm_held[3:0]) == p) begin
      carried_due[p]   = 1;
      carried_cause[p] = fault_cause[p];
      carried_round[p] = fault_round[p];
    end
    fault_due[p] = 0;
    fault_reported[p] = 0;
    sequence_open[p] = 0;
    end_seen[p] = 0;
    record_experiment[p] = experiment[p] + 1;
    share_arrival[p].delete();
    stored[p] = 0;
    implicit_flush[p] = 0;
  endfunction

  // records of the faulted experiment that never come
  function automatic void drop_experiment(int p, int e);
    while (expected[p].size() != 0 && int'(expected[p][0].experiment) <= e)
    void'(expected[p].pop_front());
  endfunction

  function automatic longint round_key(int e, int unsigned round);
    return longint'(e) * 65536 + longint'(round);
  endfunction

  function automatic void check_record(logic [63:0] data, longint offered);
    int p = int'(data[3:0]);
    int unsigned first = data[19:4];
    int unsigned rounds = data[23:20];
    int unsigned latency = data[53:38];
    int unsigned last;
    longint measured;
    observed_t o;

    if (data[63:57] != 0 || data[37:36] != 0)
      $fatal(1, "sb: reserved bits set: %s", record_text(data));
    if (p >= int'(Patches)) $fatal(1, "sb: record of patch %0d: %s", p, record_text(data));
    o.data = data;
    o.offered = offered;
    o.latency = latency;
    observed[p].push_back(o);

    // fault record
    if (data[29]) begin
      if (!fault_due[p] && !carried_due[p])
        $fatal(1, "sb: fault record with no fault of the patch: %s", record_text(data));
      if ((data & ~FaultFields) != 0)
        $fatal(1, "sb: fault record with a field set besides patch, first round and cause: %s",
               record_text(data));
      fault_records++;
      if (carried_due[p]) begin
        if (data[56:54] != 3'(carried_cause[p]) || first != carried_round[p])
          $fatal(1, "sb: fault record %s taken after the flush, expected cause %0d round %04h",
                 record_text(data), carried_cause[p], carried_round[p]);
        carried_due[p] = 0;
        $display("[%0d] sb: %s, taken after the patch's flush", now, record_text(data));
        return;
      end
      if (data[56:54] != 3'(fault_cause[p]) || first != fault_round[p])
        $fatal(1, "sb: fault record %s, expected cause %0d round %04h", record_text(data),
               fault_cause[p], fault_round[p]);
      fault_due[p] = 0;
      fault_reported[p] = 1;
      drop_experiment(p, fault_experiment[p]);
      sequence_open[p] = 0;
      $display("[%0d] sb: %s", now, record_text(data));
      return;
    end
    if (fault_reported[p])
      $fatal(1, "sb: record after the patch's fault record: %s", record_text(data));
    if (data[56:54] != 0) $fatal(1, "sb: fault cause in a decision record: %s", record_text(data));

    // rounds committed once and in order
    if (!sequence_open[p]) begin
      if (!arrival[p].exists(round_key(record_experiment[p], first)))
        $fatal(1, "sb: record starts at a round the patch never accepted: %s", record_text(data));
      sequence_open[p] = 1;
      next_round[p] = first;
    end
    if (first != next_round[p])
      $fatal(1, "sb: record %s, expected first round %04h", record_text(data), next_round[p]);
    if (rounds == 0 || rounds > window[p])
      $fatal(1, "sb: rounds out of range (W %0d): %s", window[p], record_text(data));
    if (!data[28] && rounds != commit[p])
      $fatal(1, "sb: normal record commits %0d, C is %0d", rounds, commit[p]);
    next_round[p] = (first + rounds) & 16'hFFFF;
    last = (first + (data[28] ? rounds : window[p]) - 1) & 16'hFFFF;
    if (!arrival[p].exists(round_key(record_experiment[p], last)))
      $fatal(1, "sb: window's last round %04h not accepted: %s", last, record_text(data));
    if (data[28]) begin
      if (!(end_seen[p] || state[p] == ST_ENDING || record_experiment[p] < experiment[p]))
        $fatal(1, "sb: final record before the end round: %s", record_text(data));
    end

    // latency against the stamp of the window's last round
    measured = offered - arrival[p][round_key(record_experiment[p], last)];
    if (latency != int'(measured % 65536))
      $fatal(1, "sb: latency field %0d, measured %0d cycles: %s", latency, measured,
             record_text(data));
    if (data[27] != (latency > deadline)) $fatal(1, "sb: late flag wrong: %s", record_text(data));
    latency_records++;
    latency_sum += measured;
    if (measured > longint'(latency_max)) latency_max = int'(measured);
    if (data[27]) begin
      late_records++;
      $display("[%0d] sb: late record %s", now, record_text(data));
    end

    commits_count[p]++;
    stored[p] -= stored[p] < rounds ? stored[p] : rounds;
    if (data[26]) failures_count[p]++;
    if (data[27]) late_count[p]++;
    if (latency > max_latency[p]) max_latency[p] = latency;

    // contents against the model at the reported iterations and flag
    if (expected[p].size() == 0) $fatal(1, "sb: unexpected record: %s", record_text(data));
    begin
      expect_t e = expected[p][0];
      longint job;
      longint key;
      if (e.first_round != first || e.rounds != rounds || e.final_job != data[28])
        $fatal(1, "sb: record %s, model %s", record_text(data), expect_text(e));
      if (e.job == 0) node[p] = 0;
      job = job_key(p, e.experiment, e.job, node[p]);
      key = outcome_key(job, data[35:30], data[26]);
      if (!allowed.exists(job))
        $fatal(1, "sb: no model outcome for job %0d of experiment %0d: %s", e.job, e.experiment,
               record_text(data));
      if (!outcome.exists(key))
        $fatal(
            1,
            "sb: record %s, the model allows iterations%s (f failed, c converged)",
            record_text(data),
            allowed[job]
        );
      if (outcome[key].observables != data[25:24])
        $fatal(
            1,
            "sb: record %s, model observables %0d after %0d iterations",
            record_text(data),
            outcome[key].observables,
            data[35:30]
        );
      node[p] = outcome[key].next;
      compared[p]++;
      if (data[35:30] > Guaranteed) extra_records[p]++;
      void'(expected[p].pop_front());
    end

    if (data[28]) begin
      sequence_open[p] = 0;
      if (state[p] == ST_ENDING && record_experiment[p] == experiment[p]) state[p] = ST_ARMED;
      record_experiment[p]++;
      end_seen[p] = 0;
    end
  endfunction

  // monitors sample between the driving edge and the capturing edge
  logic [63:0] syn_user_first;
  longint syn_first_beat;
  int unsigned syn_beats = 0;
  bit syn_malformed = 0;

  initial begin
    forever begin
      @(negedge clk_i);
      #1;
      now++;
      if (!rst_ni) begin
        syn_beats = 0;
        syn_malformed = 0;
        frm_offered = 0;
        continue;
      end

      // syndrome stream
      if (syn_tvalid_i && syn_tready_i) begin
        if (syn_beats == 0) begin
          syn_user_first = 64'(syn_tuser_i);
          syn_first_beat = now;
          syn_malformed  = 0;
        end else if (syn_tuser_i != syn_user_first[23:0]) begin
          syn_malformed = 1;
        end
        syn_beats++;
        if (syn_tlast_i != (syn_beats == ROUND_BEATS)) syn_malformed = 1;
        if (syn_tlast_i) begin
          judge_packet(syn_user_first[23:0], syn_malformed || syn_beats != ROUND_BEATS, now,
                       syn_first_beat);
          syn_beats = 0;
          syn_malformed = 0;
        end
      end

      // register port
      if (psel_i && penable_i && pready_i && !pslverr_i) begin
        if (pwrite_i) apb_write(paddr_i, pwdata_i);
        else apb_read(paddr_i, prdata_i, now);
      end

      // frame-update stream
      if (frm_offered && !frm_tvalid_i) $fatal(1, "sb: tvalid fell before tready");
      if (frm_offered && frm_tdata_i != frm_held) $fatal(1, "sb: tdata changed under backpressure");
      if (frm_tvalid_i && !frm_offered) begin
        frm_offered = 1;
        frm_offer_cycle = now;
        frm_held = frm_tdata_i;
      end
      if (frm_tvalid_i && !frm_tlast_i) $fatal(1, "sb: record without tlast");
      if (frm_tvalid_i && frm_tready_i) begin
        if (now - frm_offer_cycle > longest_wait) longest_wait = now - frm_offer_cycle;
        check_record(frm_tdata_i, frm_offer_cycle);
        frm_offered = 0;
      end
    end
  end

endmodule
