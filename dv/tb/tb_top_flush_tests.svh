localparam int unsigned FlushHold = 2000;
localparam int unsigned FlushPollCycles = 20000;
localparam int unsigned FlushedPatch = 0;
localparam int unsigned FlushedJob = 2;
localparam int unsigned WeightCap = 63;
localparam logic [31:0] IterAccepted = 32'h0000_2014;

// Accesses driven straight onto the register port, so that a write or a read lands in a chosen
// cycle. They bypass the request queue, so the caller must leave no queued access pending.
task automatic wait_apb_idle();
  wait (apb_issued == apb_done && !u_apb.busy);
endtask

task automatic direct_setup(bit write, logic [15:0] addr, logic [31:0] data);
  u_apb.psel_o <= 1'b1;
  u_apb.penable_o <= 1'b0;
  u_apb.pwrite_o <= write;
  u_apb.paddr_o <= addr;
  u_apb.pwdata_o <= write ? data : 32'h0;
  u_apb.pstrb_o <= write ? 4'hF : 4'h0;
endtask

task automatic direct_idle();
  u_apb.psel_o <= 1'b0;
  u_apb.penable_o <= 1'b0;
endtask

// access phase, called at the falling edge of its cycle
task automatic direct_access(output logic [31:0] data, output bit error);
  u_apb.penable_o <= 1'b1;
  #1;
  if (!pready) $fatal(1, "apb: pready low in an access phase");
  data  = prdata;
  error = pslverr;
endtask

task automatic require_result_tap();
  if (!result_tap_bound)
    $fatal(1, "no result tap is bound in this build, so a result header cannot be timed");
endtask

// The write to P_CTRL.flush takes effect at the rising edge after the one at which the commit
// unit takes the count-th result header of patch p, counted from the call.
task automatic flush_after_header(int p, int unsigned count, int unsigned limit,
                                  output longint header_edge);
  logic [31:0] unused;
  bit error;
  int unsigned seen = 0;
  longint start = cycle;
  require_result_tap();
  wait_apb_idle();
  forever begin
    @(negedge clk_i);
    #2;
    if (header_next && header_next_patch == p) begin
      seen++;
      if (seen == count) break;
    end
    if (cycle - start > longint'(limit))
      $fatal(1, "flush: no result header %0d of patch %0d within %0d cycles", count, p, limit);
  end

  // this cycle is the write's setup phase, so its access phase is the cycle after the header
  header_edge = cycle + 1;
  direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(1, u_sb.window[p], u_sb.commit[p], 1));
  $display(
      "[%0d] flush: header of patch %0d epoch %0d taken at the coming edge, flush written in the cycle after it",
      cycle, p, header_next_epoch);
  @(negedge clk_i);
  direct_access(unused, error);
  if (error) $fatal(1, "flush: the write to P_CTRL of patch %0d got pslverr", p);
  @(negedge clk_i);
  direct_idle();
endtask

