// packet spacing against a loaded detector former

// Patch 7 sends pairs of packets back to back, each packet ShareSpacing cycles after its packet two
// before. The other patches first fill the former with two packets each and then send a pair every
// ShareSpacing cycles, one former slot apart, so the former never waits again. Its rounds then take
// 384 cycles a period against 385, so patch 7's turn comes a cycle earlier against its packets in
// each period, until its first round just misses its turn and its second waits behind two rounds of
// every other patch. The others' first pairs come closer than ShareSpacing to their fill packets,
// which the promise to patch 7 leaves free.
localparam int unsigned ShareSpacing = 385;
localparam int unsigned SharePatch = 7;
localparam int unsigned ShareStart = 50;
localparam int unsigned SharePairGap = 5;
localparam int unsigned ShareOtherStart = 200;
localparam int unsigned ShareSlot = 24;

// Patch 7's first round misses its turn after 20 periods, about the middle of the run.
localparam int unsigned SharePatchStart = 95;

// patch 7's first pair, taken while the former fills
localparam int unsigned ShareSettle = 2;

longint share_starts[MAX_PATCHES][$];

task automatic require_former_tap();
  if (!former_tap_bound) $fatal(1, "the detector former's tap is not bound, so the test cannot run");
endtask

// first beats of round packets, on the tap's cycle count
task automatic watch_packet_starts();
  int unsigned beats = 0;
  forever begin
    @(negedge clk_i);
    #1;
    if (!(syn_tvalid && syn_tready)) continue;
    if (beats == 0) share_starts[syn_tuser[3:0]].push_back(former_cycle);
    beats = syn_tlast ? 0 : beats + 1;
  end
endtask

