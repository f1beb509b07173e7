localparam logic [31:0] IrqFault = 32'h1;
localparam int ClearOffsetLow = -3;
localparam int ClearOffsetHigh = 3;
localparam int unsigned PacketPhases = 5;
localparam int unsigned MeetPackets = 8;
localparam int unsigned MeetRunCycles = 80;
localparam int unsigned MeetPatch = 1;
localparam logic [31:0] NewPeriod = 32'h0000_04D2;
localparam logic [31:0] NewWeight = 32'h0000_0005;
localparam int unsigned NewWindow = 6;
localparam int unsigned NewCommit = 3;

// a packet of patch p that the ingress judges on its round and flags alone
function automatic void queue_packet(int p, int unsigned round, bit start);
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  u_source.send_packet(p, round, start, 0, zero);
endfunction

// One flush of patch p, driven cycle by cycle. Cycle 0 is the access cycle of the flush write.
// Up to one further access has its access phase in cycle access_at, P_CTRL is read in alternate
// cycles from ctrl_first (0 for none), and packets of the patch follow back to back from the one
// whose first beat is offered in cycle first_beat (when packets is not zero).
int unsigned meet_ended;
int meet_tlasts[$];
bit meet_access_error;
logic [31:0] meet_access_data;

task automatic flush_run(int p, bit enable, int access_at, bit access_write, logic [15:0] access_addr,
                         logic [31:0] access_value, int unsigned ctrl_first, int first_beat,
                         int unsigned packets, int unsigned length = MeetRunCycles);
  logic [31:0] data;
  bit error;
  bit ctrl_now;
  bit ctrl_next;
  meet_ended = 0;
  meet_tlasts.delete();
  meet_access_error = 0;
  meet_access_data = 0;
  if (access_at != -1000 && access_at < 2)
    $fatal(1, "flush: an access in cycle %0d cannot follow the flush write", access_at);
  wait_apb_idle();
  for (int k = -6; k <= int'(length); k++) begin
    ctrl_now = ctrl_first != 0 && k >= int'(ctrl_first) && (k - int'(ctrl_first)) % 2 == 0;
    ctrl_next = ctrl_first != 0 && k + 1 >= int'(ctrl_first) && (k + 1 - int'(ctrl_first)) % 2 == 0;
    @(negedge clk_i);
    if (k == 0) begin
      direct_access(data, error);
      #1;
      if (error) $fatal(1, "flush: the write to P_CTRL of patch %0d got pslverr", p);
    end else if (k == access_at) begin
      direct_access(meet_access_data, meet_access_error);
      #1;
    end else if (ctrl_now) begin
      direct_access(data, error);
      #1;
      if (error) $fatal(1, "P_CTRL read of patch %0d got pslverr", p);
      if (!data[16] && meet_ended == 0) meet_ended = k;
      if (data[16] && meet_ended != 0)
        tb_error($sformatf("P_CTRL.flush of patch %0d set again %0d cycles after the write", p, k));
    end else begin
      if (k == -1) direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(enable, 8, 4, 1));
      else if (k + 1 == access_at) direct_setup(access_write, access_addr, access_value);
      else if (ctrl_next) direct_setup(0, patch_reg(p, P_CTRL), 32'h0);
      else direct_idle();
      #2;
    end

    // the beat of this cycle
    if (syn_tvalid && syn_tready && syn_tlast && int'(syn_tuser[3:0]) == p) meet_tlasts.push_back(k);
    if (k + 1 == first_beat) queue_beats(p, packets);
  end
  @(negedge clk_i);
  direct_idle();
  wait_cycles(20);
endtask

// packets that the ingress drops in every state of an enabled patch but RUNNING
int unsigned meet_round = 16'h3000;

function automatic void queue_beats(int p, int unsigned packets);
  for (int unsigned k = 0; k < packets; k++) begin
    queue_packet(p, meet_round, 0);
    meet_round = (meet_round + 1) & 16'hFFFF;
  end
endfunction

// the first cycle that reads the flush bit clear, from reads on even and on odd cycles
task automatic flush_end_cycle(int p, int first_beat, int unsigned packets, string what,
                               output int unsigned first);
  int unsigned even;
  int unsigned odd;
  flush_run(p, 1, -1000, 0, 0, 0, 2, first_beat, packets);
  even = meet_ended;
  flush_to(p, 1);
  flush_run(p, 1, -1000, 0, 0, 0, 3, first_beat, packets);
  odd = meet_ended;
  flush_to(p, 1);
  if (even == 0 || odd == 0) $fatal(1, "%s: the flush bit never read clear", what);
  if (even - odd != 1 && odd - even != 1)
    tb_error($sformatf("%s: the two runs of reads disagree on the end (%0d and %0d)", what, even, odd));
  first = even < odd ? even : odd;
  $display("%s: flush bit first read clear %0d cycles after the write (%0d, %0d)", what, first, even,
           odd);
endtask

// IRQ_STATUS.fault written with 1 in each cycle from three before to three after the cycle of a
// MISSING fault, which is the cycle before FAULTS first reads 1. The cycle is found from FAULTS
// read on even and on odd cycles in two runs. A clear in or before that cycle leaves the bit set
// and irq_o high from two cycles after the event on, and a later clear ends both.
localparam int unsigned FaultRunCycles = 40;

int fault_read_at;
bit fault_irq[FaultRunCycles + 1];

task automatic test_irq_clear_event();
  int p = 0;
  int unsigned round = 16'h2000;
  int even;
  int odd;
  int event_cycle;
  int coincident = 0;
  logic [31:0] status;

  bring_up(1);
  u_consumer.ready_percent = 100;
  reg_write(REG_IRQ_ENABLE, IrqFault);
  select_profile(p);
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));

  // the event's cycle
  fault_clear_run(p, round, -1000, 2);
  even = fault_read_at;
  round = (round + 16'h40) & 16'hFFFF;
  fault_clear_run(p, round, -1000, 3);
  odd = fault_read_at;
  round = (round + 16'h40) & 16'hFFFF;
  if (even < 0 || odd < 0) $fatal(1, "irq clear: FAULTS never read 1 after the fault");
  if (even - odd != 1 && odd - even != 1)
    tb_error($sformatf("irq clear: the two runs of reads disagree on the fault (%0d and %0d)", even, odd));
  event_cycle = (even < odd ? even : odd) - 1;
  $display("irq clear: FAULTS first reads 1 in cycle %0d (%0d, %0d), the faulting packet's last beat is in cycle 5",
           event_cycle + 1, even, odd);
  if (event_cycle + ClearOffsetLow < 2) $fatal(1, "irq clear: the event in cycle %0d is too early for the sweep", event_cycle);
  if (event_cycle + 1 != 7)
    tb_error($sformatf("irq clear: FAULTS first reads 1 in cycle %0d, not in cycle 7, the second after the faulting packet's last beat",
                       event_cycle + 1));

  for (int d = ClearOffsetLow; d <= ClearOffsetHigh; d++) begin
    int write_at;
    bit set_after;
    bit wanted;
    string trace;
    write_at = event_cycle + d;
    set_after = write_at <= event_cycle;
    fault_clear_run(p, round, write_at, 0);
    round = (round + 16'h40) & 16'hFFFF;
    trace = "";
    for (int k = 1; k <= int'(FaultRunCycles); k++) trace = {trace, fault_irq[k] ? "1" : "0"};
    for (int k = 1; k <= int'(FaultRunCycles); k++) begin
      wanted = k >= event_cycle + 2 && (set_after || k <= write_at + 1);
      if (fault_irq[k] != wanted) begin
        tb_error($sformatf("irq clear: clear in cycle %0d, event in cycle %0d: irq %0d in cycle %0d, expected %0d (irq by cycle %s)",
                           write_at, event_cycle, fault_irq[k], k, wanted, trace));
        break;
      end
    end
    reg_read(REG_IRQ_STATUS, status);
    $display("irq clear: clear in cycle %0d, event in cycle %0d, IRQ_STATUS %0h, irq by cycle %s", write_at,
             event_cycle, status[2:0], trace);
    if (status[0] != set_after)
      tb_error($sformatf("irq clear: clear in cycle %0d and fault in cycle %0d left IRQ_STATUS.fault %0d, expected %0d",
                         write_at, event_cycle, status[0], set_after));
    if (write_at == event_cycle) coincident++;
    finish_fault(p);
  end
  $display("irq clear: %0d of %0d clears in the cycle of the fault event", coincident,
           ClearOffsetHigh - ClearOffsetLow + 1);
  if (coincident == 0) tb_error("irq clear: no clear landed in the cycle of the fault event");
endtask

// One MISSING fault of an armed patch p. Cycle 1 offers the faulting packet's first beat, and its
// last beat is in cycle 5. IRQ_STATUS.fault is written with 1 in cycle write_at (-1000 for none),
// and FAULTS is read in alternate cycles from faults_first (0 for none).
task automatic fault_clear_run(int p, int unsigned round, int write_at, int faults_first);
  logic [31:0] data;
  bit error;
  bit read_now;
  bit read_next;
  fault_read_at = -1;
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS before the fault", 32'h7);
  queue_packet(p, round, 1);
  wait_cycles(40);
  wait_apb_idle();
  @(negedge clk_i);
  #2;
  queue_packet(p, (round + 2) & 16'hFFFF, 0);
  for (int k = 1; k <= int'(FaultRunCycles); k++) begin
    read_now = faults_first != 0 && k >= faults_first && (k - faults_first) % 2 == 0;
    read_next = faults_first != 0 && k + 1 >= faults_first && (k + 1 - faults_first) % 2 == 0;
    @(negedge clk_i);
    if (k == write_at) begin
      direct_access(data, error);
      if (error) $fatal(1, "apb: write of IRQ_STATUS got pslverr");
      #1;
    end else if (read_now) begin
      direct_access(data, error);
      if (error) $fatal(1, "apb: read of FAULTS got pslverr");
      if (data != 0 && fault_read_at < 0) fault_read_at = k;
      #1;
    end else begin
      if (k + 1 == write_at) direct_setup(1, REG_IRQ_STATUS, IrqFault);
      else if (read_next) direct_setup(0, patch_reg(p, P_FAULTS), 32'h0);
      else direct_idle();
      #2;
    end
    if (k == 5 && !(syn_tvalid && syn_tlast && int'(syn_tuser[3:0]) == p))
      $fatal(1, "irq clear: the faulting packet's last beat is not offered in cycle 5");
    fault_irq[k] = irq;
  end
  @(negedge clk_i);
  direct_idle();
  if (faults_first != 0) finish_fault(p);
endtask

task automatic finish_fault(int p);
  wait_fault_record(p);
  flush_to(p, 1);
  reg_write(REG_IRQ_STATUS, IrqFault);
  wait_cycles(2);
endtask

// Packets of an enabled patch back to back across the end of its flush, in five phases, with
// DROPS read in the last cycle of the flush and in the first after it. A packet's count reaches
// the register in the cycle after its last beat, so a read sees it from the second cycle. The
// count of a packet that ends in the cycle before the flush's last lands in that last cycle and
// is lost with the clear, one that spans the end is counted nowhere, and one whose first beat
// comes after the end is dropped and counted.
task automatic test_flush_end_counters();
  int p = MeetPatch;
  int unsigned first;
  int unsigned met = 0;
  int unsigned read_met = 0;
  int first_beat;
  logic [31:0] drops_before;
  logic [31:0] drops_after;
  int unsigned expected;

  bring_up(1);
  u_consumer.ready_percent = 100;
  select_profile(p);
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));

  for (int phase = 0; phase < int'(PacketPhases); phase++) begin
    string what;
    what = $sformatf("flush end counters, phase %0d", phase);
    first_beat = phase - 5;
    flush_end_cycle(p, first_beat, MeetPackets, what, first);
    for (int at = int'(first) - 1; at <= int'(first); at++) begin
      int unsigned counted_before;
      int unsigned counted_after;
      bit event_met;
      counted_before = 0;
      counted_after = 0;
      event_met = 0;
      reg_read(patch_reg(p, P_DROPS), drops_before);
      flush_run(p, 1, at, 0, patch_reg(p, P_DROPS), 0, 0, first_beat, MeetPackets);
      foreach (meet_tlasts[k]) begin
        if (meet_tlasts[k] + 2 <= int'(first) - 1) counted_before++;
        if (meet_tlasts[k] - 4 >= int'(first)) counted_after++;
        if (meet_tlasts[k] + 1 == int'(first) - 1) event_met = 1;
      end
      if (meet_tlasts.size() != MeetPackets)
        $fatal(1, "%s: %0d packets ended in the run, expected %0d", what, meet_tlasts.size(), MeetPackets);
      if (meet_access_error) tb_error($sformatf("%s: DROPS read in cycle %0d got pslverr", what, at));
      expected = at == int'(first) ? 0 : drops_before + counted_before;
      if (meet_access_data != expected)
        tb_error($sformatf("%s: DROPS read %0d in cycle %0d of the flush ending in cycle %0d, expected %0d",
                           what, meet_access_data, at, first - 1, expected));
      reg_read(patch_reg(p, P_DROPS), drops_after);
      if (drops_after != counted_after)
        tb_error($sformatf("%s: DROPS %0d after the flush, expected %0d packets judged after it", what,
                           drops_after, counted_after));
      if (event_met) begin
        met++;
        if (at == int'(first) - 1) read_met++;
      end
      $display("%s: read in cycle %0d gave %0d, %0d counted after, last beats%s", what, at,
               meet_access_data, drops_after, tlast_text());
      flush_to(p, 1);
    end
  end
  $display("flush end counters: %0d runs with a drop landing in the flush's last cycle, %0d with the read in it too",
           met, read_met);
  if (met == 0 || read_met == 0) tb_error("flush end counters: no drop landed in the last cycle of a flush");
  check_patch(p);
endtask

function automatic string tlast_text();
  string text = "";
  foreach (meet_tlasts[k]) text = {text, $sformatf(" %0d", meet_tlasts[k])};
  return text;
endfunction

// Writes to a patch whose flush waits for its record held at the frame port, then a P_CTRL write
// that changes W and C in the last cycle of an idle patch's flush and in the first cycle after it.
task automatic test_flush_writes();
  int p = 2;
  int q = MeetPatch;
  int unsigned waited = 0;
  int unsigned first;
  logic [63:0] held;
  logic [31:0] data;
  logic [31:0] selection;
  logic [31:0] changed = p_ctrl_value(1, NewWindow, NewCommit, 0);
  int phases;

  bring_up(1);
  phases = int'(image_word(0, SLOT_PHASE, TABLE_SLOT_HEADER, 0) & 64'hF);
  selection = p_profile_value(0, phases - 1, 16'h4321);
  load_scenario("flush_states");
  foreach (setting[k]) u_source.allowed[k] = 0;
  u_consumer.ready_percent = 100;
  enable_patches();
  set_period(p, 600);

  // patches 0 and 1 stay armed without rounds
  for (int k = 0; k < 2; k++) begin
    u_source.drop_experiment(k, 1);
    u_sb.drop_experiment(k, 1);
  end

  // a flush held by the patch's record at the frame port
  u_source.begin_stream(p, 50);
  wait_sent(p, 13);
  u_source.stop_stream(p);
  u_consumer.ready_percent = 0;
  while (!(frm_tvalid && frm_tdata[3:0] == 4'(p) && !frm_tdata[29])) begin
    @(negedge clk_i);
    waited++;
    if (waited > 4000) $fatal(1, "flush writes: no record of patch %0d reached the frame port", p);
  end
  held = frm_tdata;
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 1));
  check_flush_running(p);

  reg_write_error(patch_reg(p, P_CTRL), p_ctrl_value(1, NewWindow, NewCommit, 0), 1, "W and C while flushing");
  reg_write_error(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, NewCommit, 0), 1, "C while flushing");
  reg_write_error(patch_reg(p, P_CTRL), p_ctrl_value(0, 8, 4, 0), 0, "enable cleared while flushing");
  reg_write_error(patch_reg(p, P_PROFILE), selection, 0, "P_PROFILE while flushing");
  reg_write_error(patch_reg(p, P_PERIOD), NewPeriod, 0, "P_PERIOD while flushing");
  reg_write_error(patch_reg(p, P_WEIGHT), NewWeight, 0, "P_WEIGHT while flushing");
  reg_check(patch_reg(p, P_CTRL), p_ctrl_value(0, 8, 4, 1), "P_CTRL while flushing");
  reg_check(patch_reg(p, P_PROFILE), selection, "P_PROFILE while flushing");
  reg_check(patch_reg(p, P_PERIOD), NewPeriod, "P_PERIOD while flushing", 32'hFFFF);
  reg_check(patch_reg(p, P_WEIGHT), NewWeight, "P_WEIGHT while flushing", 32'h3F);
  check_flush_running(p);
  if (!frm_tvalid || frm_tdata != held) $fatal(1, "flush writes: the held record left before the writes ended");
  $display("[%0d] flush writes: every write made while patch %0d's flush waited for its held record", cycle, p);

  // the flush ends once the record is taken, in the state the last enable asks for
  u_consumer.ready_percent = 100;
  waited = 0;
  do begin
    reg_read(patch_reg(p, P_CTRL), data);
    if (++waited > 2000) $fatal(1, "flush writes: the flush of patch %0d did not end", p);
  end while (data[16]);
  if (data != p_ctrl_value(0, 8, 4, 0))
    tb_error($sformatf("flush writes: P_CTRL %08h after the flush, expected %08h", data, p_ctrl_value(0, 8, 4, 0)));
  reg_check(patch_reg(p, P_STATUS), ST_DISABLED, "P_STATUS after a flush ended with enable clear", 32'h7);
  reg_check(patch_reg(p, P_PROFILE), selection, "P_PROFILE after the flush");
  reg_check(patch_reg(p, P_ACTIVE), 32'h100, "P_ACTIVE pending after the flush", 32'h100);
  reg_check(patch_reg(p, P_PERIOD), NewPeriod, "P_PERIOD after the flush", 32'hFFFF);
  reg_check(patch_reg(p, P_WEIGHT), NewWeight, "P_WEIGHT after the flush", 32'h3F);
  forget_first_experiment(p);
  check_patch(p);

  // the patch decodes its next experiment with the scenario's settings
  select_profile(p);
  reg_write(patch_reg(p, P_WEIGHT), 0);
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  set_period(p, 600);
  u_source.allowed[p] = 1;
  u_source.begin_stream(p, 100);
  wait_streams(40000);
  check_patch(p);

  // W and C changed in the last cycle of an idle patch's flush and in the first cycle after it
  select_profile(q);
  reg_write(patch_reg(q, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  flush_end_cycle(q, -100, 0, "flush writes, idle patch", first);
  flush_run(q, 1, int'(first) - 1, 1, patch_reg(q, P_CTRL), changed, 0, -100, 0);
  if (!meet_access_error)
    tb_error($sformatf("flush writes: W and C written in cycle %0d, the flush's last, got no pslverr", first - 1));
  reg_check(patch_reg(q, P_CTRL), p_ctrl_value(1, 8, 4, 0), "P_CTRL after a write in the flush's last cycle");
  flush_run(q, 1, int'(first), 1, patch_reg(q, P_CTRL), changed, 0, -100, 0);
  if (meet_access_error)
    tb_error($sformatf("flush writes: W and C written in cycle %0d, the first after the flush, got pslverr", first));
  reg_check(patch_reg(q, P_CTRL), changed, "P_CTRL after a write in the first cycle after the flush");
  reg_check(patch_reg(q, P_STATUS), ST_ARMED, "P_STATUS after the write", 32'h7);

  // a flush written in the first cycle after a flush starts a new one
  flush_run(q, 1, int'(first), 1, patch_reg(q, P_CTRL), p_ctrl_value(1, 8, 4, 1), first + 2, -100, 0);
  $display("flush writes: flush written in cycle %0d, flush bit read clear again in cycle %0d", first, meet_ended);
  if (meet_access_error) tb_error($sformatf("flush writes: a flush written in cycle %0d got pslverr", first));
  if (meet_ended <= first + 2)
    tb_error($sformatf("flush writes: a flush written in cycle %0d, the first after a flush, did not run", first));
  reg_check(patch_reg(q, P_STATUS), ST_ARMED, "P_STATUS after the second flush", 32'h7);
endtask

// Patch 0 swaps from slot 0 to slot 1 in mid-run with no other patch selecting slot 0. Once the
// swap has taken effect, rounds formed from slot 0 are still stored, so a rewrite of slot 0 and
// its activation are refused. Once every round is committed, both succeed.
task automatic test_slot_in_use_rounds();
  int p = 0;
  logic [31:0] active;
  logic [31:0] address = prof_addr(0, 0, 4, 0);
  int unsigned swap_index;
  int unsigned committed;
  int unsigned stored_old;
  int unsigned stored_after;
  longint start;

  bring_up(2);
  load_scenario("profile_swap_isolation_b");
  for (int k = 1; k < MAX_PATCHES; k++) begin
    setting[k].used = 0;
    forget_first_experiment(k);
  end
  if (swaps.size() != 1 || swaps[0].patch != 0 || swaps[0].slot != 1)
    $fatal(1, "slot in use: the scenario does not swap patch 0 to slot 1");
  swap_index = swaps[0].index;
  u_consumer.ready_percent = 100;
  enable_patches();
  schedule_swaps();
  set_period(p, 600);
  u_source.begin_stream(p, 50);

  // the swap has taken effect when slot 1 is active and nothing is pending
  start = cycle;
  forever begin
    reg_read(patch_reg(p, P_ACTIVE), active);
    if (active[1:0] == 2'd1 && !active[8]) break;
    if (cycle - start > 40000) $fatal(1, "slot in use: patch 0 never swapped to slot 1");
    wait_cycles(20);
  end
  committed = committed_rounds(p);
  stored_old = swap_index - committed;
  $display("[%0d] slot in use: swap to slot 1 seen after %0d rounds sent, %0d committed, %0d rounds of slot 0 stored",
           cycle, u_source.sent[p], committed, stored_old);

  write_word(0, address, image_word(0, 0, 4, 0), AXI_RESP_SLVERR);
  u_axi.wait_idle();
  activate_slot(0, AXI_RESP_SLVERR);
  u_axi.wait_idle();
  stored_after = swap_index - committed_rounds(p);
  $display("[%0d] slot in use: rewrite and activation refused, %0d rounds of slot 0 stored after them", cycle,
           stored_after);
  if (stored_old == 0 || stored_after == 0)
    tb_error("slot in use: slot 0 had no stored round left when it was written");
  check_slot_state(0, SLOT_ACTIVE);
  check_slot_state(1, SLOT_ACTIVE);

  wait_streams(60000);
  check_patch(p);
  report_latency(0);
  report_syndrome_check(0);

  // nothing of slot 0 is left once the experiment has ended
  write_word(0, address, image_word(0, 0, 4, 0), AXI_RESP_OKAY);
  u_axi.wait_idle();
  check_slot_state(0, SLOT_LOADING);
  activate_slot(0, AXI_RESP_OKAY);
  u_axi.wait_idle();
  check_slot_state(0, SLOT_ACTIVE);
endtask

function automatic int unsigned committed_rounds(int p);
  int unsigned total = 0;
  foreach (u_sb.observed[p][k]) if (!u_sb.observed[p][k].data[29]) total += u_sb.observed[p][k].data[23:20];
  return total;
endfunction

// A MISSING fault record offered on the held frame port when its patch is flushed: the flush
// ends without it and the record stays offered. A second fault of the patch then gives its own
// record behind the held one, and after another flush the patch starts a new experiment.
task automatic test_fault_offered_flush();
  int p = 0;
  int unsigned round = 16'h2400;
  int unsigned waited = 0;
  logic [63:0] held;
  logic [31:0] data;
  bit still_offered;
  int unsigned records;

  bring_up(1);
  u_consumer.ready_percent = 0;
  select_profile(p);
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  queue_packet(p, round, 1);
  wait_cycles(40);
  queue_packet(p, round + 2, 0);
  while (!(frm_tvalid && frm_tdata[3:0] == 4'(p) && frm_tdata[29])) begin
    @(negedge clk_i);
    if (++waited > 2000) $fatal(1, "fault offered: no fault record of patch %0d was offered", p);
  end
  held = frm_tdata;
  wait_cycles(20);
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 1));
  waited = 0;
  do begin
    reg_read(patch_reg(p, P_CTRL), data);
    if (++waited > 2000) $fatal(1, "fault offered: the flush of patch %0d waited for its fault record", p);
  end while (data[16]);
  still_offered = frm_tvalid && frm_tdata == held;
  records = u_sb.observed[p].size();
  $display("[%0d] fault offered: flush ended with the fault record %s, %0d records taken", cycle,
           still_offered ? "still offered" : "gone", records);
  if (!still_offered || records != 0)
    tb_error("fault offered: the fault record was not still offered when the flush ended");
  reg_check(patch_reg(p, P_STATUS), ST_ARMED, "P_STATUS after the flush", 32'h7);
  check_patch(p);

  // a new fault of the patch while the old record is still offered
  queue_packet(p, 16'h2600, 1);
  wait_cycles(40);
  queue_packet(p, 16'h2602, 0);
  wait_cycles(60);
  if (u_sb.state[p] != ST_FAULTED) $fatal(1, "fault offered: the scoreboard did not fault patch %0d again", p);
  check_patch(p);
  if (!frm_tvalid || frm_tdata != held) tb_error("fault offered: the record was withdrawn after the flush");
  u_consumer.ready_percent = 100;
  wait_cycles(40);
  if (u_sb.observed[p].size() != 2 || u_sb.observed[p][0].data != held || !u_sb.observed[p][1].data[29])
    tb_error($sformatf("fault offered: %0d records of patch %0d, expected the held fault record and then the new one",
                       u_sb.observed[p].size(), p));
  else
    $display("[%0d] fault offered: held record taken after the flush, then the new fault's record (%s)", cycle,
             record_text(u_sb.observed[p][1].data));

  // the patch starts again after a second flush, and no further record comes
  flush_to(p, 1);
  check_patch(p);
  queue_packet(p, 16'h2800, 1);
  wait_cycles(40);
  check_patch(p);
  reg_check(patch_reg(p, P_ROUNDS), 1, "ROUNDS after the new start");
  wait_cycles(200);
  if (u_sb.observed[p].size() != 2)
    tb_error($sformatf("fault offered: %0d records of patch %0d after the new start", u_sb.observed[p].size(), p));
  $display("fault offered: %0d fault records checked", u_sb.fault_records);
endtask

`TB_TOP_TEST(irq_clear_event)
`TB_TOP_TEST(flush_end_counters)
`TB_TOP_TEST(flush_writes)
`TB_TOP_TEST(slot_in_use_rounds)
`TB_TOP_TEST(fault_offered_flush)