// Polls P_CTRL.flush until it reads clear, and returns the patch's records taken by then.
task automatic poll_flush_end(int p, output int unsigned taken);
  logic [31:0] data;
  longint start = cycle;
  forever begin
    reg_read(patch_reg(p, P_CTRL), data);
    if (!data[16]) break;
    if (cycle - start > longint'(FlushPollCycles))
      $fatal(1, "flush of patch %0d did not end within %0d cycles", p, FlushPollCycles);
  end
  taken = u_sb.observed[p].size();
endtask

// Patch 0 is flushed in the cycle after the commit unit takes the header of its second result,
// with the frame port free or held from that cycle on for FlushHold cycles. Patches 1 to 3
// decode beside it. The commit unit holds that result from its header, so the flush must wait
// until its record has been taken, and nothing is counted in STALE. No record of the old epoch
// may leave once the flush has ended, and the patch's next experiment must decode as from a
// clean start.
task automatic flush_in_flight_run(bit hold);
  string what = hold ? "held port" : "free port";
  longint header_edge;
  int unsigned earlier;
  int unsigned taken;
  int unsigned late_records;
  int unsigned records;
  logic [31:0] stale;
  int p = FlushedPatch;

  bring_up(1);
  foreach (result_headers[k]) result_headers[k] = 0;
  load_scenario("flush_in_flight");
  foreach (setting[k]) u_source.allowed[k] = 0;
  u_consumer.ready_percent = 100;
  enable_patches();
  foreach (setting[k]) begin
    if (!setting[k].used) continue;
    set_period(k, 600);
    u_source.begin_stream(k, 50 + 37 * k);
  end

  flush_after_header(p, FlushedJob, 20000, header_edge);
  if (hold) begin
    u_consumer.ready_percent = 0;
    fork
      begin
        wait_cycles(FlushHold);
        u_consumer.ready_percent = 100;
      end
    join_none
  end
  u_source.stop_stream(p);
  earlier = u_sb.observed[p].size();
  poll_flush_end(p, taken);
  forget_first_experiment(p);
  $display(
      "[%0d] flush (%s): seen ended %0d cycles after the header, %0d records of patch %0d before it and %0d while it ran",
      cycle, what, int'(cycle - header_edge), earlier, p, taken - earlier);
  if (taken != FlushedJob)
    tb_error($sformatf(
             "flush (%s): %0d records of patch %0d by the end of its flush, expected %0d, one for each result header taken before the flush",
             what,
             taken,
             p,
             FlushedJob
             ));

  // the frame port drains before the patch starts again
  wait_cycles(hold ? FlushHold + 1500 : 1500);
  late_records = u_sb.observed[p].size() - taken;
  if (late_records != 0)
    tb_error($sformatf(
             "flush (%s): %0d records of patch %0d's old epoch left after its flush ended",
             what,
             late_records,
             p
             ));

  u_source.allowed[p] = 1;
  u_source.begin_stream(p, 100);
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  report_syndrome_check(0);

  // every result that reached the commit unit left as one record or was counted stale
  reg_read(REG_STALE, stale);
  foreach (setting[k]) begin
    if (!setting[k].used) continue;
    records = u_sb.observed[k].size();
    $display("flush (%s): patch %0d, %0d result headers, %0d records", what, k, result_headers[k],
             records);
    if (k != p && result_headers[k] != records)
      tb_error($sformatf(
               "flush (%s): patch %0d had %0d results and %0d records",
               what,
               k,
               result_headers[k],
               records
               ));
  end
  $display("flush (%s): STALE %0d", what, stale);
  if (result_headers[p] != u_sb.observed[p].size() || stale != 0)
    tb_error($sformatf(
             "flush (%s): patch %0d had %0d results, %0d records and STALE %0d, expected a record of every result and STALE 0",
             what,
             p,
             result_headers[p],
             u_sb.observed[p].size(),
             stale
             ));
endtask

task automatic test_flush_in_flight();
  flush_in_flight_run(0);
  flush_in_flight_run(1);
endtask

// The rounds of aligned_final_flush with P_WEIGHT at its largest value on every patch. The
// credit is refilled by the weight at every placement and capped, so every job is placed with
// the whole capped credit.
task automatic test_aligned_final_flush_capped();
  int unsigned extra = 0;
  bring_up(1);
  u_consumer.ready_percent = 100;
  run_scenario("aligned_final_flush_capped", 600, 5, 1, 60000);
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    if (setting[p].weight != WeightCap) $fatal(1, "patch %0d has weight %0d", p, setting[p].weight);
    extra += u_sb.extra_records[p];
  end
  $display("capped: %0d records ran extra iterations", extra);
endtask

task automatic test_full_aligned_final_flush_capped();
  use_full_profiles();
  test_aligned_final_flush_capped();
endtask

// ITER.maximum above 32 is refused and leaves the register as it was
task automatic test_iter_limit();
  bring_up(1);
  reg_write_error(REG_ITER, IterAccepted, 0, "ITER maximum 32, guaranteed 20");
  reg_check(REG_ITER, IterAccepted, "ITER after maximum 32", 32'h0000_3F3F);
  reg_write_error(REG_ITER, 32'h0000_210C, 1, "ITER maximum 33");
  reg_check(REG_ITER, IterAccepted, "ITER after maximum 33", 32'h0000_3F3F);
  reg_write_error(REG_ITER, 32'h0000_3F0C, 1, "ITER maximum 63");
  reg_check(REG_ITER, IterAccepted, "ITER after maximum 63", 32'h0000_3F3F);
  reg_write_error(REG_ITER, 32'h0000_2020, 0, "ITER maximum 32, guaranteed 32");
  reg_check(REG_ITER, 32'h0000_2020, "ITER after maximum and guaranteed 32", 32'h0000_3F3F);
endtask

// Flushes an idle patch and reads P_STATUS back to back from the given cycle after the write's
// access cycle, every second cycle. Returns the first cycle whose read shows the flush ended and
// the state it shows. Every later read must show the same state.
task automatic flush_status_reads(int p, bit enable, int unsigned first, output int unsigned ended,
                                  output logic [2:0] state);
  logic [31:0] data;
  bit error;
  int unsigned k = 0;
  int unsigned reads_after = 0;
  ended = 0;
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(enable, 8, 4, 1));
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "flush: the write to P_CTRL of patch %0d got pslverr", p);
  while (reads_after < 4) begin
    @(negedge clk_i);
    k++;
    if (k > 200)
      $fatal(1, "flush of patch %0d: P_STATUS still FLUSHING 200 cycles after the write", p);
    if (k >= first && (k - first) % 2 == 0) begin
      direct_access(data, error);
      if (error) $fatal(1, "P_STATUS read of patch %0d got pslverr", p);
      if (ended != 0) begin
        reads_after++;
        if (data[2:0] != state)
          tb_error($sformatf(
                   "P_STATUS of patch %0d: state %0d %0d cycles after the flush's write, but %0d in the first read past the flush",
                   p,
                   data[2:0],
                   k,
                   state
                   ));
      end else if (data[2:0] != 3'(ST_FLUSHING)) begin
        ended = k;
        state = data[2:0];
      end
    end else if (k + 1 >= first && (k + 1 - first) % 2 == 0) begin
      direct_setup(0, patch_reg(p, P_STATUS), 32'h0);
    end else begin
      direct_idle();
    end
  end
  @(negedge clk_i);
  direct_idle();
endtask

// The flush again, with a start packet whose first beat is offered in the given cycle after the
// write's access cycle and a P_STATUS read whose access phase is that same cycle.
task automatic flush_then_start(int p, bit enable, int unsigned offset, int unsigned round,
                                output logic [2:0] state);
  logic [63:0] zero[ROUND_BEATS] = '{default: 64'h0};
  logic [31:0] data;
  bit error;
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(enable, 8, 4, 1));
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "flush: the write to P_CTRL of patch %0d got pslverr", p);
  for (int unsigned k = 1; k <= offset; k++) begin
    @(negedge clk_i);
    if (k + 1 == offset) begin
      direct_setup(0, patch_reg(p, P_STATUS), 32'h0);
      #2;
      u_source.send_packet(p, round, 1, 0, zero);
    end else if (k == offset) begin
      direct_access(data, error);
      state = data[2:0];
      #1;
      if (!(syn_tvalid && syn_tuser == u_source.user_of(p, round, 1, 0) && !syn_tlast))
        $fatal(
            1,
            "the start packet's first beat is not offered %0d cycles after the flush's write",
            offset
        );
    end else begin
      direct_idle();
    end
  end
  @(negedge clk_i);
  direct_idle();
  wait_cycles(40);
endtask

// P_STATUS in the first cycle after the flush of an idle patch ends, and a start packet whose
// first beat is judged in that cycle. The flush ends a fixed number of cycles after its write, so
// two runs of reads on alternate cycles find the first cycle, and a third run offers the packet
// there. After an enabled patch's flush the packet is taken and starts an experiment. After a
// disabled patch's flush it is dropped and counted.
task automatic flush_end_case(int p, bit enable);
  string what = enable ? "enabled" : "disabled";
  int unsigned even;
  int unsigned odd;
  int unsigned first;
  int unsigned round = 16'h0C00 + 16'h10 * p;
  logic [2:0] state_even;
  logic [2:0] state_odd;
  logic [2:0] state;
  logic [2:0] wanted = enable ? 3'(ST_ARMED) : 3'(ST_DISABLED);
  logic [31:0] data;

  select_profile(p);
  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  flush_status_reads(p, enable, 2, even, state_even);
  flush_to(p, enable);
  if (enable == 0) reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  flush_status_reads(p, enable, 3, odd, state_odd);
  flush_to(p, enable);
  first = even < odd ? even : odd;
  $display(
      "flush (%s patch %0d): first read past the flush %0d cycles after the write (reads on even cycles %0d, odd %0d)",
      what, p, first, even, odd);
  if (even - odd != 1 && odd - even != 1)
    tb_error($sformatf(
             "flush (%s): the two runs of reads disagree on the end (%0d and %0d)", what, even, odd
             ));
  if (even == first ? state_even != wanted : state_odd != wanted)
    tb_error($sformatf(
             "P_STATUS of the %s patch %0d in the first cycle after its flush: state %0d, expected %0d",
             what,
             p,
             even == first ? state_even : state_odd,
             wanted
             ));
  if (state_even != wanted || state_odd != wanted)
    tb_error($sformatf(
             "P_STATUS of the %s patch %0d after its flush: states %0d and %0d, expected %0d",
             what,
             p,
             state_even,
             state_odd,
             wanted
             ));

  // a start packet judged in that first cycle
  if (enable == 0) reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  flush_then_start(p, enable, first, round, state);
  if (state != wanted)
    tb_error($sformatf(
             "P_STATUS of the %s patch %0d in the start packet's cycle: state %0d, expected %0d",
             what,
             p,
             state,
             wanted
             ));
  reg_read(patch_reg(p, P_STATUS), data);
  if (enable) begin
    if (data[2:0] != 3'(ST_RUNNING) || data[31:16] != 16'(round + 1))
      tb_error($sformatf(
               "%s patch %0d: start packet in the first cycle after the flush left P_STATUS %08h, expected RUNNING and round %04h",
               what,
               p,
               data,
               round + 1
               ));
    reg_check(patch_reg(p, P_ROUNDS), 1, $sformatf("ROUNDS of the %s patch %0d", what, p));
    reg_check(patch_reg(p, P_DROPS), 0, $sformatf("DROPS of the %s patch %0d", what, p));
    reg_check(patch_reg(p, P_ACTIVE), 32'(round) << 16, $sformatf(
              "P_ACTIVE boundary of the %s patch %0d", what, p), 32'hFFFF_0000);
  end else begin
    if (data[2:0] != 3'(ST_DISABLED))
      tb_error(
          $sformatf(
          "%s patch %0d: P_STATUS %08h after the start packet, expected DISABLED", what, p, data));
    reg_check(patch_reg(p, P_ROUNDS), 0, $sformatf("ROUNDS of the %s patch %0d", what, p));
    reg_check(patch_reg(p, P_DROPS), 1, $sformatf("DROPS of the %s patch %0d", what, p));
  end
  flush_to(p, 0);
endtask

// The scoreboard follows a flush only when it reads P_CTRL, so it sees these packets as
// dropped. Its counters are not compared here, and the patches end disabled.
task automatic test_flush_end_status();
  bring_up(1);
  u_consumer.ready_percent = 100;
  flush_end_case(0, 1);
  flush_end_case(1, 0);
endtask

`TB_TOP_TEST(flush_in_flight)
`TB_TOP_TEST(aligned_final_flush_capped)
`TB_TOP_TEST(full_aligned_final_flush_capped)
`TB_TOP_TEST(iter_limit)
`TB_TOP_TEST(flush_end_status)

localparam int unsigned PacketFlushOffset = 5;
localparam int unsigned BusyFlushDelay = 160;
localparam int unsigned StaleWait = 5000;

// grants and job packets of one patch, sampled between the edges
bit job_watch = 0;
int unsigned job_grants;
longint job_grant_cycle;
int unsigned job_engine;
longint job_first_flit;
longint job_last_flit;

// The grant is an inner net of the RTL, so a netlist run of a test that watches it stops.
task automatic watch_job_packets(int p);
`ifdef FBP_TB_NETLIST
  $fatal(1, "watching the grants of patch %0d needs the RTL's scheduler, not the netlist", p);
`endif
  job_grants = 0;
  job_grant_cycle = -1;
  job_first_flit = -1;
  job_last_flit = -1;
  job_watch = 1;
  fork
    begin
      bit in_packet[MAX_ENGINES] = '{default: 0};
      bit ours[MAX_ENGINES] = '{default: 0};
      while (job_watch) begin
        @(negedge clk_i);
        #1;
        if (!rst_ni) continue;
`ifndef FBP_TB_NETLIST
        if (u_dut.u_load_check.grant_i.valid && int'(u_dut.u_load_check.grant_i.patch) == p) begin
          job_grants++;
          if (job_grants == 1) begin
            job_grant_cycle = cycle;
            job_engine = int'(u_dut.u_load_check.grant_i.engine);
          end
        end
`endif
        for (int e = 0; e < int'(CFG.engines); e++) begin
          if (!(u_dut.u_coverage.job_valid[e] && u_dut.u_coverage.job_ready[e])) continue;
          if (!in_packet[e]) begin
            fbp_job_header_t header = fbp_job_header_t'(u_dut.u_coverage.job_flit[e].data);
            ours[e] = int'(header.patch) == p;
            if (ours[e] && job_first_flit < 0) job_first_flit = cycle;
          end
          in_packet[e] = !u_dut.u_coverage.job_flit[e].last;
          if (ours[e] && !in_packet[e] && job_last_flit < 0) job_last_flit = cycle;
        end
      end
    end
  join_none
endtask

// P_CTRL read in alternate cycles until the flush bit reads clear, returning that read's cycle
task automatic poll_ctrl_direct(int p, int unsigned limit, output longint ended);
  logic [31:0] data;
  bit error;
  longint start = cycle;
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(0, patch_reg(p, P_CTRL), 32'h0);
  forever begin
    @(negedge clk_i);
    direct_access(data, error);
    if (error) $fatal(1, "P_CTRL read of patch %0d got pslverr", p);
    if (!data[16]) break;
    if (cycle - start > longint'(limit))
      $fatal(1, "flush of patch %0d did not end within %0d cycles", p, limit);
    @(negedge clk_i);
    direct_setup(0, patch_reg(p, P_CTRL), 32'h0);
  end
  ended = cycle;
  @(negedge clk_i);
  direct_idle();
endtask

task automatic wait_result_headers(int p, int unsigned count, int unsigned limit);
  for (int k = 0; k < int'(limit) && result_headers[p] < count; k++) @(negedge clk_i);
  if (result_headers[p] < count)
    tb_error($sformatf("patch %0d: %0d result headers within %0d cycles, expected %0d", p,
                       result_headers[p], limit, count));
  wait_cycles(50);
endtask

task automatic check_other_results(int p, string what);
  foreach (setting[k]) begin
    if (!setting[k].used || k == p) continue;
    if (result_headers[k] != u_sb.observed[k].size())
      tb_error($sformatf("%s: patch %0d had %0d results and %0d records", what, k, result_headers[k],
                         u_sb.observed[k].size()));
  end
endtask

// Patch 0 is flushed a few cycles after the grant of its first job, while the job's packet is
// being sent. The flush must wait for the packet's last flit, the job's result must be discarded
// and counted in STALE, and the next experiment must decode as from a clean start.
task automatic test_flush_packet_in_flight();
  int p = FlushedPatch;
  int unsigned run_seed = 1;
  int unsigned offset;
  longint flush_edge;
  longint ended;
  longint start;
  logic [31:0] data;
  bit error;

  void'($value$plusargs("seed=%d", run_seed));
  offset = run_seed == 1 ? PacketFlushOffset : rng_range(PacketFlushOffset + 1, 20);

  bring_up(1);
  foreach (result_headers[k]) result_headers[k] = 0;
  load_scenario("flush_in_flight");
  foreach (setting[k]) u_source.allowed[k] = 0;
  u_consumer.ready_percent = 100;
  enable_patches();
  watch_job_packets(p);
  foreach (setting[k]) begin
    if (!setting[k].used) continue;
    set_period(k, 600);
    u_source.begin_stream(k, 50 + 37 * k);
  end

  // write set up so that it takes effect offset cycles after the grant, once the packet has begun
  wait_apb_idle();
  start = cycle;
  forever begin
    @(negedge clk_i);
    #2;
    if (job_grants != 0 && job_first_flit >= 0 && cycle + 1 >= job_grant_cycle + offset) break;
    if (cycle - start > 20000) $fatal(1, "flush: no job packet of patch %0d began", p);
  end
  flush_edge = cycle + 1;
  direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 1));
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "flush: the write to P_CTRL of patch %0d got pslverr", p);
  u_source.stop_stream(p);
  @(negedge clk_i);
  direct_idle();
  #2;
  $display(
      "[%0d] flush: write takes effect %0d cycles after the grant of patch %0d on engine %0d, first flit %0d cycles after the grant",
      cycle, int'(flush_edge - job_grant_cycle), p, job_engine, int'(job_first_flit - job_grant_cycle));
  if (job_last_flit >= 0 && job_last_flit <= flush_edge)
    $fatal(1, "flush: the job packet of patch %0d was sent before the flush took effect", p);

  poll_ctrl_direct(p, FlushPollCycles, ended);
  $display("[%0d] flush: ended by cycle %0d, the packet's last flit left in cycle %0d", cycle, ended,
           job_last_flit);
  if (job_last_flit < 0 || ended <= job_last_flit)
    tb_error($sformatf(
             "flush of patch %0d read as ended in cycle %0d, before the last flit of its job packet (cycle %0d)",
             p,
             ended,
             job_last_flit
             ));
  forget_first_experiment(p);
  check_patch(p);

  // the job's result reaches the commit unit and is discarded
  wait_result_headers(p, 1, StaleWait);
  if (job_grants != 1) tb_error($sformatf("patch %0d: %0d grants, expected 1", p, job_grants));
  if (u_sb.observed[p].size() != 0)
    tb_error($sformatf("patch %0d: %0d records of the flushed experiment", p, u_sb.observed[p].size()));
  reg_check(REG_STALE, 1, "STALE after the flushed job's result");
  job_watch = 0;

  u_source.allowed[p] = 1;
  u_source.begin_stream(p, 100);
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  report_syndrome_check(0);
  check_other_results(p, "packet flush");
  reg_check(REG_STALE, 1, "STALE after the next experiment");
endtask

// P_CTRL in alternate cycles from the given cycle after the flush write's access cycle, returning
// the first cycle whose read shows the flush bit clear. Every later read must show it clear.
task automatic flush_ctrl_reads(int p, bit enable, int unsigned first, output int unsigned ended);
  logic [31:0] data;
  bit error;
  int unsigned k = 0;
  int unsigned reads_after = 0;
  ended = 0;
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(enable, 8, 4, 1));
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "flush: the write to P_CTRL of patch %0d got pslverr", p);
  while (reads_after < 4) begin
    @(negedge clk_i);
    k++;
    if (k > FlushPollCycles) $fatal(1, "flush of patch %0d did not end within %0d cycles", p, k);
    if (k >= first && (k - first) % 2 == 0) begin
      direct_access(data, error);
      if (error) $fatal(1, "P_CTRL read of patch %0d got pslverr", p);
      if (ended != 0) begin
        reads_after++;
        if (data[16]) tb_error($sformatf("P_CTRL.flush of patch %0d set again %0d cycles after the write", p, k));
      end else if (!data[16]) begin
        ended = k;
      end
    end else if (k + 1 >= first && (k + 1 - first) % 2 == 0) begin
      direct_setup(0, patch_reg(p, P_CTRL), 32'h0);
    end else begin
      direct_idle();
    end
  end
  @(negedge clk_i);
  direct_idle();
endtask

// The flush again, with a P_STATUS read and the given packet's first beat both in the given cycle
// after the write's access cycle.
task automatic flush_then_packet(int p, int unsigned offset, round_packet_t packet,
                                 output logic [2:0] state);
  stream_beat_t list[$];
  logic [31:0] data;
  bit error;
  for (int k = 0; k < ROUND_BEATS; k++)
    list.push_back(beat(p, packet.round, packet.start, packet.last_round, k == ROUND_BEATS - 1,
                        packet.data[k]));
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 1));
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "flush: the write to P_CTRL of patch %0d got pslverr", p);
  for (int unsigned k = 1; k <= offset; k++) begin
    @(negedge clk_i);
    if (k + 1 == offset) begin
      direct_setup(0, patch_reg(p, P_STATUS), 32'h0);
      #2;
      u_source.send_beats(list);
    end else if (k == offset) begin
      direct_access(data, error);
      state = data[2:0];
      #1;
      if (!(syn_tvalid && syn_tuser == list[0].user && !syn_tlast))
        $fatal(1, "the start packet's first beat is not offered %0d cycles after the flush's write",
               offset);
    end else begin
      direct_idle();
    end
  end
  @(negedge clk_i);
  direct_idle();
  wait_cycles(40);
endtask

task automatic check_started(int p, int unsigned round, string what);
  logic [31:0] data;
  reg_read(patch_reg(p, P_STATUS), data);
  if (data[2:0] != 3'(ST_RUNNING) || data[31:16] != 16'(round + 1))
    tb_error($sformatf("%s: P_STATUS %08h after the start packet, expected RUNNING and round %04h",
                       what, data, 16'(round + 1)));
  reg_check(patch_reg(p, P_ROUNDS), 1, $sformatf("ROUNDS of patch %0d (%s)", p, what));
  reg_check(patch_reg(p, P_DROPS), 0, $sformatf("DROPS of patch %0d (%s)", p, what));
endtask

// Patch 0 holds nine rounds and its first job is on an engine when the flush is written, and
// the other patches of the scenario stay armed without rounds. The three runs from the same seed
// and reset differ only in their reads.
task automatic busy_flush_run(int unsigned run_seed);
  @(negedge clk_i);
  #3;
  rng_seed(run_seed);
  bring_up(1);
  foreach (result_headers[k]) result_headers[k] = 0;
  load_scenario("flush_in_flight");
  foreach (setting[k]) u_source.allowed[k] = 0;
  u_consumer.ready_percent = 100;
  enable_patches();
  for (int k = 1; k < 4; k++) forget_first_experiment(k);
  set_period(0, 600);
  u_source.begin_stream(0, 50);
  wait_sent(0, 9);
  u_source.stop_stream(0);
  wait_cycles(BusyFlushDelay);
  $display("[%0d] busy flush: %0d rounds sent, %0d result headers", cycle, u_source.sent[0],
           result_headers[0]);
endtask

// The end of a flush found from P_CTRL.flush read in every cycle over two runs, then P_STATUS and
// a start packet in the first cycle that reads it clear, for an idle patch and for one with
// stored rounds and a job on an engine.
task automatic test_flush_end_control();
  logic [2:0] state;
  int unsigned even;
  int unsigned odd;
  int unsigned first;
  int unsigned round = 16'h0C40;
  int unsigned stale;
  int unsigned headers;
  round_packet_t packet;
  logic [31:0] data;
  int unsigned run_seed = 1;

  void'($value$plusargs("seed=%d", run_seed));

  // idle
  bring_up(1);
  u_consumer.ready_percent = 100;
  select_profile(1);
  reg_write(patch_reg(1, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  flush_ctrl_reads(1, 1, 2, even);
  flush_ctrl_reads(1, 1, 3, odd);
  first = even < odd ? even : odd;
  $display("flush (idle): flush bit first read clear %0d cycles after the write (%0d, %0d)", first,
           even, odd);
  if (even - odd != 1 && odd - even != 1)
    tb_error($sformatf("flush (idle): the two runs of reads disagree on the end (%0d and %0d)", even, odd));
  flush_then_start(1, 1, first, round, state);
  if (state != 3'(ST_ARMED))
    tb_error($sformatf("flush (idle): P_STATUS state %0d in the first cycle with the flush bit clear", state));
  check_started(1, round, "idle flush");

  // busy
  busy_flush_run(run_seed);
  flush_ctrl_reads(0, 1, 2, even);
  busy_flush_run(run_seed);
  flush_ctrl_reads(0, 1, 3, odd);
  first = even < odd ? even : odd;
  $display("flush (busy): flush bit first read clear %0d cycles after the write (%0d, %0d)", first,
           even, odd);
  if (even - odd != 1 && odd - even != 1)
    tb_error($sformatf("flush (busy): the two runs of reads disagree on the end (%0d and %0d)", even, odd));
  busy_flush_run(run_seed);
  forget_first_experiment(0);
  packet = u_source.stream[0].pop_front();
  if (!packet.start) $fatal(1, "flush (busy): the second experiment does not begin with a start packet");
  flush_then_packet(0, first, packet, state);
  if (state != 3'(ST_ARMED))
    tb_error($sformatf("flush (busy): P_STATUS state %0d in the first cycle with the flush bit clear", state));
  check_started(0, packet.round, "busy flush");
  u_source.allowed[0] = 1;
  u_source.period[0] = 600;
  u_source.begin_stream(0, 500);

  // the old job's result is discarded before the new experiment's first job
  wait_cycles(3000);
  reg_read(REG_STALE, data);
  stale = data;
  headers = result_headers[0];
  $display("flush (busy): %0d result headers, %0d records and STALE %0d of the flushed experiment",
           headers, u_sb.observed[0].size(), stale);
  if (headers != u_sb.observed[0].size() + stale || stale > 1)
    tb_error($sformatf("flush (busy): %0d result headers, %0d records and STALE %0d", headers,
                       u_sb.observed[0].size(), stale));
  wait_streams(60000);
  check_patch(0);
  report_latency(0);
  report_syndrome_check(0);
endtask

// P_CTRL.enable is cleared, with the flush bit clear, while patch 0's first job is on an engine.
// The implicit flush must end in DISABLED with the counters cleared, the job's result must be
// discarded and counted in STALE, and the patch must decode its next experiment once enabled.
task automatic test_enable_clear_flush();
  int p = FlushedPatch;
  logic [31:0] data;
  bit error;
  longint written;
  int unsigned flushing_reads = 0;
  int unsigned reads = 0;
  longint start;

  bring_up(1);
  foreach (result_headers[k]) result_headers[k] = 0;
  load_scenario("flush_in_flight");
  foreach (setting[k]) u_source.allowed[k] = 0;
  u_consumer.ready_percent = 100;
  enable_patches();
  watch_job_packets(p);
  foreach (setting[k]) begin
    if (!setting[k].used) continue;
    set_period(k, 600);
    u_source.begin_stream(k, 50 + 37 * k);
  end

  // the write lands 100 cycles after the packet's last flit, well inside the guaranteed iterations
  start = cycle;
  while (job_last_flit < 0 || cycle < job_last_flit + 100) begin
    @(negedge clk_i);
    if (cycle - start > 20000) $fatal(1, "enable clear: no job packet of patch %0d was sent", p);
  end
  if (result_headers[p] != 0) $fatal(1, "enable clear: patch %0d's job ended before the write", p);
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(1, patch_reg(p, P_CTRL), p_ctrl_value(0, 8, 4, 0));
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "enable clear: the write to P_CTRL of patch %0d got pslverr", p);
  written = cycle;
  u_source.stop_stream(p);

  // P_STATUS in alternate cycles until the flush has ended
  forever begin
    @(negedge clk_i);
    direct_setup(0, patch_reg(p, P_STATUS), 32'h0);
    @(negedge clk_i);
    direct_access(data, error);
    if (error) $fatal(1, "P_STATUS read of patch %0d got pslverr", p);
    reads++;
    if (data[2:0] != 3'(ST_FLUSHING)) break;
    flushing_reads++;
    if (cycle - written > longint'(FlushPollCycles))
      $fatal(1, "enable clear: patch %0d still FLUSHING %0d cycles after the write", p, FlushPollCycles);
  end
  @(negedge clk_i);
  direct_idle();
  $display("[%0d] enable clear: %0d of %0d reads FLUSHING, then state %0d", cycle, flushing_reads,
           reads, data[2:0]);
  if (data[2:0] != 3'(ST_DISABLED))
    tb_error($sformatf("enable clear: patch %0d in state %0d after its implicit flush, expected DISABLED",
                       p, data[2:0]));
  reg_check(patch_reg(p, P_CTRL), p_ctrl_value(0, 8, 4, 0), "P_CTRL after the implicit flush");
  forget_first_experiment(p);
  check_patch(p);
  reg_check(patch_reg(p, P_JOBS), 0, "JOBS after the implicit flush");

  // the job's result reaches the commit unit and is discarded
  wait_result_headers(p, 1, StaleWait);
  if (job_grants != 1) tb_error($sformatf("patch %0d: %0d grants, expected 1", p, job_grants));
  if (u_sb.observed[p].size() != 0)
    tb_error($sformatf("patch %0d: %0d records of the flushed experiment", p, u_sb.observed[p].size()));
  reg_check(REG_STALE, 1, "STALE after the flushed job's result");
  check_patch(p);
  job_watch = 0;

  reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, 8, 4, 0));
  reg_check(patch_reg(p, P_STATUS), ST_ARMED, "P_STATUS after enable", 32'h7);
  u_source.allowed[p] = 1;
  u_source.begin_stream(p, 100);
  wait_streams(60000);
  check_all_patches();
  report_latency(0);
  report_syndrome_check(0);
  check_other_results(p, "enable clear");
  reg_check(REG_STALE, 1, "STALE after the next experiment");
endtask

`TB_TOP_TEST(flush_packet_in_flight)
`TB_TOP_TEST(flush_end_control)
`TB_TOP_TEST(enable_clear_flush)