// The scoreboard stops at a fault record it did not predict. The state is also read after each
// packet, so that a fault is reported with the round that caused it.
task automatic watch_share_patch();
  int unsigned checked = 0;
  logic [31:0] status;
  forever begin
    wait (share_starts[SharePatch].size() > checked);
    checked++;
    wait_cycles(8);
    reg_read(patch_reg(SharePatch, P_STATUS), status);
    if (status[2:0] != 3'(ST_FAULTED)) continue;

    // the cause reads one cycle after the state
    reg_read(patch_reg(SharePatch, P_STATUS), status);
    $fatal(1, "patch %0d faulted with cause %0d at round %04h", SharePatch, status[6:4], status[31:16]);
  end
endtask

// the cycles in which the former took the last beat of each round of the patch
function automatic void patch_takes(int p, ref longint takes[$]);
  takes.delete();
  foreach (former_takes[k]) if (former_takes[k].patch == p) takes.push_back(former_takes[k].cycle);
endfunction

task automatic check_share_spacing();
  longint takes[$];
  longint least[MAX_PATCHES];
  longint longest[MAX_PATCHES];
  int unsigned behind = 0;
  int unsigned rounds = 0;
  int unsigned deepest = 0;

  // time in the share, and room at each first beat
  foreach (setting[p]) begin
    patch_takes(p, takes);
    if (takes.size() != share_starts[p].size())
      tb_error($sformatf("patch %0d: %0d packets sent, %0d rounds taken by the former", p,
                         share_starts[p].size(), takes.size()));
    least[p] = ShareSpacing;
    longest[p] = 0;
    for (int n = 0; n < share_starts[p].size() && n < takes.size(); n++) begin
      if (takes[n] - share_starts[p][n] > longest[p]) longest[p] = takes[n] - share_starts[p][n];
      if (n >= 2 && share_starts[p][n] - takes[n-2] < least[p]) least[p] = share_starts[p][n] - takes[n-2];
    end
    $display("patch %0d: %0d packets, longest in the share %0d cycles, a first beat at least %0d cycles after the last beat of the round two before left",
             p, share_starts[p].size(), longest[p], least[p]);
  end

  // stimulus of the patch under test
  for (int n = 2; n < share_starts[SharePatch].size(); n++)
    if (share_starts[SharePatch][n] - share_starts[SharePatch][n-2] != ShareSpacing)
      tb_error($sformatf("patch %0d: packet %0d starts %0d cycles after its packet two before, not %0d",
                         SharePatch, n, share_starts[SharePatch][n] - share_starts[SharePatch][n-2],
                         ShareSpacing));

  // every round of the patch behind a round of each other patch
  begin
    bit others[MAX_PATCHES] = '{default: 0};
    int unsigned seen = 0;
    foreach (former_takes[k]) begin
      int p = int'(former_takes[k].patch);
      if (p != int'(SharePatch)) begin
        if (!others[p]) seen++;
        others[p] = 1;
        continue;
      end
      rounds++;
      if (rounds > ShareSettle) begin
        if (seen == Patches - 1) behind++;
        else
          tb_error($sformatf("round %0d of patch %0d was taken behind rounds of %0d other patches, not %0d",
                             rounds - 1, SharePatch, seen, Patches - 1));
      end
      others = '{default: 0};
      seen = 0;
    end
  end

  // at least one round behind two rounds of every other patch
  patch_takes(SharePatch, takes);
  for (int n = 0; n < share_starts[SharePatch].size() && n < takes.size(); n++) begin
    int unsigned ahead[MAX_PATCHES] = '{default: 0};
    int unsigned fewest = 2;
    foreach (former_takes[k])
      if (former_takes[k].cycle > share_starts[SharePatch][n] && former_takes[k].cycle < takes[n])
        ahead[former_takes[k].patch]++;
    for (int p = 0; p < int'(Patches); p++)
      if (p != int'(SharePatch) && ahead[p] < fewest) fewest = ahead[p];
    if (fewest == 2) deepest++;
  end
  if (deepest == 0)
    tb_error($sformatf("no round of patch %0d waited behind two rounds of every other patch", SharePatch));
  $display("patch %0d: %0d of %0d rounds behind every other patch, %0d behind two rounds of each, spacing %0d",
           SharePatch, behind, rounds, deepest, ShareSpacing);
endtask

task automatic test_share_spacing();
  int unsigned fill = ROUND_BEATS * (Patches - 1);
  logic [31:0] data;

  bring_up(1);
  require_former_tap();
  u_consumer.ready_percent = 100;
  load_scenario("share_spacing");
  foreach (setting[p])
    if (!setting[p].used) $fatal(1, "share_spacing: patch %0d has no rounds", p);
  enable_patches();
  former_takes.delete();
  former_tap_on = 1;
  fork
    watch_packet_starts();
    watch_share_patch();
  join_none

  foreach (setting[p]) begin
    u_source.cadence[p] = '{SharePairGap, ShareSpacing - SharePairGap};
    if (p == int'(SharePatch)) begin
      u_source.begin_stream(p, ShareStart + SharePatchStart);
      continue;
    end

    // first packets of patches 0 to 6 back to back, then their second packets
    u_source.lead[p] = '{fill, ShareOtherStart + ShareSlot * p - fill - ROUND_BEATS * p};
    u_source.begin_stream(p, ShareStart + ROUND_BEATS * p);
  end
  wait_streams(40000);
  former_tap_on = 0;
  check_all_patches();
  report_latency(0);

  // no fault of the patch, in its state, its counter and its records
  reg_read(patch_reg(SharePatch, P_STATUS), data);
  if (data[2:0] == 3'(ST_FAULTED) || data[6:4] != 0)
    tb_error($sformatf("P_STATUS of patch %0d reads %08h after its rounds", SharePatch, data));
  reg_check(patch_reg(SharePatch, P_FAULTS), 0, $sformatf("FAULTS of patch %0d", SharePatch));
  foreach (u_sb.observed[SharePatch][k])
    if (u_sb.observed[SharePatch][k].data[29])
      tb_error($sformatf("fault record of patch %0d: %s", SharePatch,
                         record_text(u_sb.observed[SharePatch][k].data)));

  check_share_spacing();
  foreach (setting[p])
    $display("patch %0d: %0d records, %0d compared with the model, largest latency %0d", p,
             u_sb.commits_count[p], u_sb.compared[p], u_sb.max_latency[p]);
endtask

`TB_TOP_TEST(share_spacing)
