// parameter range and color-code schedule
localparam int unsigned ColorSlot = 2;

// a job's charge without extras
function automatic int unsigned charge(int unsigned window);
  return CHARGE_LOAD + Guaranteed * iteration_slots(window) + PIPE_DEPTH + CHARGE_UNLOAD;
endfunction

// The round period keeps the timetable at most three quarters full, and is never below 600
// cycles, so that smaller pools see no more load than the shipped build and no patch overflows.
function automatic int unsigned load_period();
  int unsigned demand = 0;
  int unsigned period;
  foreach (setting[p]) if (setting[p].used) demand += charge(setting[p].window) / setting[p].commit;
  period = (4 * demand + 3 * CFG.engines - 1) / (3 * CFG.engines);
  period = (period + 99) / 100 * 100;
  return period > PERIOD_DEFAULT ? period : PERIOD_DEFAULT;
endfunction

function automatic bit scenario_exists(string name);
  int fd = $fopen($sformatf("%s/%s.txt", vector_dir, name), "r");
  if (fd == 0) return 0;
  $fclose(fd);
  return 1;
endfunction

task automatic run_load(string name, bit aligned, bit require_deadline);
  int unsigned period;
  int unsigned longest = 0;
  load_scenario(name);
  period = load_period();
  foreach (setting[p]) if (setting[p].used && u_source.pending(p) > longest) longest = u_source.pending(p);
  $display("[%0d] scenario %s: round period %0d cycles", cycle, name, period);
  enable_patches();
  schedule_swaps();
  start_streams(period, aligned ? 5 : period / Patches);
  wait_streams((longest + 8) * period + 20000);
  check_all_patches();
  report_latency(require_deadline);
  foreach (setting[p])
    if (setting[p].used)
      $display(
          "patch %0d: W %0d C %0d slot %0d phase %0d, %0d records, %0d compared with the model",
          p,
          setting[p].window,
          setting[p].commit,
          setting[p].slot,
          setting[p].phase,
          u_sb.commits_count[p],
          u_sb.compared[p]
      );
endtask

// scenarios name_0, name_1 and so on in turn, without reset in between
task automatic run_passes(string name);
  int number = 0;
  while (scenario_exists($sformatf("%s_%0d", name, number))) begin
    run_load($sformatf("%s_%0d", name, number), 0, 0);

    // Stop the streams before the next pass is loaded. A stream left running sends the next
    // pass's start round at once, before P_CTRL takes the new W and C.
    foreach (setting[p]) if (setting[p].used) u_source.stop_stream(p);
    number++;
  end
  if (number == 0) $fatal(1, "no scenario %s_0 in %s", name, vector_dir);
endtask

// sizes of the build at the register port
task automatic test_param_registers();
  logic [31:0] data;
  logic [31:0] last;
  bit error;
  int unsigned accepted = 0;
  logic [63:0] zero[ROUND_BEATS] = '{default: '0};
  int unsigned p = Patches - 1;

  reset_dut();
  wait_ready();
  reg_check(REG_CONFIG, config_value(), "CONFIG", 32'h0000_FFFF);

  // reset window of every patch: the largest window, half of it committed
  for (int q = 0; q < int'(Patches); q++) begin
    reg_check(patch_reg(q, P_CTRL), p_ctrl_value(0, CFG.window_rounds, CFG.window_rounds / 2, 0),
              $sformatf("patch %0d P_CTRL after reset", q));
  end

  // patches of the build and the first index beyond it
  for (int q = 0; q < int'(Patches); q++) reg_check(patch_reg(q, P_STATUS), 32'h0, "P_STATUS");
  if (Patches < MAX_PATCHES) begin
    apb(0, patch_reg(Patches, P_STATUS), 32'h0, 4'h0, data, error);
    if (!error) tb_error($sformatf("read of patch %0d's P_STATUS answered without pslverr", Patches));
    reg_write_error(patch_reg(Patches, P_CTRL), p_ctrl_value(0, 2, 1, 0), 1, "P_CTRL beyond the patches");
  end

  // every W and C field value on a disabled patch
  reg_read(patch_reg(p, P_CTRL), last);
  for (int w = 0; w < 16; w++) begin
    for (int c = 0; c < 16; c++) begin
      bit legal = w >= 2 && w <= int'(CFG.window_rounds) && c >= 1 && c < w;
      apb(1, patch_reg(p, P_CTRL), p_ctrl_value(0, w, c, 0), 4'hF, data, error);
      if (error == legal)
        tb_error($sformatf("P_CTRL W %0d C %0d: pslverr %0d, expected %0d", w, c, error, !legal));
      if (legal) begin
        last = p_ctrl_value(0, w, c, 0);
        accepted++;
      end
      reg_check(patch_reg(p, P_CTRL), last, $sformatf("P_CTRL after W %0d C %0d", w, c), 32'h0000_0FF1);
    end
  end
  if (accepted != CFG.window_rounds * (CFG.window_rounds - 1) / 2)
    tb_error($sformatf("%0d window settings accepted", accepted));

  // packets of patches beyond the build are malformed
  for (int q = int'(Patches); q < 16; q++) u_source.send_packet(q, 16'(q), 1, 0, zero);
  wait_cycles(100);
  reg_check(REG_MALFORMED, u_sb.malformed_count, "MALFORMED");
  if (u_sb.malformed_count != 16 - Patches)
    tb_error($sformatf("scoreboard counted %0d malformed packets", u_sb.malformed_count));
  $display("%0d window settings accepted, %0d malformed packets", accepted, u_sb.malformed_count);
endtask

// every patch of the build at the largest window under load
task automatic test_param_load();
  bring_up(1);
  u_consumer.ready_percent = 80;
  run_load("param_load", 0, 0);
endtask

// W from 2 to the largest window with every commit depth it allows
task automatic test_window_sweep();
  bring_up(1);
  u_consumer.ready_percent = 70;
  u_source.beat_gap_percent = 10;
  run_passes("window_sweep");
endtask

// honeycomb and color-code patches side by side at full load
task automatic test_color_mix();
  bring_up(Images);
  u_consumer.ready_percent = 100;
  run_load("color_mix", 1, CFG == FBP_DEFAULT_CFG);
endtask

// each patch swaps between the two codes in mid-run and starts its next experiment on the new one
task automatic test_code_swap();
  bring_up(Images);
  u_consumer.ready_percent = 90;
  run_load("code_swap", 0, 0);
endtask

// color-code windows that start at each of the six phases
task automatic test_color_phases();
  bring_up(Images);
  u_consumer.ready_percent = 80;
  run_passes("color_phases");
endtask
