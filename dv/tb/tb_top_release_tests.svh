// Cycles from the port event to the halt. The interface fixes none, so this is the testbench's
// allowance for the register write or the ingress check to reach the patch state.
localparam int unsigned HaltAllowance = 4;

// a halted candidate is revoked 1 to 9 cycles after the halt rises
localparam int unsigned HaltRevoke = 9;
localparam int unsigned PredictionDrop = 8;
localparam int unsigned PlacementDelay = 9;

// The netlist has no window manager ports, so a gate-level build binds no syndrome check.
task automatic report_syndrome_check(bit require_converged);
  if (!fbp_syndrome_pkg::bound) begin
    $display("syndrome check: not bound in this build, so no converged result was checked");
    return;
  end
  $display("syndrome check: %0d converged results, %0d enabled checks, %0d history rounds, %0d failed results",
           fbp_syndrome_pkg::converged_results, fbp_syndrome_pkg::checks_compared,
           fbp_syndrome_pkg::histories_compared, fbp_syndrome_pkg::failed_results);
  if (require_converged && fbp_syndrome_pkg::converged_results == 0)
    tb_error("syndrome check: no converged result was checked");
endtask

// Patches 0 to 3 never converge at the largest weight and reserve extras. Patches 4 to 7 run two
// experiments of eight rounds, each a final job that no prediction announces, so they revoke
// those extras. The frame port is held for stretches longer than the charge and wind-down of the
// longest job the scenario can place, so engines end jobs whose results cannot leave while the
// next jobs are placed on them.
task automatic test_held_results();
  int unsigned extra = 0;
  int unsigned cut = 0;
  int unsigned longest = 0;
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("held_results");
  foreach (setting[p]) begin
    int unsigned extras = setting[p].weight == 0 ? 0 : MaximumIterations - Guaranteed;
    int unsigned job = fbp_pkg::charge(setting[p].window, Guaranteed, extras) + WIND_DOWN;
    if (setting[p].used && job > longest) longest = job;
  end
  u_consumer.hold_min = longest + 300;
  u_consumer.hold_max = longest + 1100;
  u_consumer.open_min = 100;
  u_consumer.open_max = 500;
  enable_patches();
  for (int p = 0; p < 8; p++) set_period(p, 600);
  for (int p = 0; p < 4; p++) u_source.begin_stream(p, 50 + 20 * p);
  for (int p = 4; p < 8; p++) u_source.begin_stream(p, 180 + 10 * (p - 4));
  wait_streams(150000);
  check_all_patches();
  report_latency(0);

  for (int p = 0; p < 4; p++) begin
    foreach (u_sb.observed[p][k]) begin
      logic [63:0] data = u_sb.observed[p][k].data;
      if (data[35:30] > Guaranteed) extra++;
      if (data[35:30] > Guaranteed && data[35:30] < MaximumIterations) cut++;
      $display("held: patch %0d record %0d ran %0d iterations, latency %0d", p, k, data[35:30],
               data[53:38]);
    end
  end
  $display("held: %0d holds, longest %0d cycles, a record waited up to %0d cycles, the longest job %0d cycles",
           u_consumer.holds, u_consumer.longest_hold, u_sb.longest_wait, longest);
  $display("held: %0d records of patches 0 to 3 with extras, %0d of them ended before %0d", extra,
           cut, MaximumIterations);
  if (u_sb.longest_wait <= longest)
    tb_error($sformatf("held: no record waited longer than the longest job's %0d cycles (longest %0d)",
                       longest, u_sb.longest_wait));
  if (extra == 0) tb_error("held: patches 0 to 3 ran no extra iteration");
  report_syndrome_check(1);
  u_consumer.clear_holds();
endtask

// stamp of the last round of a patch's window, as the scoreboard measured it
function automatic longint window_stamp(int p, int unsigned experiment, int unsigned last);
  longint key = u_sb.round_key(experiment, last);
  if (!u_sb.arrival[p].exists(key)) $fatal(1, "no arrival of round %04h of patch %0d", last, p);
  return u_sb.arrival[p][key];
endfunction

