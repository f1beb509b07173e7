localparam int unsigned DetectorMemoryRounds = 16;
localparam int unsigned ProfilePhases = 6;
localparam int unsigned ExtrasGuaranteed = 2;

// flush with the given enable, then poll until P_CTRL.flush reads clear
task automatic flush_to(int p, bit enable, int unsigned limit = 2000);
  logic [31:0] data;
  int unsigned polls = 0;
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(enable, u_sb.window[p], u_sb.commit[p], 1));
  do begin
    reg_read(patch_reg(p, P_CTRL), data);
    polls++;
    if (polls > limit) $fatal(1, "flush of patch %0d did not end", p);
  end while (data[16]);
endtask

// the patch's next stream packets, with no idle cycle between them
function automatic void send_back_to_back(int p, int unsigned count);
  stream_beat_t list[$];
  repeat (count) begin
    round_packet_t packet = u_source.stream[p].pop_front();
    for (int k = 0; k < ROUND_BEATS; k++)
    list.push_back(beat(p, packet.round, packet.start, packet.last_round, k == ROUND_BEATS - 1,
                        packet.data[k]));
  end
  u_source.send_beats(list);
endfunction

task automatic wait_fault_record(int p, int unsigned limit = 5000);
  for (int k = 0; k < int'(limit) && !u_sb.fault_reported[p]; k++) @(negedge clk_i);
  if (!u_sb.fault_reported[p]) $fatal(1, "no fault record of patch %0d within %0d cycles", p, limit);
endtask

task automatic check_stale(int unsigned most);
  logic [31:0] stale;
  reg_read(REG_STALE, stale);
  $display("[%0d] STALE %0d", cycle, stale);
  if (stale > most) tb_error($sformatf("STALE %0d, at most %0d results could be discarded", stale, most));
endtask

// while the patch's checked record waits at the frame port
task automatic check_flush_running(int p);
  logic [31:0] data;
  reg_read(patch_reg(p, P_CTRL), data);
  if (!data[16])
    tb_error($sformatf("flush of patch %0d ended while its checked record was held at the frame port", p));
  reg_read(patch_reg(p, P_STATUS), data);
  if (data[2:0] != 3'(ST_FLUSHING))
    tb_error($sformatf("P_STATUS of patch %0d: state %0d while its flush runs", p, data[2:0]));
endtask

// the patch's remaining rounds and records of its first experiment never come
function automatic void forget_first_experiment(int p);
  u_source.drop_experiment(p, 0);
  u_sb.drop_experiment(p, 0);
endfunction

task automatic restart_patches(int unsigned limit);
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    select_profile(p);
    set_period(p, 600);
    u_source.allowed[p] = 1;
    u_source.begin_stream(p, 100 + 150 * p);
  end
  wait_streams(limit);
  check_all_patches();
  report_latency(0);
endtask

// A flush in each state but FAULTED, which ingress_events covers: a disabled and an armed patch
// with a dropped packet each, patch 0 in mid-experiment, patch 1 between its end round and its
// final record, and patch 2 while its record is held at the frame port, which the flush must wait
// for. Each flushed patch then runs a second experiment that must decode as if it came first.
task automatic test_flush_states();
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  logic [63:0] held;
  int unsigned waited = 0;

  bring_up(1);
  load_scenario("flush_states");
  foreach (setting[p]) u_source.allowed[p] = 0;
  u_consumer.ready_percent = 100;
  enable_patches();

  // disabled
  u_source.send_packet(5, 16'h0100, 1, 0, zero);
  wait_cycles(30);
  check_ingress(5);
  flush_to(5, 0);
  check_ingress(5);
  reg_check(patch_reg(5, P_CTRL), p_ctrl_value(0, 8, 4, 0), "P_CTRL of patch 5 after its flush");

  // armed
  select_profile(4);
  reg_write(patch_reg(4, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  u_source.send_packet(4, 16'h0200, 0, 0, zero);
  wait_cycles(30);
  check_ingress(4);
  flush_to(4, 1);
  check_ingress(4);
  reg_check(patch_reg(4, P_CTRL), p_ctrl_value(1, 8, 4, 0), "P_CTRL of patch 4 after its flush");

  // ending and running
  for (int p = 0; p < 3; p++) set_period(p, 600);
  u_source.begin_stream(0, 50);
  u_source.begin_stream(1, 350);
  wait_sent(1, 10);
  if (u_sb.state[1] != ST_ENDING) $fatal(1, "flush: patch 1 is in state %0d, not ENDING", u_sb.state[1]);
  flush_to(1, 1);
  forget_first_experiment(1);
  check_patch(1);
  wait_sent(0, 14);
  u_source.stop_stream(0);
  if (u_sb.state[0] != ST_RUNNING) $fatal(1, "flush: patch 0 is in state %0d, not RUNNING", u_sb.state[0]);
  flush_to(0, 1);
  forget_first_experiment(0);
  check_patch(0);

  // flushing, with a record of the patch held by the frame port
  u_source.begin_stream(2, 50);
  wait_sent(2, 13);
  u_source.stop_stream(2);
  u_consumer.ready_percent = 0;
  while (!(frm_tvalid && frm_tdata[3:0] == 4'd2 && !frm_tdata[29])) begin
    @(negedge clk_i);
    waited++;
    if (waited > 4000) $fatal(1, "flush: no record of patch 2 reached the frame port");
  end
  held = frm_tdata;
  reg_write(patch_reg(2, P_CTRL), p_ctrl_value(1, 8, 4, 1));
  check_flush_running(2);
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(1, 8, 4, 1), 0, "flush of a flushing patch");
  check_flush_running(2);
  wait_cycles(50);
  check_flush_running(2);
  if (!frm_tvalid || frm_tdata != held) tb_error("the held record of patch 2 was withdrawn by the flush");
  u_consumer.ready_percent = 100;
  flush_to(2, 1);
  forget_first_experiment(2);
  check_patch(2);

  // second experiments
  restart_patches(40000);
  check_ingress(4);
  check_ingress(5);
  check_stale(3);
endtask

// Three packets of one patch back to back: the third finds the first two in the share.
task automatic test_share_fault();
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  int p = 3;

  bring_up(1);
  load_scenario("share_fault");
  u_source.allowed[p] = 0;
  u_consumer.ready_percent = 100;
  reg_write(REG_IRQ_ENABLE, 32'h1);
  enable_patches();
  set_period(p, 600);
  u_source.begin_stream(p, 50);
  wait_sent(p, 10);
  u_source.stop_stream(p);
  wait_cycles(100);
  send_back_to_back(p, 3);
  wait_cycles(60);
  if (u_sb.state[p] != ST_FAULTED || u_sb.fault_cause[p] != FAULT_SHARE)
    $fatal(1, "share: the scoreboard did not fault patch %0d with SHARE", p);
  check_patch(p);
  reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a share fault", 32'h7);
  if (!irq) tb_error("irq low with the fault cause pending and enabled");
  wait_fault_record(p);

  // a faulted patch drops its packets
  u_source.send_packet(p, u_sb.expected_round[p], 0, 0, zero);
  wait_cycles(40);
  check_patch(p);

  reg_write(REG_IRQ_STATUS, 32'h1);
  flush_to(p, 1);
  forget_first_experiment(p);
  check_patch(p);
  restart_patches(30000);
  check_stale(1);
endtask

// Seventeen rounds at 30 cycles. The first job enters FORM cycles after the eighth round, so no
// commit can free a slot before the seventeenth round reaches the full detector memory.
task automatic test_det_full_fault();
  int p = 0;

  bring_up(1);
  load_scenario("det_full_fault");
  u_source.allowed[p] = 0;
  u_consumer.ready_percent = 100;
  reg_write(REG_IRQ_ENABLE, 32'h1);
  enable_patches();
  u_sb.memory_check[p] = 1;
  set_period(p, 30);
  u_source.begin_stream(p, 50);
  while (u_source.sent[p] < DetectorMemoryRounds + 1) @(negedge clk_i);
  u_source.stop_stream(p);
  wait_fault_record(p);
  if (u_sb.fault_cause[p] != FAULT_DET_FULL)
    $fatal(1, "det_full: the scoreboard faulted patch %0d with cause %0d", p, u_sb.fault_cause[p]);
  if (u_sb.observed[p].size() != 1)
    tb_error($sformatf("det_full: %0d records of patch %0d, only its fault record was due",
                       u_sb.observed[p].size(), p));
  check_patch(p);
  reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a detector memory fault", 32'h7);
  check_stale(1);

  reg_write(REG_IRQ_STATUS, 32'h1);
  flush_to(p, 1);
  forget_first_experiment(p);
  check_patch(p);
  restart_patches(30000);
endtask

// Each patch swaps to another slot at starting phases 1 to 5, on rounds that are not window starts.
task automatic test_swap_phases();
  int unsigned rounds[MAX_PATCHES];
  logic [31:0] active;

  bring_up(3);
  u_consumer.ready_percent = 100;
  load_scenario("swap_phases");
  foreach (swaps[k]) begin
    if (swaps[k].index % setting[swaps[k].patch].commit == 0)
      $fatal(1, "swap_phases: the swap of patch %0d is at a window start", swaps[k].patch);
  end
  foreach (setting[p]) rounds[p] = u_source.pending(p);
  enable_patches();
  schedule_swaps();
  start_streams(600, 61);
  wait_streams(60000);
  check_all_patches();
  report_latency(1);

  foreach (swaps[k]) begin
    automatic swap_t s = swaps[k];
    automatic int unsigned phase = (s.phase + rounds[s.patch] - 1 - s.index) % ProfilePhases;
    reg_read(patch_reg(s.patch, P_ACTIVE), active);
    if (active[1:0] != 2'(s.slot) || active[6:4] != 3'(phase) || active[8] ||
        active[31:16] != 16'(s.round))
      tb_error($sformatf(
               "P_ACTIVE of patch %0d: %08h, expected slot %0d phase %0d, none pending, boundary %04h",
               s.patch,
               active,
               s.slot,
               phase,
               s.round
               ));
  end
endtask

// Reset while an APB write is in its setup phase and a round packet is half sent. The write is
// taken in the first cycle out of reset, and the half packet leaves no trace.
task automatic test_reset_in_flight();
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  logic [31:0] unused;
  bit error;
  bit done = 0;
  int unsigned waited = 0;

  bring_up(1);
  select_profile(0);
  reg_write(patch_reg(0, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  u_source.send_packet(0, 16'h0040, 1, 0, zero);
  do begin
    @(negedge clk_i);
    #2;
    waited++;
    if (waited > 50) $fatal(1, "reset_in_flight: the packet did not start");
  end while (u_source.current.size() != ROUND_BEATS - 1);
  fork
    begin
      apb(1, patch_reg(3, P_PERIOD), 32'h0000_0123, 4'hF, unused, error);
      done = 1;
    end
  join_none
  @(negedge clk_i);
  #1;
  if (!psel || penable || !syn_tvalid || u_source.current.size() == 0 ||
      u_source.current.size() >= ROUND_BEATS)
    $fatal(1, "reset_in_flight: the access and the packet are not both in flight");
  reset_dut();
  wait (done);
  if (error) tb_error("the write held through reset got pslverr");
  wait_ready();
  wait_cycles(20);
  reg_check(patch_reg(3, P_PERIOD), 32'h0000_0123, "P_PERIOD written through reset", 32'hFFFF);
  reg_check(REG_MALFORMED, 32'h0, "MALFORMED after a packet cut by reset");
  reg_check(REG_STORE_STATUS, 32'h0, "STORE_STATUS after reset");
  reg_check(patch_reg(0, P_CTRL), p_ctrl_value(0, 8, 4, 0), "P_CTRL of patch 0 after reset");
  for (int p = 0; p < int'(Patches); p++) begin
    reg_check(patch_reg(p, P_STATUS), 32'h0, "P_STATUS after reset");
    reg_check(patch_reg(p, P_ROUNDS), 32'h0, "ROUNDS after a packet cut by reset");
    reg_check(patch_reg(p, P_DROPS), 32'h0, "DROPS after a packet cut by reset");
  end

  // the block decodes again
  u_axi.aw_gap_max = 2;
  write_image(0, 0, 1, 64);
  check_slot_state(0, SLOT_ACTIVE);
  u_consumer.ready_percent = 80;
  run_scenario("first_windows", 600, 61, 1, 30000);
endtask

// Two guaranteed iterations and the largest weight, on rounds where the model has jobs converge
// only after their guaranteed iterations.
task automatic test_extras_converge();
  int unsigned converged_late = 0;

  bring_up(1);
  u_consumer.ready_percent = 100;
  reg_write(REG_ITER, {18'd0, 6'd32, 2'd0, 6'(ExtrasGuaranteed)});
  reg_check(REG_ITER, {18'd0, 6'd32, 2'd0, 6'(ExtrasGuaranteed)}, "ITER", 32'h3F3F);
  run_scenario("extras_converge", 600, 300, 1, 60000);
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    foreach (u_sb.observed[p][k]) begin
      logic [63:0] data = u_sb.observed[p][k].data;
      if (!data[29] && !data[26] && data[35:30] > ExtrasGuaranteed) converged_late++;
    end
  end
  $display("extras: %0d records converged after more than %0d iterations", converged_late,
           ExtrasGuaranteed);
  if (converged_late == 0)
    tb_error($sformatf("no record converged in its extra iterations, which the model has"));
endtask

`TB_TOP_TEST(flush_states)
`TB_TOP_TEST(share_fault)
`TB_TOP_TEST(det_full_fault)
`TB_TOP_TEST(swap_phases)
`TB_TOP_TEST(reset_in_flight)
`TB_TOP_TEST(extras_converge)
