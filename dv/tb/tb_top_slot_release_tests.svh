localparam int unsigned ReleasePatch = 0;
localparam int unsigned ProbeSpacing = 60;
localparam int unsigned ProbeClearance = 40;
localparam int unsigned HeldStretch = 300;
localparam int unsigned ReleaseWait = 20000;
localparam int unsigned FlushRunLimit = 2000;
localparam int unsigned FlushDelay = 100;
localparam int AnyResponse = -1;
localparam longint NotSeen = -1;

// cycles of one run: the stream's start, the swap seen, and the record's job, header, offer, take and hold
longint release_base;
longint release_seen;
longint release_job_sent;
longint release_header;
longint release_offer;
longint release_taken;
longint release_hold_from;
bit release_watch = 0;

// the record that commits the last round of slot 0, and the observables phase of that round
int unsigned release_first;
int unsigned release_index;
int unsigned release_phase;
int unsigned release_boundary;

// probes of one run: acceptance cycle, response and slot 0's state read after it
longint probe_at[$];
logic [1:0] probe_resp[$];
logic [1:0] probe_state[$];

typedef struct {
  int unsigned first_round;
  int unsigned rounds;
} release_record_t;

release_record_t release_records[$];

// The job packet, result header and record of the window that starts at release_first, and a
// hold of the frame port from the cycle in which the record before it has been taken to
// HeldStretch cycles after the first offer. The job and result taps are inner nets of the RTL.
task automatic start_release_watch(int p, bit hold);
`ifdef FBP_TB_NETLIST
  $fatal(1, "the release watch needs the RTL's job and result nets, not the netlist");
`endif
  require_result_tap();
  release_job_sent = NotSeen;
  release_header = NotSeen;
  release_offer = NotSeen;
  release_taken = NotSeen;
  release_hold_from = NotSeen;
  release_watch = 1;
  fork
    begin
      bit in_packet[MAX_ENGINES] = '{default: 0};
      bit ours[MAX_ENGINES] = '{default: 0};
      bit holding = 0;
      while (release_watch) begin
        @(negedge clk_i);
        #2;
        if (!rst_ni) continue;

        // job packet
        for (int e = 0; e < int'(CFG.engines); e++) begin
          if (!(u_dut.u_coverage.job_valid[e] && u_dut.u_coverage.job_ready[e])) continue;
          if (!in_packet[e]) begin
            fbp_job_header_t header = fbp_job_header_t'(u_dut.u_coverage.job_flit[e].data);
            ours[e] = int'(header.patch) == p && int'(header.window_start) == int'(release_first);
          end
          in_packet[e] = !u_dut.u_coverage.job_flit[e].last;
          if (ours[e] && !in_packet[e] && release_job_sent == NotSeen) release_job_sent = cycle;
        end

        // result header at the commit unit
        if (header_next && int'(header_next_patch) == p && header_next_start == release_first &&
            release_header == NotSeen)
          release_header = cycle;

        // record
        if (frm_tvalid && int'(frm_tdata[3:0]) == p && !frm_tdata[29] && frm_tdata[19:4] == 16'(release_first)) begin
          if (release_offer == NotSeen) release_offer = cycle;
          if (frm_tready && release_taken == NotSeen) release_taken = cycle;
        end

        // hold, applied by the consumer from the next cycle
        if (hold && !holding && release_offer == NotSeen && release_hold_from == NotSeen &&
            u_sb.observed[p].size() >= release_index) begin
          holding = 1;
          release_hold_from = cycle + 1;
          u_consumer.ready_percent = 0;
        end
        if (holding && release_offer != NotSeen && cycle + 1 >= release_offer + HeldStretch) begin
          holding = 0;
          u_consumer.ready_percent = 100;
        end
      end
    end
  join_none
endtask

// Patch 0 alone runs the swap scenario from reset with the seed's stimulus, up to the cycle in
// which P_ACTIVE shows slot 1 active and nothing pending. No other patch selects slot 0.
task automatic release_start(int unsigned run_seed, bit hold);
  int p = ReleasePatch;
  logic [31:0] active;
  int unsigned phases;
  int unsigned start_round;
  int unsigned last_old;
  bit found = 0;
  longint start;

  @(negedge clk_i);
  #3;
  rng_seed(run_seed);
  bring_up(2);
  u_axi.aw_gap_max = 0;
  u_axi.w_gap_percent = 0;
  u_axi.b_ready_percent = 100;
  foreach (result_headers[k]) result_headers[k] = 0;
  load_scenario("profile_swap_isolation_b");
  for (int k = 1; k < MAX_PATCHES; k++) begin
    setting[k].used = 0;
    forget_first_experiment(k);
  end
  if (swaps.size() != 1 || swaps[0].patch != p || swaps[0].slot != 1)
    $fatal(1, "slot release: the scenario does not swap patch %0d to slot 1", p);
  release_records.delete();
  foreach (u_sb.expected[p][k])
    if (u_sb.expected[p][k].experiment == swaps[0].experiment)
      release_records.push_back('{first_round: u_sb.expected[p][k].first_round, rounds: u_sb.expected[p][k].rounds});
  u_consumer.ready_percent = 100;
  enable_patches();
  schedule_swaps();
  set_period(p, 600);
  if (u_axi.now != cycle) $fatal(1, "slot release: the AXI master counts cycle %0d in cycle %0d", u_axi.now, cycle);
  release_base = cycle;
  u_source.begin_stream(p, 50);

  // the swap has taken effect
  start = cycle;
  forever begin
    reg_read(patch_reg(p, P_ACTIVE), active);
    if (active[1:0] == 2'd1 && !active[8]) break;
    if (cycle - start > 40000) $fatal(1, "slot release: patch %0d never swapped to slot 1", p);
    wait_cycles(20);
  end
  release_seen = cycle;
  release_boundary = active[31:16];

  // the record whose committed rounds hold the round before the boundary
  last_old = (release_boundary - 1) & 16'hFFFF;
  start_round = release_records[0].first_round;
  foreach (release_records[k]) begin
    if (((last_old - release_records[k].first_round) & 16'hFFFF) < release_records[k].rounds) begin
      release_first = release_records[k].first_round;
      release_index = k;
      found = 1;
    end
  end
  if (!found) $fatal(1, "slot release: no record of the scenario commits round %04h", last_old);
  phases = int'(image_word(0, SLOT_PHASE, TABLE_SLOT_HEADER, 0) & 64'hF);
  release_phase = (setting[p].phase + ((last_old - start_round) & 16'hFFFF)) % phases;
  start_release_watch(p, hold);
  $display("[%0d] slot release: swap to slot 1 at round %04h seen %0d cycles after the stream began, record %0d (first round %04h) commits round %04h",
           cycle, release_boundary, release_seen - release_base, release_index, release_first, last_old);
endtask

// Every observables word of slot 0 at the phase of its last round, inverted, in one burst whose
// address is offered from cycle due. Its response and slot 0's state after it are logged.
task automatic release_probe(longint due, bit exact);
  logic [63:0] data[$];
  logic [31:0] status;
  int unsigned index = u_axi.issued;
  int unsigned waited = 0;
  for (int unsigned k = 0; k < MASK_WORDS; k++) data.push_back(~image_word(0, release_phase, TABLE_OBSERVABLES, k));
  if (exact && cycle >= due) $fatal(1, "slot release: a probe for cycle %0d was queued in cycle %0d", due, cycle);
  u_axi.burst_at(prof_addr(0, release_phase, TABLE_OBSERVABLES, 0), data, AnyResponse, "release probe", due);
  while (u_axi.answered <= index) begin
    @(negedge clk_i);
    if (++waited > 2000) $fatal(1, "slot release: no response to the probe for cycle %0d", due);
  end
  if (exact && u_axi.aw_taken[index] != due)
    $fatal(1, "slot release: the probe's address was accepted in cycle %0d, not in cycle %0d", u_axi.aw_taken[index], due);
  reg_read(REG_STORE_STATUS, status);
  probe_at.push_back(u_axi.aw_taken[index]);
  probe_resp.push_back(u_axi.b_log[index]);
  probe_state.push_back(status[1:0]);
endtask

// Every probe accepted before the first offer is refused and leaves slot 0 ACTIVE, and every
// probe from that cycle on is taken and leaves it LOADING.
task automatic judge_probes(longint free_from, string what);
  bit written = 0;
  int unsigned refused = 0;
  longint last_refused = NotSeen;
  longint first_taken = NotSeen;
  foreach (probe_at[k]) begin
    logic [1:0] wanted;
    wanted = probe_at[k] >= free_from ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    if (wanted == AXI_RESP_OKAY) written = 1;
    if (probe_resp[k] != wanted)
      tb_error($sformatf("%s: probe accepted in cycle %0d (%0d from the edge) got bresp %0d, expected %0d", what,
                         probe_at[k], probe_at[k] - free_from, probe_resp[k], wanted));
    if (probe_state[k] != (written ? SLOT_LOADING : SLOT_ACTIVE))
      tb_error($sformatf("%s: slot 0 in state %0d after the probe accepted in cycle %0d (%0d from the edge)", what,
                         probe_state[k], probe_at[k], probe_at[k] - free_from));
    if (probe_resp[k] == AXI_RESP_SLVERR) begin
      refused++;
      last_refused = probe_at[k];
    end else if (first_taken == NotSeen) begin
      first_taken = probe_at[k];
    end
  end
  $display("%s: %0d probes, %0d refused, the last refused %s and the first taken %s", what, probe_at.size(), refused,
           edge_text(last_refused, free_from), edge_text(first_taken, free_from));
  if (refused == 0) tb_error($sformatf("%s: no probe was refused", what));
endtask

function automatic string edge_text(longint at, longint free_from);
  if (at == NotSeen) return "none";
  return $sformatf("%0d cycles from the edge", at - free_from);
endfunction

task automatic clear_probes();
  probe_at.delete();
  probe_resp.delete();
  probe_state.delete();
endtask

// Probes every ProbeSpacing cycles from the swap. A run with no target (NotSeen) goes on until a
// probe is accepted at or after the first offer. Otherwise the probes stop ProbeClearance cycles
// ahead of the target, a probe is accepted exactly in it, and one more follows after the offer.
task automatic release_probes(longint target);
  longint due = release_seen + ProbeSpacing;
  clear_probes();
  forever begin
    if (target == NotSeen) begin
      if (probe_at.size() != 0 && release_offer != NotSeen && probe_at[$] >= release_offer) break;
      if (cycle - release_seen > longint'(ReleaseWait))
        $fatal(1, "slot release: no record commits round %04h within %0d cycles", (release_boundary - 1) & 16'hFFFF,
               ReleaseWait);
    end else if (due + ProbeClearance > target) begin
      break;
    end
    if (cycle + 2 > due) due = cycle + 2;
    release_probe(due, 0);
    due += ProbeSpacing;
  end
  if (target == NotSeen) return;
  release_probe(target, 1);
  if (release_offer == NotSeen || target < release_offer) begin
    while (release_offer == NotSeen || cycle < release_offer) @(negedge clk_i);
    release_probe(cycle + 2, 0);
  end
endtask

// the rest of the experiment against the model
task automatic release_finish(string what);
  int p = ReleasePatch;
  wait_streams(60000);
  release_watch = 0;
  u_consumer.ready_percent = 100;
  check_patch(p);
  report_latency(0);
  report_syndrome_check(0);
  $display("%s: job packet of the record sent %0d cycles, result header %0d cycles and record taken %0d cycles from the first offer",
           what, release_job_sent - release_offer, release_header - release_offer, release_taken - release_offer);
endtask

// The record that commits the last round of slot 0 is first offered in cycle F. A first run from
// the seed finds F with probes every ProbeSpacing cycles, and two more runs from the same seed
// and reset place a probe's address acceptance in cycle F - 1 and in cycle F. The frame port is
// free, or held from before the offer until HeldStretch cycles after it.
task automatic slot_release_edge(bit hold);
  string what = hold ? "slot release (held port)" : "slot release (free port)";
  int unsigned run_seed = 1;
  longint offset;
  longint header_offset;
  longint refused_after_job = 0;
  void'($value$plusargs("seed=%d", run_seed));

  release_start(run_seed, hold);
  release_probes(NotSeen);
  offset = release_offer - release_base;
  header_offset = release_header - release_base;
  $display("[%0d] %s: record first offered %0d cycles after the stream began", cycle, what, offset);
  judge_probes(release_offer, {what, ", search"});
  foreach (probe_at[k])
    if (probe_resp[k] == AXI_RESP_SLVERR && probe_at[k] > release_job_sent && probe_at[k] < release_header)
      refused_after_job++;
  $display("%s: %0d probes refused after the job packet left and before its result header", what, refused_after_job);
  if (refused_after_job == 0)
    tb_error($sformatf("%s: no probe landed between the job packet and the result header", what));
  release_finish({what, ", search"});

  for (int shift = -1; shift <= 0; shift++) begin
    string run;
    if (shift == 0) run = {what, ", probe in cycle F"};
    else run = {what, ", probe in cycle F - 1"};
    release_start(run_seed, hold);
    release_probes(release_base + offset + shift);
    if (release_offer != release_base + offset || release_header != release_base + header_offset)
      $fatal(1, "%s: record offered %0d and header %0d cycles after the stream began, %0d and %0d in the first run",
             run, release_offer - release_base, release_header - release_base, offset, header_offset);
    judge_probes(release_offer, run);
    if (shift == -1 && release_offer - 1 <= release_header)
      tb_error($sformatf("%s: the probe in cycle F - 1 came before the result header", run));
    release_finish(run);
    if (hold && (release_hold_from == NotSeen || release_hold_from >= release_offer || release_taken <= probe_at[$]))
      tb_error($sformatf("%s: the port was not held across the offer and the probes (hold from %0d, offer %0d, taken %0d)",
                         run, release_hold_from, release_offer, release_taken));
    if (!hold && release_taken != release_offer)
      tb_error($sformatf("%s: the record was taken %0d cycles after its first offer", run, release_taken - release_offer));
  end
endtask

task automatic test_slot_release_offered();
  slot_release_edge(0);
endtask

task automatic test_slot_release_held();
  slot_release_edge(1);
endtask

// One flush of patch 0, driven cycle by cycle with cycle 0 the access cycle of the flush write.
// A probe's address is accepted in cycle probe (none when negative), and P_CTRL is read in
// alternate cycles from reads_from, or once in cycle read_at.
int flush_probe_read;
longint flush_written;

task automatic release_flush(int probe, int unsigned reads_from, int read_at, output int ended);
  int p = ReleasePatch;
  logic [31:0] data;
  bit error;
  int probe_index = -1;
  int last;
  ended = -1;
  flush_probe_read = -1;
  wait_apb_idle();
  u_axi.wait_idle();
  last = probe > read_at ? probe : read_at;
  for (int k = -1; k <= int'(FlushRunLimit); k++) begin
    bit read_now = k >= 2 && (k == read_at || (reads_from != 0 && k >= int'(reads_from) && (k - int'(reads_from)) % 2 == 0));
    bit read_next = k + 1 >= 2 &&
        (k + 1 == read_at || (reads_from != 0 && k + 1 >= int'(reads_from) && (k + 1 - int'(reads_from)) % 2 == 0));
    if (k > last + 4 && (reads_from == 0 || ended >= 0)) break;
    @(negedge clk_i);
    if (k == -1) begin
      direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(1, u_sb.window[p], u_sb.commit[p], 1));
      if (probe >= 0) begin
        logic [63:0] words[$];
        for (int unsigned w = 0; w < MASK_WORDS; w++) words.push_back(~image_word(0, release_phase, TABLE_OBSERVABLES, w));
        probe_index = int'(u_axi.issued);
        u_axi.burst_at(prof_addr(0, release_phase, TABLE_OBSERVABLES, 0), words, AnyResponse, "flush probe",
                       cycle + 1 + probe);
      end
      #2;
    end else if (k == 0) begin
      direct_access(data, error);
      flush_written = cycle;
      if (error) $fatal(1, "slot release: the flush write of patch %0d got pslverr", p);
      #1;
    end else if (read_now) begin
      direct_access(data, error);
      if (error) $fatal(1, "slot release: P_CTRL read of patch %0d got pslverr", p);
      if (k == read_at) flush_probe_read = data[16];
      if (!data[16] && ended < 0) ended = k;
      if (data[16] && ended >= 0) tb_error($sformatf("P_CTRL.flush of patch %0d set again in cycle %0d", p, k));
      #1;
    end else begin
      if (read_next) direct_setup(0, patch_reg(p, P_CTRL), 32'h0);
      else direct_idle();
      #2;
    end
  end
  @(negedge clk_i);
  direct_idle();
  if (reads_from != 0 && ended < 0) $fatal(1, "slot release: the flush of patch %0d did not end", p);
  if (probe_index >= 0) begin
    logic [31:0] status;
    u_axi.wait_idle();
    reg_read(REG_STORE_STATUS, status);
    probe_at.push_back(u_axi.aw_taken[probe_index]);
    probe_resp.push_back(u_axi.b_log[probe_index]);
    probe_state.push_back(status[1:0]);
    if (u_axi.aw_taken[probe_index] != flush_written + probe)
      $fatal(1, "slot release: the flush probe's address was accepted in cycle %0d of the flush, not in cycle %0d",
             u_axi.aw_taken[probe_index] - flush_written, probe);
  end
endtask

// Patch 0 up to the flush: slot 0 refuses a probe, then the flush is written with no job of the
// patch in flight, or once the job of the window that starts at release_first is on an engine.
task automatic release_flush_start(int unsigned run_seed, bit busy);
  int p = ReleasePatch;
  longint start;
  release_start(run_seed, 0);
  clear_probes();
  start = cycle;
  if (busy) begin
    while (release_job_sent == NotSeen) begin
      @(negedge clk_i);
      if (cycle - start > longint'(ReleaseWait)) $fatal(1, "slot release: the job of round %04h was not sent", release_first);
    end
  end else begin
    while (u_sb.observed[p].size() < release_index) begin
      @(negedge clk_i);
      if (cycle - start > longint'(ReleaseWait)) $fatal(1, "slot release: record %0d of patch %0d never came", release_index - 1, p);
    end
  end
  release_probe(cycle + FlushDelay, 0);
  u_source.stop_stream(p);
  while (!u_source.idle()) @(negedge clk_i);
  wait_cycles(10);
  if (busy ? release_header != NotSeen : release_job_sent != NotSeen)
    $fatal(1, "slot release: the job of round %04h is not where the %s flush needs it", release_first, busy ? "busy" : "idle");
endtask

// the flushed experiment leaves nothing behind, and a job still on an engine is counted stale
task automatic release_flush_finish(bit busy);
  int p = ReleasePatch;
  logic [31:0] data;
  do reg_read(patch_reg(p, P_CTRL), data); while (data[16]);
  forget_first_experiment(p);
  check_patch(p);
  if (busy) begin
    wait_result_headers(p, release_index + 1, ReleaseWait);
    reg_check(REG_STALE, 1, "STALE after the flushed job's result");
  end else begin
    wait_cycles(2000);
    reg_check(REG_STALE, 0, "STALE after the flush");
  end
  if (u_sb.observed[p].size() != release_index)
    tb_error($sformatf("slot release: %0d records of patch %0d, expected the %0d before the flush", u_sb.observed[p].size(),
                       p, release_index));
  release_watch = 0;
endtask

// The end of the flush is the first cycle in which P_CTRL.flush reads 0, found from reads on
// even and on odd cycles in two runs from the same seed. Two more runs accept a probe's address
// in the flush's last cycle and in the first cycle after it, with P_CTRL read in that cycle.
task automatic slot_release_flush_case(bit busy);
  string what = busy ? "slot release (flush, job on an engine)" : "slot release (flush, no job)";
  int unsigned run_seed = 1;
  int even;
  int odd;
  int first;
  int unused;
  void'($value$plusargs("seed=%d", run_seed));

  release_flush_start(run_seed, busy);
  release_flush(-1, 2, -1, even);
  release_flush_finish(busy);
  release_flush_start(run_seed, busy);
  release_flush(-1, 3, -1, odd);
  release_flush_finish(busy);
  if (even - odd != 1 && odd - even != 1)
    tb_error($sformatf("%s: the two runs of reads disagree on the end (%0d and %0d)", what, even, odd));
  first = even < odd ? even : odd;
  $display("%s: flush bit first read clear %0d cycles after the write (%0d, %0d)", what, first, even, odd);
  if (first < 3) $fatal(1, "%s: the flush ends %0d cycles after its write, too early for a read in its last cycle", what, first);

  for (int at = first - 1; at <= first; at++) begin
    string run = $sformatf("%s, probe in cycle %0d", what, at);
    release_flush_start(run_seed, busy);
    release_flush(at, 0, at, unused);
    if (flush_probe_read != (at < first))
      tb_error($sformatf("%s: P_CTRL.flush read %0d in cycle %0d, the flush was found to end in cycle %0d", run,
                         flush_probe_read, at, first));
    judge_probes(flush_written + first, run);
    release_flush_finish(busy);
  end
endtask

task automatic test_slot_release_flush();
  slot_release_flush_case(0);
  slot_release_flush_case(1);
endtask

`TB_TOP_TEST(slot_release_offered)
`TB_TOP_TEST(slot_release_held)
`TB_TOP_TEST(slot_release_flush)