// One engine, period 600, the scenario of fault_revocation with patch 1's P_PERIOD zero.
// Software flushes patch 0 while its first job holds extras and runs its guaranteed iterations,
// and patch 1's first job waits for the engine. The halted patch's extras are revoked, but its
// guaranteed part still ends the reservation, so patch 1 is placed once both have passed.
task automatic test_flush_revocation();
  int unsigned Period = 600;
  int unsigned Lead0 = 50;
  int unsigned Lead1 = 450;
  int unsigned Start0 = 16'h0D00;
  int unsigned Start1 = 16'h0D40;
  observed_t plain[$];
  longint stamp0;
  longint stamp1;
  longint flushed;
  longint guaranteed_end;
  longint free;
  longint earliest;
  longint offered;
  int unsigned bound;
  int unsigned window;
  int unsigned commit;
  logic [31:0] stale;
  logic [31:0] control;
  int unsigned beats = 0;
  if (CFG.engines != 1) $fatal(1, "flush_revocation needs the one-engine build (ENGINES=1)");

  // without a flush
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("fault_revocation");
  enable_patches();
  set_period(0, Period);
  set_unpredicted_period(1, Period);
  u_source.begin_stream(0, Lead0);
  u_source.begin_stream(1, Lead1);
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  plain = u_sb.observed[1];
  window = setting[0].window;
  commit = setting[0].commit;

  // the flush is written once the round after patch 0's first window has arrived
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("fault_revocation");
  enable_patches();
  set_period(0, Period);
  set_unpredicted_period(1, Period);
  u_source.begin_stream(0, Lead0);
  u_source.begin_stream(1, Lead1);
  wait_sent(0, window + 1);
  u_source.stop_stream(0);
  reg_write(patch_reg(0, P_CTRL), p_ctrl_value(1, window, commit, 1));
  flushed = u_sb.halt_time[0];
  do reg_read(patch_reg(0, P_CTRL), control); while (control[16]);
  forget_first_experiment(0);
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  reg_read(REG_STALE, stale);

  if (u_sb.observed[0].size() != 0)
    tb_error($sformatf("flush: patch 0 has %0d records after its flush", u_sb.observed[0].size()));
  if (stale != 1) tb_error($sformatf("flush: STALE %0d, expected the one result of patch 0", stale));

  // patch 1's records keep their contents
  if (u_sb.observed[1].size() != plain.size() || plain.size() == 0) begin
    tb_error($sformatf("flush: patch 1 has %0d records, %0d without the flush",
                       u_sb.observed[1].size(), plain.size()));
    return;
  end
  foreach (plain[k]) begin
    if (record_key(plain[k].data) != record_key(u_sb.observed[1][k].data))
      tb_error($sformatf("flush: patch 1 record %0d differs\n  plain   %s\n  flushed %s", k,
                         record_text(plain[k].data), record_text(u_sb.observed[1][k].data)));
  end

  // Patch 0 is placed 7 to 16 cycles after its entry, so its guaranteed part ends between those
  // bounds. The reservation is cut to REVOKE cycles after the revocation, or to the guaranteed end
  // and the unload when that is later. Patch 1 is placed within 9 cycles of the free engine and
  // its record follows within its charge and the wind-down.
  stamp0 = window_stamp(0, 0, (Start0 + window - 1) & 16'hFFFF);
  stamp1 = window_stamp(1, 0, (Start1 + window - 1) & 16'hFFFF);
  guaranteed_end = stamp0 + FORM_ALLOWANCE + 16 + CHARGE_LOAD + Guaranteed * iteration_slots(window) +
      PIPE_DEPTH;
  free = flushed + HaltAllowance + HaltRevoke + REVOKE_CYCLES;
  if (free < guaranteed_end + CHARGE_UNLOAD) free = guaranteed_end + CHARGE_UNLOAD;
  bound = int'(free + PlacementDelay + charge(window) + WIND_DOWN - stamp1);
  offered = u_sb.observed[1][0].offered;

  // Patch 1 cannot start before the earliest guaranteed end and the unload, and its own twelve
  // iterations take at least twelve passes over its window's beats.
  for (int s = 0; s < window; s++) beats += image_word(0, s % ProfilePhases, 1, 0)[55:48];
  if (beats < PIPE_DEPTH) beats = PIPE_DEPTH;
  earliest = stamp0 + FORM_ALLOWANCE + 7 + CHARGE_LOAD + Guaranteed * iteration_slots(window) + PIPE_DEPTH +
      CHARGE_UNLOAD + Guaranteed * beats;
  $display("flush: written %0d cycles after patch 0's window, patch 1 first latency %0d without the flush, %0d with it, bound %0d",
           flushed - stamp0, plain[0].latency, u_sb.observed[1][0].latency, bound);
  if (plain[0].latency <= bound)
    tb_error("flush: patch 1 did not wait behind patch 0's extras in the run without the flush");
  if (u_sb.observed[1][0].latency > bound)
    tb_error($sformatf("flush: patch 1's first record came %0d cycles after its last round, past %0d",
                       u_sb.observed[1][0].latency, bound));
  if (offered < earliest)
    tb_error($sformatf("flush: patch 1's first record came %0d cycles before patch 0's guaranteed part could end",
                       earliest - offered));

  halt_prediction(1);
endtask

// the most extras whose charged time fits in spare cycles
function automatic int unsigned extras_within(longint spare, int unsigned window);
  int unsigned count = 0;
  while (count < MaximumIterations && longint'(extra_time(count + 1, window)) <= spare) count++;
  return count;
endfunction

// One engine, period 600. Patch 1's P_PERIOD is zero, so patch 0's first job reserves the 20
// extras that ITER allows, and it holds them when the patch is halted by a missing round or by a
// flush about 600 cycles after its window. The halt cuts the reservation to the guaranteed end
// and the unload. Patch 1's first window ends 526 cycles after patch 0's, so its job waits for
// that cut and is placed as the engine opens, about 1,010 cycles after patch 0's window and long
// after the halt. Rule 2 then allows it 17 extras, below the ITER limit, while patch 0's
// predicted next job would have allowed only 14. Patch 1 never converges, so its first record
// reports the extras.
task automatic halt_prediction(bit flush);
  int unsigned Period = 600;
  int unsigned Lead0 = 50;
  int unsigned Lead1 = 576;
  int unsigned Start0 = 16'h1600;
  int unsigned Start1 = 16'h1640;
  string what = flush ? "flush" : "fault";
  int unsigned window0;
  int unsigned window1;
  int unsigned credit;
  longint stamp0;
  longint stamp1;
  longint halt;
  longint entry1;
  longint opens;
  longint latest;
  longint predicted0;
  int unsigned fewest;
  int unsigned most;
  int unsigned live_limit;
  int unsigned extra;
  logic [31:0] control;
  logic [31:0] stale;
  logic [63:0] data;

  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("halt_prediction");
  window0 = setting[0].window;
  window1 = setting[1].window;
  enable_patches();
  set_period(0, Period);
  set_unpredicted_period(1, Period);
  u_source.begin_stream(0, Lead0);
  u_source.begin_stream(1, Lead1);
  if (flush) begin
    wait_sent(0, window0 + 1);
    u_source.stop_stream(0);
    reg_write(patch_reg(0, P_CTRL), p_ctrl_value(1, window0, setting[0].commit, 1));
    do reg_read(patch_reg(0, P_CTRL), control); while (control[16]);
    forget_first_experiment(0);
  end else begin
    while (u_source.sent[0] < window0) @(negedge clk_i);
    u_source.skip_count[0] = 1;
    wait_sent(0, window0 + 1);
    if (u_sb.state[0] != ST_FAULTED) $fatal(1, "the skipped round did not fault the model");
    u_source.stop_stream(0);
  end
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  reg_read(REG_STALE, stale);
  if (stale != 1) tb_error($sformatf("%s: STALE %0d, expected the one result of patch 0", what, stale));
  if (u_sb.observed[1].size() == 0) $fatal(1, "%s: patch 1 has no record", what);

  // Patch 0 is placed 7 to 16 cycles after its entry, and its cut reservation opens the engine
  // LOAD_OVERLAP cycles before its guaranteed end and the unload. Patch 1 must be waiting by
  // then, and the revocation and the prediction drop must both come earlier.
  stamp0 = window_stamp(0, 0, (Start0 + window0 - 1) & 16'hFFFF);
  stamp1 = window_stamp(1, 0, (Start1 + window1 - 1) & 16'hFFFF);
  halt = u_sb.halt_time[0];
  entry1 = stamp1 + FORM_ALLOWANCE;
  opens = stamp0 + FORM_ALLOWANCE + 7 + charge(window0) - LOAD_OVERLAP;
  latest = opens + 9 + PlacementDelay;
  if (halt + HaltAllowance + HaltRevoke + REVOKE_CYCLES >= opens + LOAD_OVERLAP || entry1 + 16 > opens ||
      halt + HaltAllowance + PredictionDrop >= opens)
    $fatal(1, "%s: halt %0d, entry %0d and opening %0d do not give the timing the test is built on",
           what, halt - stamp0, entry1 - stamp0, opens - stamp0);

  // rule 2 at the earliest and the latest placement must give one count below the credit and the
  // ITER limit, and the dropped prediction must have allowed fewer
  most = extras_within(stamp1 + DEADLINE_CYCLES - opens - charge(window1) - WIND_DOWN - 8, window1);
  fewest = extras_within(stamp1 + DEADLINE_CYCLES - latest - charge(window1) - WIND_DOWN - 8, window1);
  credit = setting[1].weight < 32 ? setting[1].weight : 32;
  if (fewest != most || most >= MaximumIterations - Guaranteed || most >= credit)
    $fatal(1, "%s: rule 2 gives %0d to %0d extras, not one count below the ITER limit of %0d and the credit of %0d",
           what, fewest, most, MaximumIterations - Guaranteed, credit);
  predicted0 = stamp0 + setting[0].commit * Period + FORM_ALLOWANCE;
  live_limit = extras_within(predicted0 - opens - charge(window1) - 8, window1);
  if (live_limit >= most)
    $fatal(1, "%s: patch 0's prediction would allow %0d extras, not fewer than %0d", what, live_limit,
           most);
  data = u_sb.observed[1][0].data;
  extra = data[35:30] - Guaranteed;
  $display("%s: halt %0d cycles after patch 0's window, patch 1 placed from %0d to %0d, %0d extras (rule 2 gives %0d, ITER %0d, the dropped prediction %0d)",
           what, halt - stamp0, opens - stamp0, latest - stamp0, extra, most,
           MaximumIterations - Guaranteed, live_limit);
  if (data[26] == 0 || extra != most)
    tb_error($sformatf("%s: patch 1's first record ran %0d extras, rule 2 gives %0d: %s", what, extra,
                       most, record_text(data)));
endtask

`TB_TOP_TEST(held_results)
`TB_TOP_TEST(flush_revocation)
