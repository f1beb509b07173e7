// engine instance and its datapath clock enable
`define TB_ENGINE(e) u_dut.g_engine[e].g_present.u_engine
`define TB_DATAPATH_ENABLE(e) `TB_ENGINE(e).datapath_clock_enable

// The enable is low once the engine has reported idle for 15 cycles with no job flit taken, and
// high in the cycle after every job flit.
localparam int unsigned GateOffCycles = 15;

// idle stretch before each wake-up, far longer than the gate's turn-off
localparam int unsigned GateIdleStretch = 2000;
localparam int unsigned GatePeriod = 1500;
localparam int unsigned GateFaultReports = 5;

// a sampled job can converge in its first iteration, so the reset comes early in the job
localparam int unsigned GateResetInJob = 20;

logic [MAX_ENGINES-1:0] gate_enable;
logic [MAX_ENGINES-1:0] gate_idle;
logic [MAX_ENGINES-1:0] gate_revoke;

`ifdef FBP_TB_NETLIST
assign gate_enable = '0;
assign gate_idle   = '0;
assign gate_revoke = '0;
`else
for (genvar e = 0; e < MAX_ENGINES; e++) begin : g_gate_probe
  if (e < ENGINES) begin : g_present
    assign gate_enable[e] = `TB_DATAPATH_ENABLE(e);
    assign gate_idle[e]   = `TB_ENGINE(e).sched_o.idle;
    assign gate_revoke[e] = `TB_ENGINE(e).sched_i.revoke;
  end else begin : g_absent
    assign gate_enable[e] = 1'b0;
    assign gate_idle[e]   = 1'b1;
    assign gate_revoke[e] = 1'b0;
  end
