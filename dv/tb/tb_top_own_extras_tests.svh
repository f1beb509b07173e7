// an ending patch's own extras against its final job, and experiments that start and end while it ends

// Patch 4 is the one patch with a weight, and its random syndromes never converge. Patches 0 to 3
// send 16 rounds each at one round per 600 cycles, their windows 9 cycles apart, so their first
// or second jobs take every engine with guaranteed work just before patch 4's final job enters at
// its own job end, and no engine holds extras that it could revoke.
localparam int unsigned OwnExtrasPatch = 4;
localparam int unsigned OwnExtrasQuiet = 4;
localparam int unsigned OwnExtrasSpacing = 9;
localparam int unsigned OwnExtrasLead = 50;

// a round leaves the ingress 5 cycles after its stamp, and its prediction is live 2 cycles later
localparam int unsigned IngressCycles = 5;
localparam int unsigned IngressLive = 2;
localparam int unsigned StageOneAhead = 7;

// revoke pulses on every engine's sideband
bit revoke_watch_started = 0;
int unsigned revoke_pulses = 0;
longint first_revoke = -1;

task automatic watch_revokes();
`ifdef FBP_TB_NETLIST
  $fatal(1, "the own-extras tests read the engines' revoke pulses, which a netlist does not keep");
`endif
  revoke_pulses = 0;
  first_revoke  = -1;
  if (revoke_watch_started) return;
  revoke_watch_started = 1;
  fork
    forever begin
      @(negedge clk_i);
      #1;
      if (!rst_ni) continue;
      for (int e = 0; e < int'(CFG.engines); e++) begin
        if (!gate_revoke[e]) continue;
        revoke_pulses++;
        if (first_revoke < 0) first_revoke = cycle;
        $display("[%0d] own extras: revoke on engine %0d", cycle, e);
      end
    end
  join_none
endtask

// Patch 4's round 0 goes out at the lead plus first_round, and patch k's at the lead plus
// quiet_round and k times the spacing. P_PERIOD and ITER keep their reset values.
task automatic run_own_extras(string name, int unsigned first_round, int unsigned quiet_round);
  if (CFG.engines != 4 || CFG.patches < 5) $fatal(1, "the own-extras tests need the default build");
  bring_up(1);
  u_consumer.ready_percent = 100;
  watch_revokes();
  watch_job_packets(OwnExtrasPatch);
  load_scenario(name);
  enable_patches();
  foreach (setting[p]) if (setting[p].used) u_source.period[p] = PERIOD_DEFAULT;
  u_source.begin_stream(OwnExtrasPatch, OwnExtrasLead + first_round);
  for (int k = 0; k < int'(OwnExtrasQuiet); k++)
    u_source.begin_stream(k, OwnExtrasLead + quiet_round + OwnExtrasSpacing * k);
  wait_streams(60000);
  job_watch = 0;
  check_all_patches();

  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    foreach (u_sb.observed[p][k]) begin
      observed_t o = u_sb.observed[p][k];
      if (p == OwnExtrasPatch) $display("own extras: patch %0d record %0d: %s", p, k, record_text(o.data));
      if (p == OwnExtrasPatch && !o.data[26])
        tb_error($sformatf("own extras: a record of patch %0d converged: %s", p, record_text(o.data)));
      if (o.latency > DEADLINE_CYCLES || o.data[27])
        tb_error($sformatf("own extras: latency %0d above the deadline: %s", o.latency, record_text(o.data)));
    end
  end
  if (u_sb.observed[OwnExtrasPatch].size() != 2)
    $fatal(1, "own extras: patch %0d has %0d records, not its regular and its final one", OwnExtrasPatch,
           u_sb.observed[OwnExtrasPatch].size());
  $display("own extras: %0d records, largest latency %0d cycles, %0d revoke pulses", u_sb.latency_records,
           u_sb.latency_max, revoke_pulses);
endtask

function automatic longint own_end_stamp(int unsigned end_round);
  longint stamp = window_stamp(OwnExtrasPatch, 0, end_round);
  $display("own extras: patch %0d's first job granted %0d cycles after its end round's stamp", OwnExtrasPatch,
           job_grant_cycle - stamp);
  return stamp;
endfunction

// Patch 4 at weight 20 sends rounds 0 to 8 at 600 r, and patches 0 to 3 at weight 0 start at
// 1,993 + 9 k. Patch 4's first job is placed 279 cycles after its window with the 20 extras that
// ITER allows, because the first jobs of patches 0 to 3 are predicted only from 6,465 on. Its end
// round must revoke those extras, so its final job enters from the cut job end rather than at
// 6,523, when patches 0 to 3 hold every engine. The revoke comes while the guaranteed iterations
// run, so the first record reports exactly G.
task automatic test_own_extras_before_end();
  longint end_stamp;
  longint latest;
  longint guaranteed_done;
  int unsigned beats = 0;
  logic [63:0] data;

  run_own_extras("own_extras_before_end", 0, 1993);
  end_stamp = own_end_stamp(16'h2908);
  if (job_grants == 0 || job_grant_cycle >= end_stamp)
    $fatal(1, "own extras: patch %0d's first job was not placed before its end round", OwnExtrasPatch);

  // the halted patch's path: flags a cycle after the round leaves the ingress, the decision within
  // a settling time, the pulse a cycle later, and the testbench's allowance for the stamp
  latest = end_stamp + IngressCycles + 1 + HaltRevoke + 1 + HaltAllowance;
  if (first_revoke >= 0)
    $display("own extras: first revoke pulse %0d cycles after the end round's stamp", first_revoke - end_stamp);
  if (revoke_pulses == 0)
    tb_error($sformatf("own extras: no revoke pulse, expected one within %0d cycles of the end round",
                       latest - end_stamp));
  else if (revoke_pulses != 1 || first_revoke < end_stamp || first_revoke > latest)
    tb_error($sformatf("own extras: %0d revoke pulses, the first %0d cycles after the end round, expected one within %0d",
                       revoke_pulses, first_revoke - end_stamp, latest - end_stamp));

  // iteration G ends no earlier than G passes over the window's beats after the last flit
  for (int s = 0; s < 8; s++) beats += image_word(0, s % ProfilePhases, 1, 0)[55:48];
  if (beats < PIPE_DEPTH) beats = PIPE_DEPTH;
  guaranteed_done = job_last_flit + Guaranteed * beats;
  if (first_revoke >= 0 && first_revoke >= guaranteed_done)
    $fatal(1, "own extras: the revoke came %0d cycles after iteration %0d could end", first_revoke - guaranteed_done,
           Guaranteed);
  data = u_sb.observed[OwnExtrasPatch][0].data;
  if (data[35:30] != Guaranteed)
    tb_error($sformatf("own extras: patch %0d's first record ran %0d iterations, expected %0d: %s", OwnExtrasPatch,
                       data[35:30], Guaranteed, record_text(data)));
  report_latency(1);
endtask

// Patch 4 at weight 63 sends rounds 0 to 8 at 360 + 600 r, and patches 0 to 3 at weight 0 start
// at 9 k. Patches 0 to 3 take every engine with their first jobs, so patch 4's first job, its only
// regular one, waits and is placed 45 cycles after its end round's stamp, as the first engine
// opens. Rules 1 to 4 would give it 14 extras, a job end 2,353 cycles after its window, and its
// final job would find every engine taken by the second jobs of patches 0 to 3. Its own end round
// limits it to s_end + FORM - WIND_DOWN, which leaves no room for an extra, so nothing is reserved
// for any patch to revoke and the first record reports exactly G.
task automatic test_own_extras_after_end();
  longint end_stamp;
  logic [63:0] data;

  run_own_extras("own_extras_after_end", 360, 0);
  end_stamp = own_end_stamp(16'h2B08);
  if (job_grants == 0 || job_grant_cycle < end_stamp + IngressCycles + IngressLive + StageOneAhead)
    $fatal(1, "own extras: patch %0d's first job was granted %0d cycles after its end round, before the round was seen",
           OwnExtrasPatch, job_grant_cycle - end_stamp);
  if (revoke_pulses != 0)
    tb_error($sformatf("own extras: %0d revoke pulses, the first %0d cycles after patch %0d's end round",
                       revoke_pulses, first_revoke - end_stamp, OwnExtrasPatch));
  data = u_sb.observed[OwnExtrasPatch][0].data;
  if (data[35:30] != Guaranteed)
    tb_error($sformatf("own extras: patch %0d's regular record ran %0d iterations, expected %0d: %s",
                       OwnExtrasPatch, data[35:30], Guaranteed, record_text(data)));
  report_latency(1);
endtask

// The rounds of own_extras_after_end with patch 4 led by 402 - k cycles, so its regular job is
// granted exactly k cycles after its end round leaves the ingress, for k from 0 to 7. The round
// leaves when the former is offered its first beat, three cycles after its stamp while no other
// round is stored. Stage 3 reads the ending state five cycles before a placement, so the own-end
// limit applies from six cycles after the round leaves the ingress. A job placed sooner reserves
// the 14 extras of own_extras_after_end, its job end lies after s_end + FORM, and the end round's
// revocation takes the extras back in the first settled cycle after the placement, while the
// guaranteed iterations run. A job placed later has no room for an extra and nothing to revoke.
// Either way the regular record reports exactly G and the final record is on time.
localparam int unsigned IngressOffer = 3;
localparam int unsigned UnseenLead = 402;
localparam int unsigned UnseenLast = 7;
localparam int unsigned OwnLimitFrom = 6;

task automatic test_own_extras_end_unseen();
  int unsigned revoked_runs = 0;
  int unsigned limited_runs = 0;

  for (int unsigned after = 0; after <= UnseenLast; after++) begin
    longint end_stamp;
    longint left;
    longint expected_revoke;
    logic [63:0] data;

    run_own_extras("own_extras_after_end", UnseenLead - after, 0);
    end_stamp = own_end_stamp(16'h2B08);
    left = end_stamp + IngressOffer;
    if (job_grants == 0 || job_grant_cycle != left + after)
      $fatal(1, "own extras: patch %0d's first job was granted %0d cycles after its end round left the ingress, not %0d",
             OwnExtrasPatch, job_grant_cycle - left, after);

    // placement, settling time, decision and the pulse a cycle later
    expected_revoke = job_grant_cycle + PlacementDelay + 1;
    if (after < OwnLimitFrom) begin
      revoked_runs++;
      if (revoke_pulses == 0)
        tb_error($sformatf("own extras: placed %0d cycles after the end round left the ingress, no revoke pulse, expected one %0d cycles after the grant",
                           after, expected_revoke - job_grant_cycle));
      else if (revoke_pulses != 1 || first_revoke != expected_revoke)
        tb_error($sformatf("own extras: placed %0d cycles after the end round left the ingress, %0d revoke pulses, the first %0d cycles after the grant, expected one %0d cycles after it",
                           after, revoke_pulses, first_revoke - job_grant_cycle, expected_revoke - job_grant_cycle));
    end else begin
      limited_runs++;
      if (revoke_pulses != 0)
        tb_error($sformatf("own extras: placed %0d cycles after the end round left the ingress, under the own-end limit, %0d revoke pulses, the first %0d cycles after the grant",
                           after, revoke_pulses, first_revoke - job_grant_cycle));
    end

    data = u_sb.observed[OwnExtrasPatch][0].data;
    if (data[35:30] != Guaranteed)
      tb_error($sformatf("own extras: placed %0d cycles after the end round left the ingress, the regular record ran %0d iterations, expected %0d: %s",
                         after, data[35:30], Guaranteed, record_text(data)));
    report_latency(1);
  end
  $display("own extras: %0d placements revoked, %0d under the own-end limit", revoked_runs, limited_runs);
endtask

// Patch 7 ends an experiment one round after a window, and its final job enters at the job end
// of that window's job and waits for an engine while patches 0 to 6 decode at one round per 600
// cycles at weight 63. Before the final job is placed, patch 7 sends a new experiment: one round
// with start and end 478 cycles after its end round, or a start round 278 cycles after it and an
// end round 600 cycles later. The new experiment's final job enters at the old final job's end.
// Leads, gaps and the experiment lengths come from the model's timetable, in which no job is
// revoked, the old final job is placed after the new end round is seen and the new final job's
// job end lies 2,387 and 2,212 cycles after its stamp.
localparam int unsigned EndingPatch = 7;

typedef int unsigned ending_leads_t[8];

int unsigned ending_grants;
longint ending_grant_cycle[$];

task automatic watch_ending_grants();
`ifdef FBP_TB_NETLIST
  $fatal(1, "the ending experiment tests read the scheduler's grants, which a netlist does not keep");
`endif
  ending_grant_cycle.delete();
  fork
    while (job_watch) begin
      @(negedge clk_i);
      #1;
      if (!rst_ni) continue;
`ifndef FBP_TB_NETLIST
      if (u_dut.u_load_check.grant_i.valid && int'(u_dut.u_load_check.grant_i.patch) == EndingPatch)
        ending_grant_cycle.push_back(cycle);
`endif
    end
  join_none
endtask

task automatic run_ending_experiment(string name, ending_leads_t leads, int unsigned base, int unsigned first_rounds,
                                     int unsigned gap, int unsigned second_rounds);
  longint old_end;
  longint new_end;
  longint old_final_grant;
  int unsigned regular_jobs = (first_rounds - 8) / 4 + 1;
  int unsigned records = regular_jobs + 2;

  if (CFG.engines != 4 || CFG.patches != 8) $fatal(1, "the ending experiment tests need the default build");
  bring_up(1);
  u_consumer.ready_percent = 100;
  watch_revokes();
  job_watch = 1;
  watch_ending_grants();
  load_scenario(name);
  enable_patches();
  foreach (setting[p]) if (setting[p].used) u_source.period[p] = PERIOD_DEFAULT;

  // patch 7's gaps: the period, then the gap to the new experiment
  for (int unsigned k = 0; k + 1 < first_rounds; k++) u_source.cadence[EndingPatch].push_back(PERIOD_DEFAULT);
  u_source.cadence[EndingPatch].push_back(gap);
  u_source.cadence[EndingPatch].push_back(PERIOD_DEFAULT);
  foreach (leads[p]) u_source.begin_stream(p, leads[p]);
  wait_streams(80000);
  job_watch = 0;
  check_all_patches();

  // the generator starts patch 7's experiments at rounds base + 200h and base + 300h
  old_end = window_stamp(EndingPatch, 0, (base + 16'h0200 + first_rounds - 1) & 16'hFFFF);
  new_end = window_stamp(EndingPatch, 1, (base + 16'h0300 + second_rounds - 1) & 16'hFFFF);
  if (ending_grant_cycle.size() != regular_jobs + 2)
    $fatal(1, "ending experiment: %0d grants of patch %0d, expected %0d", ending_grant_cycle.size(), EndingPatch,
           regular_jobs + 2);
  old_final_grant = ending_grant_cycle[regular_jobs];
  $display("ending experiment: old end round at %0d, new end round %0d cycles later, old final job granted %0d cycles after the new end round, new final job %0d cycles after it",
           old_end, new_end - old_end, old_final_grant - new_end, ending_grant_cycle[regular_jobs + 1] - new_end);
  if (old_final_grant <= new_end + IngressCycles + IngressLive + StageOneAhead)
    $fatal(1, "ending experiment: the old final job was granted %0d cycles after the new end round, before the scheduler saw it",
           old_final_grant - new_end);

  if (u_sb.observed[EndingPatch].size() != records)
    $fatal(1, "ending experiment: patch %0d has %0d records, expected %0d", EndingPatch,
           u_sb.observed[EndingPatch].size(), records);
  foreach (u_sb.observed[EndingPatch][k]) begin
    observed_t o = u_sb.observed[EndingPatch][k];
    $display("ending experiment: patch %0d record %0d: %s", EndingPatch, k, record_text(o.data));
  end
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    foreach (u_sb.observed[p][k]) begin
      observed_t o = u_sb.observed[p][k];
      if (o.latency > DEADLINE_CYCLES || o.data[27])
        tb_error($sformatf("ending experiment: latency %0d above the deadline: %s", o.latency, record_text(o.data)));
    end
  end
  // the old final job is the last placed job of a patch still ending with the new end round, so
  // its extras, if it reserved any, go in the first settled cycle after its placement
  if (revoke_pulses > 1 || (revoke_pulses == 1 && first_revoke != old_final_grant + PlacementDelay + 1))
    tb_error($sformatf("ending experiment: %0d revoke pulses, the first %0d cycles after the old final grant, expected at most one %0d cycles after it",
                       revoke_pulses, first_revoke - old_final_grant, PlacementDelay + 1));
  $display("ending experiment: %0d revoke pulses", revoke_pulses);
  report_latency(1);
endtask

task automatic test_ending_experiment_single();
  run_ending_experiment("ending_experiment_single", '{425, 200, 275, 500, 50, 125, 575, 350}, 16'h3000, 9, 478, 1);
endtask

task automatic test_ending_experiment_pair();
  run_ending_experiment("ending_experiment_pair", '{425, 500, 350, 575, 275, 200, 50, 125}, 16'h3400, 13, 278, 2);
endtask

`TB_TOP_TEST(own_extras_before_end)
`TB_TOP_TEST(own_extras_after_end)
`TB_TOP_TEST(own_extras_end_unseen)
`TB_TOP_TEST(ending_experiment_single)
`TB_TOP_TEST(ending_experiment_pair)
