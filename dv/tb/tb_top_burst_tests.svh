// round bursts

// Every 1,200 cycles each patch sends two rounds 45 cycles apart, and the pairs of the eight
// patches start 5 cycles apart, so sixteen rounds reach the detector former within 85 cycles.
// Each job commits one round, a load above the budget, so the records may be late.
localparam int unsigned BurstPatchOffset = 5;
localparam int unsigned BurstPairGap = 45;
localparam int unsigned BurstPeriod = 1200;

task automatic test_round_bursts();
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("round_bursts");
  enable_patches();
  $display("[%0d] bursts from cycle %0d, every %0d cycles", cycle, cycle + 50, BurstPeriod);
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    u_source.cadence[p] = '{BurstPairGap, BurstPeriod - BurstPairGap};
    u_source.begin_stream(p, 50 + BurstPatchOffset * p);
  end
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  foreach (setting[p])
    if (setting[p].used)
      $display("patch %0d: %0d records, %0d compared with the model, largest latency %0d", p,
               u_sb.commits_count[p], u_sb.compared[p], u_sb.max_latency[p]);
endtask

`TB_TOP_TEST(round_bursts)