end
`endif

// gate watch, sampled between the edges
typedef struct {
  int unsigned idle_run;
  longint      low_run;
  longint      longest_low;
  longint      idle_checked;
  int unsigned faults;
  int unsigned rises;
  longint      last_rise;
  longint      last_fall;
  bit          previous;
  bit          busy;
  bit          left_idle;
  bit          on_while_busy;
  int unsigned jobs;
  int unsigned revokes;
  longint      last_revoke;
  bit          in_packet;
  bit          flit_taken;
  int unsigned late_flits;
  longint      first_flit;
  bit          waiting_rise;
  int          wake_min;
  int          wake_max;
  int unsigned wakes;
  int unsigned long_off_rises;
} gate_state_t;

gate_state_t gate[MAX_ENGINES];
bit gate_watch_started = 0;
int unsigned gate_reset_high = 0;

function automatic void gate_clear();
  foreach (gate[e]) begin
    gate[e] = '{default: 0};
    gate[e].last_rise = -1;
    gate[e].last_fall = -1;
    gate[e].last_revoke = -1;
    gate[e].first_flit = -1;
    gate[e].wake_min = 1 << 30;
    gate[e].wake_max = -(1 << 30);
  end
  gate_reset_high = 0;
endfunction

function automatic void gate_sample(int e);
  bit enable = gate_enable[e];

  if (!rst_ni) begin
    gate[e].idle_run   = 0;
    gate[e].busy       = 0;
    gate[e].in_packet  = 0;
    gate[e].flit_taken = 0;
    if (enable) gate_reset_high++;
    gate[e].previous = enable;
    return;
  end

  // rises, falls and the longest stretch off
  if (enable && !gate[e].previous) begin
    gate[e].rises++;
    gate[e].last_rise = cycle;
    if (gate[e].low_run >= GatePeriod / 2) gate[e].long_off_rises++;
    if (gate[e].waiting_rise) begin
      gate[e].waiting_rise = 0;
      gate_wake(e, int'(cycle - gate[e].first_flit));
    end
  end
  if (!enable && gate[e].previous) gate[e].last_fall = cycle;
  gate[e].low_run = enable ? 0 : gate[e].low_run + 1;
  if (gate[e].low_run > gate[e].longest_low) gate[e].longest_low = gate[e].low_run;

  if (gate[e].flit_taken && !enable) begin
    gate[e].late_flits++;
    if (gate[e].late_flits <= GateFaultReports)
      tb_error($sformatf(
               "gate: engine %0d enable low in the cycle after a job flit (packet from cycle %0d, idle %0d)",
               e,
               gate[e].first_flit,
               gate_idle[e]
               ));
  end
  gate[e].flit_taken = 0;

  // an idle engine past the turn-off time
  gate[e].idle_run   = gate_idle[e] ? gate[e].idle_run + 1 : 0;
  if (gate[e].idle_run > GateOffCycles) begin
    gate[e].idle_checked++;
    if (enable) begin
      gate[e].faults++;
      if (gate[e].faults <= GateFaultReports)
        tb_error($sformatf(
                 "gate: engine %0d enable high after %0d idle cycles, off after %0d",
                 e,
                 gate[e].idle_run,
                 GateOffCycles
                 ));
    end
  end

  // every job must see the gate on at least once before the engine is idle again
  if (gate[e].busy) begin
    if (enable) gate[e].on_while_busy = 1;
    if (!gate_idle[e]) gate[e].left_idle = 1;
    else if (gate[e].left_idle) begin
      gate[e].busy = 0;
      gate[e].jobs++;
      if (!gate[e].on_while_busy)
        tb_error($sformatf(
                 "gate: engine %0d ran a job from cycle %0d with its gate never on",
                 e,
                 gate[e].first_flit
                 ));
    end
  end

  if (gate_revoke[e]) begin
    gate[e].revokes++;
    gate[e].last_revoke = cycle;
  end

  gate[e].previous = enable;
endfunction

// cycles from a job's first flit at the engine to the rise of its gate, negative when the gate
// rose first
function automatic void gate_wake(int e, int wake);
  gate[e].wakes++;
  if (wake < gate[e].wake_min) gate[e].wake_min = wake;
  if (wake > gate[e].wake_max) gate[e].wake_max = wake;
endfunction

function automatic void gate_flit(int e);
`ifndef FBP_TB_NETLIST
  if (!rst_ni) return;
  if (!(u_dut.u_load_check.engine_valid_i[e] && u_dut.u_load_check.engine_ready_i[e])) return;
  gate[e].flit_taken = 1;
  gate[e].idle_run   = 0;
  if (!gate[e].in_packet) begin
    gate[e].first_flit = cycle;
    if (!gate[e].busy) begin
      gate[e].busy = 1;
      gate[e].left_idle = 0;
      gate[e].on_while_busy = 0;
    end
    if (!gate_enable[e]) gate[e].waiting_rise = 1;
    else if (gate[e].last_rise >= 0) gate_wake(e, int'(gate[e].last_rise - cycle));
  end
  gate[e].in_packet = !u_dut.u_load_check.engine_flit_i[e].last;
`endif
endfunction

task automatic start_gate_watch();
`ifdef FBP_TB_NETLIST
  $fatal(1, "the gating tests read the engines' clock enables, which a netlist does not keep");
`endif
  gate_clear();
  if (gate_watch_started) return;
  gate_watch_started = 1;
  fork
    forever begin
      @(negedge clk_i);
      #1;
      for (int e = 0; e < int'(CFG.engines); e++) begin
        gate_sample(e);
        gate_flit(e);
      end
    end
  join_none
endtask

// every engine idle and its gate off for at least the given number of cycles
task automatic require_gated(int unsigned stretch, string where);
  int unsigned errors_before = errors;
  for (int e = 0; e < int'(CFG.engines); e++) begin
    if (gate[e].idle_run < stretch)
      tb_error($sformatf(
               "gate: engine %0d idle for %0d cycles %s, expected %0d",
               e,
               gate[e].idle_run,
               where,
               stretch
               ));
    if (gate[e].low_run + GateOffCycles < longint'(stretch))
      tb_error($sformatf(
               "gate: engine %0d gate off for %0d cycles %s, expected %0d",
               e,
               gate[e].low_run,
               where,
               stretch - GateOffCycles
               ));
  end
  if (errors == errors_before) $display("[%0d] gate: every engine idle and gated %s", cycle, where);
endtask

task automatic report_gates();
  longint checked = 0;
  for (int e = 0; e < int'(CFG.engines); e++) begin
    $display(
        "gate: engine %0d: %0d jobs, %0d rises, longest off %0d cycles, %0d idle cycles checked, %0d with the gate on, %0d flits without it, %0d revokes",
        e, gate[e].jobs, gate[e].rises, gate[e].longest_low, gate[e].idle_checked, gate[e].faults,
        gate[e].late_flits, gate[e].revokes);
    if (gate[e].wakes != 0)
      $display(
          "gate: engine %0d: gate rose %0d to %0d cycles after a job's first flit, %0d jobs",
          e,
          gate[e].wake_min,
          gate[e].wake_max,
          gate[e].wakes
      );
    checked += gate[e].idle_checked;
  end
  $display("gate: enable high in %0d engine-cycles of reset", gate_reset_high);
  if (checked == 0) tb_error("gate: no idle engine was checked");
  if (gate[0].jobs == 0) tb_error("gate: engine 0 ran no job");
endtask

// The tables of slot 1 are written and activated while every engine is gated, and the next
// jobs of patch 0 decode on them.
task automatic test_gated_profile_load();
  int unsigned rises[MAX_ENGINES];
  start_gate_watch();
  bring_up(1);
  u_consumer.ready_percent = 100;
  wait_cycles(GateIdleStretch);
  require_gated(GateIdleStretch, "before the profile load");

  for (int e = 0; e < int'(CFG.engines); e++) rises[e] = gate[e].rises;
  write_image(1, 1, 1, 16);
  check_slot_state(1, SLOT_ACTIVE);
  for (int e = 0; e < int'(CFG.engines); e++)
    $display(
        "gate: engine %0d gate rose %0d times during the profile load", e, gate[e].rises - rises[e]
    );
  wait_cycles(GateOffCycles + 10);
  require_gated(GateOffCycles + 10, "after the profile load");

  run_scenario("gated_profile_load", 600, 200, 1, 40000);
  reg_check(patch_reg(0, P_ACTIVE), 32'h0000_0001, "P_ACTIVE of patch 0 on slot 1", 32'h0000_0003);
  report_gates();
endtask

// one patch with W = 2 and C = 1 at a long period, so every job reaches an engine whose gate has
// been off for about a thousand cycles
task automatic test_gated_first_flit();
  int unsigned jobs;
  start_gate_watch();
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("gated_first_flit");
  enable_patches();
  set_period(0, GatePeriod);
  u_source.begin_stream(0, 50);
  wait_streams(40000);
  check_all_patches();
  report_latency(1);

  // the gate must have woken from a long stretch off for every job
  jobs = 0;
  for (int e = 0; e < int'(CFG.engines); e++) jobs += gate[e].long_off_rises;
  if (jobs < u_sb.observed[0].size())
    tb_error($sformatf(
             "gate: %0d rises after %0d cycles off, %0d records",
             jobs,
             GatePeriod / 2,
             u_sb.observed[0].size()
             ));
  report_gates();
endtask

localparam int unsigned RevokeLead0 = 50;
localparam int unsigned RevokeLead1 = 400;

task automatic start_revoke_scenario(int unsigned allowed0);
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("gated_wake_revoke");
  u_source.allowed[0] = allowed0;
  enable_patches();
  set_period(0, 600);
  set_unpredicted_period(1, 600);
  u_source.begin_stream(0, RevokeLead0);
  u_source.begin_stream(1, RevokeLead1);
endtask

// Patches 0 to 3 reserve extras on every engine, each of which wakes from its long stretch off
// for them, and the final jobs of patches 4 to 7, unpredicted with P_PERIOD zero, revoke those
// extras.
task automatic final_job_revocation();
  int unsigned revokes = 0;
  start_gate_watch();
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("revocation_final_jobs");
  enable_patches();
  for (int p = 0; p < 4; p++) set_period(p, 600);
  for (int p = 4; p < 8; p++) set_unpredicted_period(p, 600);
  for (int p = 0; p < 4; p++) u_source.begin_stream(p, 50 + 20 * p);
  for (int p = 4; p < 8; p++) u_source.begin_stream(p, 400 + 10 * (p - 4));
  wait_streams(60000);
  check_all_patches();
  report_latency(1);
  for (int e = 0; e < int'(CFG.engines); e++) revokes += gate[e].revokes;
  $display("revoke: %0d revoke pulses on %0d engines", revokes, CFG.engines);
  if (revokes == 0) tb_error("revoke: no final job revoked the reserved extras");
  report_gates();
endtask

// One engine. Patch 0 never converges and its first job reserves extras on the engine, which has
// been gated since reset, because patch 1's P_PERIOD is zero and its final job is not predicted
// before its end round. Software flushes patch 0 so that the write takes effect in the cycle in
// which the job's first flit reaches the engine, and the halted job's extras are revoked while
// the gate comes up. The offset of that flit from the grant is measured in a first run.
task automatic flush_while_waking();
  int unsigned first_flit_offset;
  longint flush_edge;
  longint ended;
  longint start;
  logic [31:0] data;
  bit error;

  start_gate_watch();
  start_revoke_scenario(0);
  watch_job_packets(0);
  while (job_grants == 0 || gate[0].first_flit < job_grant_cycle) @(negedge clk_i);
  first_flit_offset = int'(gate[0].first_flit - job_grant_cycle);
  job_watch = 0;
  wait_cycles(2);

  start_gate_watch();
  start_revoke_scenario(0);
  watch_job_packets(0);
  wait_apb_idle();
  start = cycle;
  forever begin
    @(negedge clk_i);
    #2;
    if (job_grants != 0 && cycle + 1 >= job_grant_cycle + first_flit_offset) break;
    if (cycle - start > 20000) $fatal(1, "revoke: no job of patch 0 was granted");
  end
  require_gated(GateIdleStretch, "at the grant of patch 0's first job");
  flush_edge = cycle + 1;
  direct_setup(1, patch_reg(0, P_CTRL), p_ctrl_value(1, 8, 4, 1));
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "revoke: the flush write of patch 0 got pslverr");
  u_source.stop_stream(0);
  @(negedge clk_i);
  direct_idle();
  wait_cycles(HaltAllowance + HaltRevoke + 4);
  $display(
      "[%0d] revoke: flush at %0d cycles after the grant, first flit at %0d, gate rose at %0d, revoke at %0d",
      cycle, int'(flush_edge - job_grant_cycle), int'(gate[0].first_flit - job_grant_cycle),
      int'(gate[0].last_rise - job_grant_cycle), int'(gate[0].last_revoke - job_grant_cycle));
  if (gate[0].revokes != 1 || gate[0].last_revoke < flush_edge ||
      gate[0].last_revoke > flush_edge + HaltAllowance + HaltRevoke + 1)
    tb_error($sformatf(
             "revoke: %0d revokes, the last %0d cycles after the flush, expected one within %0d",
             gate[0].revokes,
             int'(gate[0].last_revoke - flush_edge),
             HaltAllowance + HaltRevoke + 1
             ));
  if (gate[0].first_flit != flush_edge)
    tb_error($sformatf(
             "revoke: the first flit came %0d cycles after the grant, %0d in the first run",
             int'(gate[0].first_flit - job_grant_cycle),
             first_flit_offset
             ));

  poll_ctrl_direct(0, FlushPollCycles, ended);
  forget_first_experiment(0);
  job_watch = 0;

  // the flushed job's result is discarded and the next experiment decodes from a clean start
  u_source.allowed[0] = 1;
  u_source.begin_stream(0, 100);
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  reg_check(REG_STALE, 1, "STALE after the flushed job's result");
  foreach (u_sb.observed[0][k])
    if (u_sb.observed[0][k].data[19:4] < 16'h1E00)
      tb_error($sformatf(
               "revoke: a record of patch 0's flushed experiment: %s",
               record_text(
                   u_sb.observed[0][k].data
               )
               ));
  report_gates();
endtask

// A reservation is revoked for a waiting job only once its guaranteed part has ended, so a final
// job's revoke never meets a waking engine. The halt's revoke can, and the one-engine build
// times it.
task automatic test_gated_wake_revoke();
  if (CFG.engines == 1) flush_while_waking();
  else final_job_revocation();
endtask

// Reset with a register read and a start packet of the given patch offered through it. Both must
// be taken in the first cycle their ready allows, and the packet is dropped because the patch is
// disabled after reset.
task automatic reset_with_access(int p, string where);
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  logic [31:0] data;
  bit error;
  int unsigned packet_edge = 0;
  int unsigned access_edge = 0;

  // asserted a step after the quiet check samples, so that the two never share a time step
  @(negedge clk_i);
  #1;
  fork
    begin
      #2;
      rst_ni = 1'b0;
      #1;
      check_quiet("right after reset was asserted");
      u_sb.reset_model();
      u_sb.clear_expected();
      u_source.clear();
      u_axi.abort();
      ready_seen = 0;
      u_source.send_packet(p, 16'h0456, 1, 0, zero);
      wait_cycles(10);
      #3;
      rst_ni = 1'b1;
    end
    begin
      wait_cycles(3);
      apb(0, REG_ID, 32'h0, 4'h0, data, error);
    end
    begin
      // the edge that takes each transfer, counted from the release
      wait (!rst_ni);
      wait (rst_ni);
      while (packet_edge == 0 || access_edge == 0) begin
        @(negedge clk_i);
        #2;
        if (packet_edge == 0 && syn_tvalid && syn_tready) packet_edge = edges_since_release + 1;
        if (access_edge == 0 && psel && penable && pready) access_edge = edges_since_release + 1;
        if (edges_since_release > 20) break;
      end
    end
  join
  $display(
      "[%0d] reset %s: packet taken at edge %0d and read answered at edge %0d after the release",
      cycle, where, packet_edge, access_edge);
  if (packet_edge != ResetQuietEdges + 1)
    tb_error($sformatf(
             "reset %s: the packet offered through reset was taken at edge %0d, expected %0d",
             where,
             packet_edge,
             ResetQuietEdges + 1
             ));
  if (access_edge == 0 || access_edge > ResetQuietEdges + 2)
    tb_error($sformatf(
             "reset %s: the read offered through reset was answered at edge %0d, expected %0d",
             where,
             access_edge,
             ResetQuietEdges + 2
             ));
  if (error || data != ID_VALUE)
    tb_error($sformatf("reset %s: read held through reset gave %08h pslverr %0d", where, data, error
             ));

  wait_cycles(GateOffCycles + 20);
  require_gated(GateOffCycles + 20, $sformatf("after the reset %s", where));
  check_defaults_after_reset(p);
endtask

task automatic start_decoding(bit load);
  if (load) write_image(0, 0, 1, 32);
  u_consumer.ready_percent = 100;
  load_scenario("gated_first_flit");
  enable_patches();
  set_period(0, 600);
  u_source.begin_stream(0, 50);
endtask

// Reset is asserted once with every gate off and once while a job decodes with its gate on. The
// gated registers take the reset with their clock off, so the enable must be low in every cycle
// of reset.
task automatic test_gated_reset();
  start_gate_watch();
  bring_up(1);
  wait_cycles(GateIdleStretch);
  require_gated(GateIdleStretch, "before reset");
  reset_with_access(3, "with the gates off");

  // the block decodes again, its first job after a long gated stretch
  start_decoding(1);
  wait_streams(40000);
  check_all_patches();
  report_latency(1);

  // a reset in the middle of a job
  bring_up(1);
  start_decoding(0);
  while (!(gate[0].busy && gate_enable[0])) @(negedge clk_i);
  wait_cycles(GateResetInJob);
  if (!gate_enable[0])
    tb_error($sformatf(
             "gate: engine 0 gate off %0d cycles into the job, before the reset", GateResetInJob));
  reset_with_access(4, "in mid-job");
  start_decoding(1);
  wait_streams(40000);
  check_all_patches();
  report_latency(1);
  report_gates();
  if (gate_reset_high != 0)
    tb_error($sformatf("gate: enable high in %0d engine-cycles of reset", gate_reset_high));
endtask

`TB_TOP_TEST(gated_profile_load)
`TB_TOP_TEST(gated_first_flit)
`TB_TOP_TEST(gated_wake_revoke)
`TB_TOP_TEST(gated_reset)
