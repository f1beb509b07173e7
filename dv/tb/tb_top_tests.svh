// register map, access rules and the first access after reset
task automatic test_registers();
  logic [31:0] data;
  logic [15:0] read_only[$];
  logic [15:0] unmapped[$];
  logic [31:0] selection;
  int phases;
  bit error;

  fork
    apb(0, REG_ID, 32'h0, 4'h0, data, error);
    begin
      wait_cycles(6);
      #3;
      rst_ni = 1'b1;
    end
  join
  if (error || data != ID_VALUE)
    tb_error($sformatf("first access after reset: ID %08h pslverr %0d", data, error));
  $display("first access after reset completed, ports ready %0d edges after release",
           first_ready_edge);

  check_defaults();
  reg_read(REG_TIME, data);
  wait_cycles(37);
  reg_read(REG_TIME, data);

  // unmapped addresses
  unmapped = '{16'h0028, 16'h00FC, 16'h013E, 16'h0400, 16'h0800, 16'h1000, 16'hFFFC};
  unmapped.push_back(patch_reg(Patches, P_CTRL));
  foreach (unmapped[k]) begin
    apb(0, unmapped[k], 32'h0, 4'h0, data, error);
    if (!error) tb_error($sformatf("read of unmapped %04h answered without pslverr", unmapped[k]));
    reg_write_error(unmapped[k], 32'hFFFF_FFFF, 1, "unmapped");
  end

  // read-only registers keep their value
  read_only = '{REG_ID, REG_CONFIG, REG_TIME, REG_STORE_STATUS, REG_MALFORMED, REG_STALE};
  for (int unsigned offset = P_ACTIVE; offset <= P_FAULTS; offset += 4)
    if (offset != P_PERIOD) read_only.push_back(patch_reg(3, 16'(offset)));
  foreach (read_only[k]) reg_write_error(read_only[k], 32'hFFFF_FFFF, 1, "read-only");
  check_defaults();

  // strobes must be all ones
  reg_write_error(REG_CTRL, 32'h0, 1, "pstrb 7", 4'h7);
  reg_write_error(patch_reg(1, P_PERIOD), 32'h0000_0100, 1, "pstrb 3", 4'h3);
  reg_check(REG_CTRL, 32'h1, "CTRL after a refused write");
  reg_check(patch_reg(1, P_PERIOD), PERIOD_DEFAULT, "P_PERIOD after a refused write", 32'hFFFF);

  // read and write registers
  reg_write(REG_CTRL, 32'h0);
  reg_check(REG_CTRL, 32'h0, "CTRL");
  reg_write(REG_CTRL, 32'h1);
  reg_write(REG_ITER, 32'h0000_1406);
  reg_check(REG_ITER, 32'h0000_1406, "ITER", 32'h3F3F);
  reg_write(REG_ITER, IterDefault);
  reg_write(REG_IRQ_ENABLE, 32'h7);
  reg_check(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE", 32'h7);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clear with nothing pending");
  for (int p = 0; p < int'(Patches); p++) begin
    reg_write(patch_reg(p, P_PERIOD), 32'(1000 + 17 * p));
    reg_write(patch_reg(p, P_WEIGHT), 32'(3 * p + 1));
    reg_write(patch_reg(p, P_OSD), 32'hFFFF_FFFE ^ 32'(p << 8) ^ 32'(p & 1));
  end
  for (int p = 0; p < int'(Patches); p++) begin
    reg_check(patch_reg(p, P_PERIOD), 32'(1000 + 17 * p), "P_PERIOD", 32'hFFFF);
    reg_check(patch_reg(p, P_WEIGHT), 32'(3 * p + 1), "P_WEIGHT", 32'h3F);
    reg_check(patch_reg(p, P_OSD), (32'h0000_3F00 ^ 32'(p << 8)) | 32'(p & 1), "P_OSD");
  end
  for (int p = 0; p < int'(Patches); p++) reg_write(patch_reg(p, P_OSD), 32'h0);

  // window and commit depth
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 5, 3, 0), 0, "W 5 C 3");
  reg_check(patch_reg(2, P_CTRL), p_ctrl_value(0, 5, 3, 0), "P_CTRL");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 5, 5, 0), 1, "C equal to W");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 4, 7, 0), 1, "C above W");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 1, 0, 0), 1, "W 1");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 9, 4, 0), 1, "W above the largest window");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 15, 4, 0), 1, "W 15");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 8, 0, 0), 1, "C 0");
  reg_check(patch_reg(2, P_CTRL), p_ctrl_value(0, 5, 3, 0), "P_CTRL after refused writes");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 2, 1, 0), 0, "W 2 C 1");
  reg_write_error(patch_reg(2, P_CTRL), p_ctrl_value(0, 8, 7, 0), 0, "W 8 C 7");
  reg_check(patch_reg(2, P_CTRL), p_ctrl_value(0, 8, 7, 0), "P_CTRL");

  // enable and selection need an active slot
  reg_write_error(patch_reg(4, P_CTRL), p_ctrl_value(1, 8, 4, 0), 1,
                  "enable with no active profile");
  reg_write_error(patch_reg(4, P_PROFILE), p_profile_value(0, 0, 0), 1, "select an empty slot");
  reg_write_error(patch_reg(4, P_PROFILE), p_profile_value(3, 1, 16'h55), 1,
                  "select an empty slot");
  reg_check(patch_reg(4, P_CTRL), p_ctrl_value(0, 8, 4, 0), "P_CTRL after a refused enable");
  reg_check(patch_reg(4, P_PROFILE), 32'h0, "P_PROFILE after a refused selection");
  reg_check(patch_reg(4, P_STATUS), 32'h0, "P_STATUS of a disabled patch");

  // starting phase against the phase count of the image's slot header
  write_image(0, 0, 1);
  check_slot_state(0, SLOT_ACTIVE);
  phases = int'(image_word(0, SLOT_PHASE, TABLE_SLOT_HEADER, 0) & 64'hF);
  if (phases < 1 || phases > PHASES) $fatal(1, "image 0 has %0d phases", phases);
  selection = p_profile_value(0, phases - 1, 16'hA5C3);
  reg_write_error(patch_reg(5, P_PROFILE), selection | 32'h0000_FF8C, 0,
                  "last phase, reserved bits set");
  reg_check(patch_reg(5, P_PROFILE), selection, "P_PROFILE reads zero outside its fields");
  reg_write_error(patch_reg(5, P_PROFILE), p_profile_value(0, phases, 16'h0101), 1,
                  "phase equal to the phase count");
  reg_check(patch_reg(5, P_PROFILE), selection, "P_PROFILE after a phase at the phase count");
  reg_write_error(patch_reg(5, P_PROFILE), p_profile_value(0, 7, 16'h0202), 1, "phase 7");
  reg_check(patch_reg(5, P_PROFILE), selection, "P_PROFILE after phase 7");
  reg_check(patch_reg(5, P_ACTIVE), 32'h0000_0100, "P_ACTIVE with the first selection pending");

  // reset returns every register to its default
  reset_dut();
  wait_ready();
  check_defaults();
endtask

typedef struct {
  int unsigned phase;
  int unsigned kind;
  int unsigned index;
  int unsigned code;
  string       what;
} image_fault_t;

// profile port: bursts, activation, refused bursts and load-time checks
task automatic test_profile_load();
  logic [63:0] data[$];
  logic [63:0] strb_data[$];
  logic [7:0] strb[$];
  logic [63:0] good;
  logic [31:0] address;
  logic [31:0] status;
  image_fault_t faults[$];

  bring_up(0);
  u_axi.aw_gap_max = 4;
  u_axi.w_gap_percent = 30;
  u_axi.b_ready_percent = 50;

  write_image(0, 0, 0, 16);
  check_slot_state(0, SLOT_LOADING);
  activate_slot(0, AXI_RESP_OKAY);
  u_axi.wait_idle();
  check_slot_state(0, SLOT_ACTIVE);

  // refused bursts write nothing
  data = '{64'h1};
  u_axi.burst(prof_addr(0, 0, 4, 0) | 32'h0040_0000, data, AXI_RESP_SLVERR, "address bit 22");
  u_axi.burst(prof_addr(0, 0, 4, 0) | 32'h8000_0000, data, AXI_RESP_SLVERR, "address bit 31");
  u_axi.burst(prof_addr(0, 0, 6, 0), data, AXI_RESP_SLVERR, "table 6");
  u_axi.burst(prof_addr(0, 6, 1, 0), data, AXI_RESP_SLVERR, "phase 6");
  u_axi.burst(prof_addr(0, 0, 0, 0), data, AXI_RESP_SLVERR, "slot header at phase 0");
  u_axi.burst(prof_addr(0, 7, 2, 0), data, AXI_RESP_SLVERR, "detectors at phase 7");
  u_axi.burst(prof_addr(0, 1, 1, 1), data, AXI_RESP_SLVERR, "phase header index 1");
  data = '{64'h1, 64'h2};
  u_axi.burst(prof_addr(0, 0, 4, 23), data, AXI_RESP_SLVERR, "priors past the table");
  u_axi.burst(prof_addr(0, 2, 5, 8), data, AXI_RESP_SLVERR, "observables past the table");
  u_axi.burst(prof_addr(0, 0, 3, 511), data, AXI_RESP_SLVERR, "beats past the table");
  strb = '{8'hFF, 8'hFF};
  u_axi.burst_full(prof_addr(0, 0, 4, 0), data, strb, AXI_RESP_SLVERR, "awsize 2", 3'd2,
                   AXI_BURST_INCR);
  u_axi.burst_full(prof_addr(0, 0, 4, 0), data, strb, AXI_RESP_SLVERR, "fixed burst", 3'd3, 2'b00);
  u_axi.wait_idle();
  check_slot_state(0, SLOT_ACTIVE);

  // a beat with a partial strobe is skipped and the burst answers SLVERR
  strb_data = '{64'h1, 64'h2, 64'h3};
  strb = '{8'hFF, 8'h0F, 8'hFF};
  u_axi.burst_full(prof_addr(3, 0, 4, 0), strb_data, strb, AXI_RESP_SLVERR, "partial strobe", 3'd3,
                   AXI_BURST_INCR);
  u_axi.wait_idle();
  check_slot_state(3, SLOT_LOADING);
  activate_slot(3, AXI_RESP_OKAY, 0);
  u_axi.wait_idle();
  check_slot_state(3, SLOT_EMPTY);

  // a selected slot is in use
  select_profile(0, 0, 0, 0);
  data = '{64'h0};
  u_axi.burst(prof_addr(0, 0, 4, 0), data, AXI_RESP_SLVERR, "write to a slot in use");
  activate_slot(0, AXI_RESP_SLVERR);
  activate_slot(0, AXI_RESP_SLVERR, 0);
  u_axi.wait_idle();
  check_slot_state(0, SLOT_ACTIVE);
  reg_write_error(patch_reg(1, P_PROFILE), p_profile_value(1, 0, 0), 1,
                  "select a slot being loaded");

  // load-time checks, one fault at a time in slot 1
  write_image(0, 1, 0, 16);
  check_slot_state(1, SLOT_LOADING);
  faults = '{
      '{0, 3, 0, 1, "two lanes in one bank"},
      '{0, 3, 0, 2, "lane detector out of range"},
      '{SLOT_PHASE, 0, 0, 3, "phase count 0"},
      '{1, 2, 0, 4, "term offset 7"},
      '{2, 3, 0, 5, "lane 0 without first"}
  };
  foreach (faults[k]) begin
    logic [63:0] bad;
    good = image_word(0, faults[k].phase, faults[k].kind, faults[k].index);
    bad  = good;
    case (faults[k].code)
      1: begin
        if (!good[14] || !good[46])
          $fatal(1, "profile: lanes 0 and 1 of beat 0 are not both valid");
        bad[43:32] = good[11:0];
      end
      2: bad[22:16] = 7'd127;
      3: bad[3:0] = 4'd0;
      4: begin
        if (!good[15]) $fatal(1, "profile: term 0 of detector 0 is not valid");
        bad[11:9] = 3'd7;
      end
      default: begin
        if (!good[12]) $fatal(1, "profile: lane 0 of beat 0 does not start a check");
        bad[12] = 1'b0;
      end
    endcase
    address = prof_addr(1, faults[k].phase, faults[k].kind, faults[k].index);
    write_word(1, address, bad);
    activate_slot(1, AXI_RESP_SLVERR);
    u_axi.wait_idle();
    reg_read(REG_STORE_STATUS, status);
    if (status[3:2] != 2'(SLOT_LOADING) || status[11:8] != 4'(faults[k].code) || status[13:12] != 2'd1)
      tb_error($sformatf(
               "STORE_STATUS %08h after %s, expected slot 1 loading with code %0d",
               status,
               faults[k].what,
               faults[k].code
               ));
    reg_check(REG_IRQ_STATUS, 32'h4, {"IRQ_STATUS after a failed activation: ", faults[k].what},
              32'h7);
    if (k == 0) begin
      if (irq) tb_error($sformatf("irq raised with every cause disabled"));
      reg_write(REG_IRQ_ENABLE, 32'h4);
      wait_cycles(2);
      if (!irq) tb_error($sformatf("irq low with the store cause pending and enabled"));
    end
    reg_write(REG_IRQ_STATUS, 32'h4);
    reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the clear", 32'h7);
    wait_cycles(2);
    if (irq) tb_error($sformatf("irq still high after the clear"));
    write_word(1, address, good);
    u_axi.wait_idle();
  end
  activate_slot(1, AXI_RESP_OKAY);
  u_axi.wait_idle();
  check_slot_state(1, SLOT_ACTIVE);

  // a successful write takes an unused slot back to loading
  write_word(1, prof_addr(1, 0, 4, 0), image_word(0, 0, 4, 0));
  u_axi.wait_idle();
  check_slot_state(1, SLOT_LOADING);
  activate_slot(1, AXI_RESP_OKAY);
  u_axi.wait_idle();
  reg_check(REG_STORE_STATUS, 32'h0000_000F, "STORE_STATUS with slots 0 and 1 active",
            32'h0000_00FF);
  reg_write_error(patch_reg(1, P_PROFILE), p_profile_value(1, 2, 0), 0, "select slot 1");
endtask

task automatic wait_sent(int p, int unsigned count);
  while (u_source.sent[p] < count) @(negedge clk_i);
  wait_cycles(40);
endtask

task automatic check_ingress(int p);
  logic [31:0] status;
  reg_check(patch_reg(p, P_ROUNDS), u_sb.rounds_count[p], $sformatf("ROUNDS of patch %0d", p));
  reg_check(patch_reg(p, P_DROPS), u_sb.drops_count[p], $sformatf("DROPS of patch %0d", p));
  reg_check(patch_reg(p, P_REPEATS), u_sb.repeats_count[p], $sformatf("REPEATS of patch %0d", p));
  reg_check(patch_reg(p, P_FAULTS), u_sb.faults_count[p], $sformatf("FAULTS of patch %0d", p));
  reg_read(patch_reg(p, P_STATUS), status);
  if (status[2:0] != 3'(u_sb.state[p]))
    tb_error($sformatf(
             "P_STATUS of patch %0d: state %0d, expected %0d", p, status[2:0], u_sb.state[p]));
  if (u_sb.state[p] inside {ST_RUNNING, ST_FAULTED} && status[31:16] != 16'(u_sb.expected_round[p]))
    tb_error($sformatf(
             "P_STATUS of patch %0d: expected round %04h, model %04h",
             p,
             status[31:16],
             u_sb.expected_round[p]
             ));
endtask

function automatic stream_beat_t beat(int p, int unsigned round, bit start, bit last_round,
                                      bit last, logic [63:0] data = 64'h0);
  stream_beat_t b;
  b.data = data;
  b.user = u_source.user_of(p, round, start, last_round);
  b.last = last;
  return b;
endfunction

// well-formed except for the beat count and tlast
function automatic void send_odd_packet(int p, int unsigned round, int unsigned beats);
  stream_beat_t list[$];
  for (int unsigned k = 0; k < beats; k++)
  list.push_back(beat(p, round, 0, 0, k == beats - 1, 64'(k)));
  u_source.send_beats(list);
endfunction

task automatic flush_patch(int p, int unsigned window, int unsigned commit);
  logic [31:0] data;
  int unsigned waited = 0;
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, window, commit, 1));
  do begin
    reg_read(patch_reg(p, P_CTRL), data);
    waited++;
    if (waited > 2000) $fatal(1, "flush of patch %0d did not end", p);
  end while (data[16]);
endtask

// ingress rules: repeats, a missing round, malformed packets, flush and restart
task automatic test_ingress_events();
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  stream_beat_t list[$];
  int unsigned round;

  bring_up(1);
  load_scenario("ingress_events");
  foreach (setting[p]) u_source.allowed[p] = 0;
  u_consumer.ready_percent  = 80;
  u_source.beat_gap_percent = 10;
  reg_write(REG_IRQ_ENABLE, 32'h1);
  enable_patches();
  select_profile(4);
  reg_write(patch_reg(4, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  start_streams(600, 75);

  // a repeated round
  wait_sent(0, 9);
  u_source.repeat_next[0] = 1;
  wait_sent(0, 10);
  if (u_sb.repeats_count[0] != 1) $fatal(1, "the repeated round was not seen at the port");
  check_ingress(0);

  // a missing round faults only its patch
  wait_sent(1, 12);
  u_source.skip_count[1] = 1;
  wait_sent(1, 13);
  if (u_sb.state[1] != ST_FAULTED) $fatal(1, "the skipped round did not fault the model");
  u_source.stop_stream(1);
  wait_cycles(60);
  check_ingress(1);
  reg_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a fault", 32'h7);
  if (!irq) tb_error($sformatf("irq low with the fault cause pending and enabled"));
  reg_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(2);
  if (irq) tb_error($sformatf("irq high after the fault cause was cleared"));
  for (int k = 0; k < 5000 && !u_sb.fault_reported[1]; k++) @(negedge clk_i);
  if (!u_sb.fault_reported[1]) $fatal(1, "no fault record of patch 1 within 5000 cycles");

  // malformed packets, then a well-formed one that must still be taken
  wait_sent(2, 14);
  round = u_sb.expected_round[2];
  send_odd_packet(2, round, 3);
  send_odd_packet(2, round, 7);
  send_odd_packet(2, round, 6);
  list.delete();
  for (int k = 0; k < ROUND_BEATS; k++)
    list.push_back(beat(2, k == 2 ? round + 1 : round, 0, 0, k == 4));
  u_source.send_beats(list);
  u_source.send_packet(5, 16'h0042, 1, 0, zero);
  u_source.send_packet(9, 16'h0001, 1, 0, zero);
  send_odd_packet(15, 16'h0002, 2);
  u_source.send_packet(4, 16'h0077, 0, 0, zero);
  wait_cycles(200);
  check_ingress(2);
  check_ingress(4);
  check_ingress(5);
  reg_check(REG_MALFORMED, u_sb.malformed_count, "MALFORMED");
  wait_sent(2, 15);
  check_ingress(2);

  // a start inside a running experiment, and W changed while running
  wait_sent(3, 15);
  u_source.send_packet(3, u_sb.expected_round[3], 1, 0, zero);
  wait_cycles(100);
  check_ingress(3);
  reg_write_error(patch_reg(0, P_CTRL), p_ctrl_value(1, 6, 3, 0), 1, "W and C of a running patch");

  // the first experiments end
  for (int k = 0; k < 100000; k++) begin
    if (u_sb.record_experiment[0] >= 1 && u_sb.record_experiment[2] >= 1 && u_sb.record_experiment[3] >= 1)
      break;
    @(negedge clk_i);
  end
  foreach (setting[p])
    if (setting[p].used && p != 1 && u_sb.record_experiment[p] < 1)
      $fatal(1, "patch %0d did not finish", p);
  wait_cycles(50);
  check_patch(0);
  check_patch(2);
  check_patch(3);

  // the block-wide enable drops packets of an armed patch
  reg_write(REG_CTRL, 32'h0);
  u_source.send_packet(0, 16'h7777, 1, 0, zero);
  wait_cycles(60);
  check_ingress(0);
  reg_write(REG_CTRL, 32'h1);

  // flush and restart of the faulted patch, next experiments of the others
  u_source.drop_experiment(1, 0);
  flush_patch(1, 8, 4);
  check_patch(1);
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    select_profile(p);
    u_source.allowed[p] = 1;
    u_source.begin_stream(p, 100 + 75 * p);
  end
  wait_streams(60000);
  check_all_patches();
  check_ingress(4);
  check_ingress(5);
  reg_check(REG_MALFORMED, u_sb.malformed_count, "MALFORMED");
  report_latency(0);
endtask

task automatic check_defaults_after_reset(int drops_patch);
  logic [31:0] data;
  reg_check(REG_ID, ID_VALUE, "ID");
  reg_check(REG_CTRL, 32'h1, "CTRL");
  reg_check(REG_ITER, IterDefault, "ITER", 32'h3F3F);
  reg_check(REG_MALFORMED, 32'h0, "MALFORMED");
  reg_check(REG_STALE, 32'h0, "STALE");
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
  reg_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
  for (int p = 0; p < int'(Patches); p++) begin
    reg_check(patch_reg(p, P_CTRL), p_ctrl_value(0, 8, 4, 0), "P_CTRL");
    reg_check(patch_reg(p, P_PROFILE), 32'h0, "P_PROFILE");
    reg_check(patch_reg(p, P_ACTIVE), 32'h0, "P_ACTIVE");
    reg_check(patch_reg(p, P_PERIOD), PERIOD_DEFAULT, "P_PERIOD", 32'hFFFF);
    reg_check(patch_reg(p, P_STATUS), 32'h0, "P_STATUS");
    reg_check(patch_reg(p, P_DROPS), p == drops_patch ? 32'h1 : 32'h0, "DROPS");
    for (int unsigned offset = P_ROUNDS; offset <= P_FAULTS; offset += 4)
    if (offset != P_DROPS)
      reg_check(patch_reg(p, 16'(offset)), 32'h0, $sformatf("counter %02h", offset));
    reg_check(patch_reg(p, P_WEIGHT), 32'h0, "P_WEIGHT");
    reg_check(patch_reg(p, P_OSD), 32'h0, "P_OSD");
  end
endtask

// a profile burst between its address and its response
function automatic bit profile_burst_open();
  return awvalid || wvalid || (u_axi.answered != u_axi.issued && u_axi.aw_queue.size() == 0);
endfunction

// reset with packets, bursts, records and an APB access in flight
task automatic test_reset_midtraffic();
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  logic [63:0] word[$];
  logic [31:0] data;
  bit error;

  bring_up(1);
  load_scenario("ingress_events");
  foreach (setting[p]) u_source.allowed[p] = 0;
  u_consumer.ready_percent = 60;
  enable_patches();
  reg_write(REG_IRQ_ENABLE, 32'h7);
  for (int p = 0; p < int'(Patches); p++) reg_write(patch_reg(p, P_PERIOD), 32'h0000_0200);
  start_streams(600, 75);
  u_axi.aw_gap_max = 3;
  u_axi.w_gap_percent = 20;
  u_axi.b_ready_percent = 40;
  fork
    write_image(0, 1, 0, 16);
  join_none
  wait_cycles(rng_range(5500, 8000));

  // Records leave the frame port at the flit rate and the image may be written by now, so the
  // reset waits for a record on offer while one-beat bursts keep a profile burst open. Both are
  // sampled a step after the falling edge, once the drivers have moved.
  word = '{image_data[0][0]};
  for (int waited = 0; waited < 8000; waited++) begin
    wait_cycles(1);
    #1;
    if (frm_tvalid && profile_burst_open()) break;
    if (u_axi.answered == u_axi.issued)
      u_axi.burst(to_slot(image_addr[0][0], 1), word, AXI_RESP_OKAY, "burst open at reset");
  end
  if (!frm_tvalid || !profile_burst_open())
    $fatal(1, "reset_midtraffic: no record on offer and profile burst open to cut by the reset");
  $display("[%0d] reset in mid-traffic: %0d records seen, axi %0d of %0d answered", cycle,
           u_sb.latency_records, u_axi.answered, u_axi.issued);

  // transfers are offered all through reset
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
      u_source.send_packet(6, 16'h0123, 1, 0, zero);
      word = '{64'h0};
      u_axi.burst(prof_addr(2, 0, 4, 0), word, AXI_RESP_OKAY, "first burst after reset");
      wait_cycles(12);
      #3;
      rst_ni = 1'b1;
    end
    begin
      wait_cycles(3);
      apb(0, REG_ID, 32'h0, 4'h0, data, error);
    end
  join
  if (error || data != ID_VALUE)
    $fatal(1, "APB read held through reset: %08h pslverr %0d", data, error);
  u_axi.wait_idle();
  wait_cycles(30);
  check_defaults_after_reset(6);
  reg_check(REG_STORE_STATUS, 32'h0000_0010, "STORE_STATUS after reset and one burst", 32'hFF);

  // the block decodes again
  write_image(0, 0, 1, 32);
  run_scenario("first_windows", 600, 75, 1, 60000);
endtask

// decoding scenarios
task automatic test_one_patch();
  bring_up(1);
  u_consumer.ready_percent  = 70;
  u_source.beat_gap_percent = 20;
  run_scenario("one_patch", 600, 0, 1, 60000);
endtask

task automatic test_eight_patches_one_engine();
  if (CFG.engines != 1)
    $fatal(1, "eight_patches_one_engine needs the one-engine build (ENGINES=1)");
  bring_up(1);
  u_consumer.ready_percent = 100;
  // jobs of the eight patches spread evenly over the four rounds of a window step
  run_scenario("eight_patches_one_engine", 3000, 1500, 1, 150000);
endtask

task automatic test_four_engines_full_load();
  bring_up(1);
  u_consumer.ready_percent = 100;
  run_scenario("four_engines_full_load", 600, 5, 1, 60000);
endtask

task automatic test_zero_and_saturated();
  bring_up(1);
  u_consumer.ready_percent = 80;
  run_scenario("zero_and_saturated", 600, 97, 1, 60000);
endtask

task automatic test_first_windows();
  bring_up(1);
  u_consumer.ready_percent = 70;
  u_consumer.stall_percent = 2;
  u_consumer.stall_max = 40;
  run_scenario("first_windows", 600, 61, 1, 30000);
endtask

task automatic test_final_flush();
  bring_up(1);
  u_consumer.ready_percent = 50;
  u_consumer.stall_percent = 3;
  u_consumer.stall_max = 200;
  load_scenario("final_flush");
  enable_patches();
  foreach (setting[p]) u_source.period[p] = 600;
  u_source.period[0] = 150;
  u_source.period[1] = 300;
  u_source.period[3] = 150;
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    reg_write(patch_reg(p, P_PERIOD), u_source.period[p]);
    u_source.begin_stream(p, 50 + 37 * p);
  end
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
endtask

task automatic test_aligned_final_flush();
  bring_up(1);
  u_consumer.ready_percent = 100;
  run_scenario("aligned_final_flush", 600, 5, 1, 60000);
endtask

// two runs that differ in the noisy patch only
observed_t first_run[MAX_PATCHES][$];

task automatic run_pair(string name, int slots, int unsigned stagger = 5, int noisy = 0,
                        bit noisy_extras = 0);
  int unsigned exact = 0;
  int unsigned worst_permille = 0;
  int unsigned late_first;
  bring_up(slots);
  u_consumer.ready_percent = 100;
  run_scenario({name, "_a"}, 600, stagger, 0, 60000);
  foreach (first_run[p]) first_run[p] = u_sb.observed[p];
  late_first = u_sb.late_records;
  bring_up(slots);
  u_consumer.ready_percent = 100;
  run_scenario({name, "_b"}, 600, stagger, 0, 60000);
  for (int p = 0; p < int'(Patches); p++) begin
    if (!setting[p].used || p == noisy) continue;
    if (u_sb.observed[p].size() != first_run[p].size()) begin
      tb_error($sformatf(
               "isolation: patch %0d has %0d records, %0d in the first run",
               p,
               u_sb.observed[p].size(),
               first_run[p].size()
               ));
      continue;
    end
    for (int k = 0; k < first_run[p].size(); k++) begin
      observed_t   a = first_run[p][k];
      observed_t   b = u_sb.observed[p][k];
      int unsigned permille;
      if (record_key(a.data) != record_key(b.data))
        tb_error($sformatf(
                 "isolation: patch %0d record %0d differs\n  first  %s\n  second %s",
                 p,
                 k,
                 record_text(
                     a.data
                 ),
                 record_text(
                     b.data
                 )
                 ));
      permille = a.latency ? b.latency * 1000 / a.latency : 1000;
      if (permille > worst_permille) worst_permille = permille;
      if (b.latency == a.latency) exact++;
      if (b.latency * 100 > a.latency * 105)
        tb_error($sformatf(
                 "isolation: patch %0d record %0d latency %0d, %0d in the first run",
                 p,
                 k,
                 b.latency,
                 a.latency
                 ));
    end
  end
  $display("isolation: %0d latencies of the other patches equal, largest ratio %0d.%03d", exact,
           worst_permille / 1000, worst_permille % 1000);
  if (late_first != 0) tb_error($sformatf("%0d late records in the first run", late_first));
  if (u_sb.late_records != 0)
    tb_error($sformatf("%0d late records in the second run", u_sb.late_records));

  // the noisy patch must have run extras, or the pair shows nothing about them
  if (noisy_extras) begin
    foreach (u_sb.observed[noisy][k]) begin
      logic [63:0] data = u_sb.observed[noisy][k].data;
      if (!data[26]) tb_error($sformatf("isolation: a record of the noisy patch converged: %s",
                                        record_text(data)));
    end
    $display("isolation: noisy patch %0d, %0d of %0d records with extra iterations", noisy,
             u_sb.extra_records[noisy], u_sb.observed[noisy].size());
    if (u_sb.extra_records[noisy] == 0)
      tb_error($sformatf("isolation: noisy patch %0d ran no extra iteration", noisy));
  end
endtask

task automatic test_early_finish_isolation();
  run_pair("early_finish_isolation", 1);
endtask

// patch 7 is noisy, because in an aligned wave only the last job placed sees no other waiting
task automatic test_noisy_patch_isolation();
  run_pair("noisy_patch_isolation", 1, 5, 7, 1);
endtask

task automatic test_profile_swap_isolation();
  run_pair("profile_swap_isolation", 2);
endtask

// the noisy patch also swaps to slot 1, with windows spread over a window step
task automatic test_noisy_swap_isolation();
  run_pair("noisy_swap_isolation", 2, 300, 0, 1);
endtask

// every record of the worst-case scenario must report failed and meet the deadline
task automatic check_worst_case(int unsigned windows);
  int unsigned extra = 0;
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    if (u_sb.commits_count[p] < windows)
      tb_error($sformatf("worst case: patch %0d committed %0d records, fewer than %0d", p,
                         u_sb.commits_count[p], windows));
    foreach (u_sb.observed[p][k])
      if (!u_sb.observed[p][k].data[26])
        tb_error($sformatf("worst case: a record converged: %s",
                           record_text(u_sb.observed[p][k].data)));
    extra += u_sb.extra_records[p];
  end
  $display("worst case: %0d records, %0d with extra iterations, max latency %0d cycles",
           u_sb.latency_records, extra, u_sb.latency_max);
endtask

task automatic test_worst_case_aligned();
  bring_up(1);
  u_consumer.ready_percent = 100;
  run_scenario("worst_case", 600, 5, 1, 80000);
  check_worst_case(6);
endtask

task automatic test_worst_case_staggered();
  bring_up(1);
  u_consumer.ready_percent = 100;
  run_scenario("worst_case", 600, 300, 1, 80000);
  check_worst_case(6);
endtask

task automatic test_worst_case_one_engine();
  if (CFG.engines != 1) $fatal(1, "worst_case_one_engine needs the one-engine build (ENGINES=1)");
  bring_up(1);
  u_consumer.ready_percent = 100;
  run_scenario("worst_case", 3000, 1500, 1, 300000);
  check_worst_case(6);
endtask

task automatic set_period(int p, int unsigned period);
  reg_write(patch_reg(p, P_PERIOD), period);
  u_source.period[p] = period;
endtask

// rounds every period cycles with P_PERIOD zero, so no job of the patch is predicted
task automatic set_unpredicted_period(int p, int unsigned period);
  reg_write(patch_reg(p, P_PERIOD), 0);
  u_source.period[p] = period;
endtask

// One engine, period 750. Patch 0 never converges at the largest weight and its windows end
// 150 cycles before patch 1's and 220 before patch 2's, one window step after both started.
// When patch 0's job is placed, patch 1's and patch 2's next jobs are predicted 150 and 220
// cycles after it enters, inside the 761 cycles of charge(8, 0) and the margin, and no other
// engine covers them, so rule 4 leaves no extra. Rules 1 to 3 alone would allow the ITER limit.
// Placed after patches 0 and 1, patch 2's job then ends 61 cycles before its deadline in the
// timetable, less than the 88 cycles of a single extra, so every extra that rule 4 refuses
// would make patch 2 late. Once patches 1 and 2 have placed their final jobs no prediction
// stands, and patch 0's last job gets extras.
task automatic test_prediction_refuses_extra();
  int unsigned Period = 750;
  int unsigned Start[3] = '{16'h0B00, 16'h0B40, 16'h0B80};
  int unsigned window;
  int unsigned commit;
  int unsigned base;
  int unsigned allowed;
  int unsigned records;
  longint stamp[3];
  longint placed;
  longint second;
  longint third;
  longint urgent;
  if (CFG.engines != 1)
    $fatal(1, "prediction_refuses_extra needs the one-engine build (ENGINES=1)");
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("prediction_refuses_extra");
  enable_patches();
  for (int p = 0; p < 3; p++) set_period(p, Period);
  u_source.begin_stream(1, 50);
  u_source.begin_stream(2, 120);
  u_source.begin_stream(0, 2900);
  wait_streams(80000);
  check_all_patches();
  records = u_sb.observed[0].size();
  if (records != 5) tb_error($sformatf("prediction: patch 0 has %0d records, expected 5", records));
  foreach (u_sb.observed[0][k]) begin
    logic [63:0] data = u_sb.observed[0][k].data;
    $display("prediction: patch 0 record %0d ran %0d iterations", k, data[35:30]);
    if (k < 4 && data[35:30] != Guaranteed)
      tb_error($sformatf(
               "prediction: patch 0 was granted extras while another job was predicted: %s",
               record_text(data)
               ));
    if (k == 4 && data[35:30] <= Guaranteed)
      tb_error($sformatf(
               "prediction: patch 0 got no extra with no prediction standing: %s", record_text(data)
               ));
  end

  // Each regular window of patch 0 against the next windows of patches 1 and 2. Patch 0 is
  // placed 7 to 16 cycles after its entry, before the others enter, and patches 1 and 2 follow
  // as the engine opens. The earliest placement leaves patch 2 the most time.
  window = setting[0].window;
  commit = setting[0].commit;
  base = charge(window);
  for (int k = 0; k < 4; k++) begin
    for (int p = 0; p < 3; p++)
      stamp[p] = window_stamp(p, 0, (Start[p] + window - 1 + commit * (p == 0 ? k : k + 1)) & 16'hFFFF);
    if (stamp[1] + FORM_ALLOWANCE <= stamp[0] + FORM_ALLOWANCE + 16 || stamp[2] <= stamp[1])
      $fatal(1, "prediction: window %0d of patch 0 is not placed alone ahead of patches 1 and 2", k);

    // rules 1 to 3 at the latest placement
    allowed = extras_within(stamp[0] + DEADLINE_CYCLES - (stamp[0] + FORM_ALLOWANCE + 16) - base - WIND_DOWN - 8,
                            window);
    if (allowed > MaximumIterations - Guaranteed) allowed = MaximumIterations - Guaranteed;

    // One extra for patch 0 moves patches 1 and 2 back by its charged time. Patch 2 falls urgent
    // only once patch 1 holds the engine, which has no extras to revoke.
    placed = stamp[0] + FORM_ALLOWANCE + 7;
    second = placed + base + extra_time(1, window) - LOAD_OVERLAP;
    third = second + base - LOAD_OVERLAP;
    urgent = stamp[2] + DEADLINE_CYCLES - base - WIND_DOWN - 8 - REVOKE_CYCLES - 8;
    $display("prediction: window %0d, rules 1 to 3 allow patch 0 %0d extras, one extra would end patch 2's job %0d cycles past its deadline",
             k, allowed, third + base + WIND_DOWN - (stamp[2] + DEADLINE_CYCLES));
    if (allowed == 0 || urgent < second || third + base + WIND_DOWN <= stamp[2] + DEADLINE_CYCLES)
      $fatal(1, "prediction: window %0d does not make an extra for patch 0 late for patch 2", k);
  end

  foreach (u_sb.observed[2][k]) begin
    logic [63:0] data = u_sb.observed[2][k].data;
    if (data[27] || u_sb.observed[2][k].latency > DEADLINE_CYCLES)
      tb_error($sformatf("prediction: patch 2's record %0d is late, latency %0d: %s", k,
                         u_sb.observed[2][k].latency, record_text(data)));
  end
  report_latency(1);
endtask

// Patches 0 to 3 never converge at the largest weight, their windows 20 cycles apart, so
// each job is placed alone with no prediction standing and reserves the 20 extras that ITER
// allows, one fewer than rule 2 would. Patches 4 to 7 run one experiment of eight rounds, whose
// only job is final. Their P_PERIOD is zero, so their start rounds predict nothing, and they end
// 350 to 380 cycles after patch 0's window, after patches 0 to 3 are placed, so their final jobs
// are predicted too late to hold back those extras. They find every engine reserved until about
// 2,260 cycles after the stamps and must revoke to meet their deadlines.
task automatic test_revocation_final_jobs();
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
  for (int p = 0; p < 4; p++) begin
    logic [63:0] data = u_sb.observed[p][0].data;
    $display("revocation: patch %0d first record ran %0d iterations", p, data[35:30]);
    if (data[35:30] <= Guaranteed)
      tb_error($sformatf("revocation: patch %0d ran no extra iteration in its first window: %s", p,
                         record_text(data)));
  end
  report_latency(1);
endtask

// One engine, period 600. Patch 0's first job holds extras when a missing round faults the patch
// during its guaranteed part, while patch 1's first job waits for the engine. Patch 1's P_PERIOD
// is zero, so none of its jobs is predicted and patch 0's first job reserves extras.
task automatic test_fault_revocation();
  int unsigned Period = 600;
  int unsigned Lead0 = 50;
  int unsigned Lead1 = 450;
  int unsigned window;
  int unsigned base;
  observed_t plain[$];
  int unsigned last0;
  int unsigned last1;
  int unsigned fault;
  int unsigned free;
  int unsigned bound;
  if (CFG.engines != 1) $fatal(1, "fault_revocation needs the one-engine build (ENGINES=1)");

  // without a fault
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
  base = charge(window);

  // the round after patch 0's first window is skipped, and the next one faults the patch
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("fault_revocation");
  enable_patches();
  set_period(0, Period);
  set_unpredicted_period(1, Period);
  u_source.begin_stream(0, Lead0);
  u_source.begin_stream(1, Lead1);
  while (u_source.sent[0] < window) @(negedge clk_i);
  u_source.skip_count[0] = 1;
  wait_sent(0, window + 1);
  if (u_sb.state[0] != ST_FAULTED) $fatal(1, "the skipped round did not fault the model");
  u_source.stop_stream(0);
  wait_streams(60000);
  check_all_patches();
  report_latency(0);

  // patch 1's records keep their contents
  if (u_sb.observed[1].size() != plain.size() || plain.size() == 0) begin
    tb_error($sformatf("fault: patch 1 has %0d records, %0d without the fault",
                       u_sb.observed[1].size(), plain.size()));
  end else begin
    foreach (plain[k]) begin
      if (record_key(plain[k].data) != record_key(u_sb.observed[1][k].data))
        tb_error($sformatf("fault: patch 1 record %0d differs\n  plain   %s\n  faulted %s", k,
                           record_text(plain[k].data), record_text(u_sb.observed[1][k].data)));
    end

    // The revoked job frees the engine REVOKE cycles after the fault, but not before its
    // guaranteed charge ends. Patch 0 is placed at most 16 cycles after its entry, and patch 1
    // at most 9 cycles after the engine is free, and its record follows within its own charge
    // and the wind-down. Times count from the stream start, with 16 cycles for the fault to
    // reach the scheduler.
    last0 = Lead0 + (window - 1) * Period;
    last1 = Lead1 + (window - 1) * Period;
    fault = Lead0 + window * Period + 16;
    free = fault + REVOKE_CYCLES;
    if (free < last0 + FORM_ALLOWANCE + 16 + base) free = last0 + FORM_ALLOWANCE + 16 + base;
    bound = free + 9 + base + WIND_DOWN - last1;
    $display("fault: patch 1 first latency %0d without the fault, %0d with it, bound %0d",
             plain[0].latency, u_sb.observed[1][0].latency, bound);
    if (plain[0].latency <= bound)
      tb_error("fault: patch 1 did not wait behind patch 0's extras in the run without the fault");
    if (u_sb.observed[1][0].latency > bound)
      tb_error($sformatf("fault: patch 1's first record came %0d cycles after its last round, past %0d",
                         u_sb.observed[1][0].latency, bound));
  end

  halt_prediction(0);
endtask

task automatic test_random_init();
  wait_cycles(4);
  #3;
  rst_ni = 1'b1;
  wait_ready();
  check_defaults();
  bring_up(1);
  u_consumer.ready_percent = 80;
  run_scenario("first_windows", 600, 61, 1, 30000);
endtask

// every test is its own process, so that no simulator function holds them all
bit test_started = 0;
bit test_known = 0;

`define TB_TOP_TEST(NAME) \
    initial begin \
      wait (test_started); \
      if (test_name == `"NAME`") begin \
        test_known = 1; \
        test_``NAME(); \
        if (errors != 0) $fatal(1, "%0d errors", errors); \
        $display("PASS tb_top %s", test_name); \
        $finish; \
      end \
    end

`TB_TOP_TEST(registers)
`TB_TOP_TEST(profile_load)
`TB_TOP_TEST(ingress_events)
`TB_TOP_TEST(reset_midtraffic)
`TB_TOP_TEST(one_patch)
`TB_TOP_TEST(eight_patches_one_engine)
`TB_TOP_TEST(four_engines_full_load)
`TB_TOP_TEST(zero_and_saturated)
`TB_TOP_TEST(first_windows)
`TB_TOP_TEST(final_flush)
`TB_TOP_TEST(aligned_final_flush)
`TB_TOP_TEST(early_finish_isolation)
`TB_TOP_TEST(noisy_patch_isolation)
`TB_TOP_TEST(profile_swap_isolation)
`TB_TOP_TEST(random_init)
`TB_TOP_TEST(noisy_swap_isolation)
`TB_TOP_TEST(worst_case_aligned)
`TB_TOP_TEST(worst_case_staggered)
`TB_TOP_TEST(worst_case_one_engine)
`TB_TOP_TEST(prediction_refuses_extra)
`TB_TOP_TEST(revocation_final_jobs)
`TB_TOP_TEST(fault_revocation)
