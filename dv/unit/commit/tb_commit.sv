`timescale 1ns / 100ps
module tb_commit;
  import fbp_pkg::*;

  localparam fbp_cfg_t CFG = FBP_DEFAULT_CFG;
  localparam int unsigned P = CFG.patches;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int BEFORE_LAST = 1000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic result_valid;
  logic result_ready;
  fbp_result_flit_t result_flit;
  logic table_valid;
  logic table_ready;
  fbp_table_flit_t table_flit;
  logic fence_ack;
  stamp_t stamp;
  epoch_t [P-1:0] epoch;
  logic [P-1:0] halt;
  logic [P-1:0] flush;
  fbp_fault_event_t fault;
  round_t [P-1:0] expected_round;
  fbp_frm_req_t frm_req;
  fbp_frm_rsp_t frm_rsp;
  logic wm_valid;
  logic wm_ready;
  fbp_result_flit_t wm_flit;
  logic [P-1:0] holding;
  logic [P-1:0] count_commit;
  logic [P-1:0] count_failure;
  logic [P-1:0] count_late;
  logic count_stale;
  logic latency_valid;
  patch_t latency_patch;
  logic [15:0] latency;

  fbp_commit #(
      .CFG(CFG)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_flit_i   (result_flit),
      .table_valid_i   (table_valid),
      .table_ready_o   (table_ready),
      .table_flit_i    (table_flit),
      .fence_ack_o     (fence_ack),
      .stamp_i         (stamp),
      .epoch_i         (epoch),
      .patch_halt_i    (halt),
      .flush_i         (flush),
      .fault_i         (fault),
      .expected_round_i(expected_round),
      .frm_req_o       (frm_req),
      .frm_rsp_i       (frm_rsp),
      .wm_valid_o      (wm_valid),
      .wm_ready_i      (wm_ready),
      .wm_flit_o       (wm_flit),
      .holding_o       (holding),
      .count_commit_o  (count_commit),
      .count_failure_o (count_failure),
      .count_late_o    (count_late),
      .count_stale_o   (count_stale),
      .latency_valid_o (latency_valid),
      .latency_patch_o (latency_patch),
      .latency_o       (latency)
  );

  // reference state
  logic [AXI_DATA_W-1:0] masks[PROFILES][PHASES][MASK_WORDS];
  fbp_frame_record_t expected_records[$];
  logic [FLIT_W-1:0] expected_wm[$];
  logic expected_wm_last[$];
  int unsigned cycle;
  int unsigned ready_percent;
  int unsigned records_seen;
  int unsigned faults_seen;
  int unsigned stale_seen;
  int unsigned stale_expected;
  int unsigned commit_pulses;
  int unsigned failure_pulses;
  int unsigned failures_expected;
  int unsigned held[P];
  int unsigned late_pulses;
  int unsigned late_seen;
  logic [15:0] latency_reports[$];
  int unsigned seed;
  round_t next_round[P];
  int unsigned transfers_owed[P];
  int unsigned record_cycles[$];
  patch_t wm_patch;
  logic wm_in_packet;
  bit gapless;
  bit frame_hold;
  int unsigned sent_lengths[$];
  int unsigned result_stalls;
  int gap_after;
  int unsigned gap_cycles;
  bit gap_each;
  bit in_gap;
  int unsigned record_cycle[P];
  int unsigned decisions_cycle[P];
  int unsigned gap_flushes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // only the slot count and tags of the header matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [OBSERVABLES-1:0] project(fbp_result_header_t header,
                                                     logic [MAX_RESULT_FLITS-2:0][FLIT_W-1:0] data);
    logic [OBSERVABLES-1:0] flips = '0;
    logic [(MAX_RESULT_FLITS-1)*FLIT_W-1:0] bits = data;
    for (int s = 0; s < int'(header.commit_rounds); s++) begin
      profile_t profile = header.profile_phase[s][PROFILE_W+PHASE_W-1:PHASE_W];
      phase_t   phase = header.profile_phase[s][PHASE_W-1:0];
      for (int m = 0; m < MECHS_PER_ROUND; m++) begin
        for (int j = 0; j < OBSERVABLES; j++) begin
          if (bits[MECHS_PER_ROUND*s+m] && masks[profile][phase][m/32][2*(m%32)+j]) begin
            flips[j] = !flips[j];
          end
        end
      end
    end
    return flips;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic step();
    @(posedge clk);
    #0.1;
  endtask

  // record and decision monitors
  fbp_frame_record_t record_seen;
  logic record_offered_q;
  stamp_t stamp_at_offer;

  // the monitor keeps its model state in blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n) begin
      for (int patch = 0; patch < P; patch++) begin
        if (held[patch] != 0 && !holding[patch]) begin
          $fatal(1, "patch %0d has a checked result but holding_o is low", patch);
        end
      end
      commit_pulses += $countones(count_commit);
      failure_pulses += $countones(count_failure);
      late_pulses += $countones(count_late);
      if (wm_valid && wm_flit.source === 'x) $fatal(1, "decision flit without a source");
      if (latency_valid) begin
        if (!count_commit[int'(latency_patch)]) $fatal(1, "latency without commit");
        latency_reports.push_back(latency);
      end
      if (frm_req.tvalid && !record_offered_q) begin
        stamp_at_offer = stamp;
      end
      if (frm_req.tvalid && frm_rsp.tready) begin
        record_seen = fbp_frame_record_t'(frm_req.tdata);
        if (!frm_req.tlast) $fatal(1, "record without tlast");
        if (record_seen.fault) begin
          faults_seen++;
        end else begin
          fbp_frame_record_t expected;
          logic [15:0] expected_latency;
          if (expected_records.size() == 0) $fatal(1, "unexpected record %p", record_seen);
          expected = expected_records.pop_front();
          expected_latency = 16'(stamp_at_offer - (stamp_t'(expected.latency) -
                                                   stamp_t'(DEADLINE_CYCLES)));
          expected.latency = expected_latency;
          expected.late = expected_latency > 16'(DEADLINE_CYCLES);
          if (expected.late) late_seen++;
          if (latency_reports.size() == 0 || latency_reports.pop_front() != expected_latency) begin
            $fatal(1, "latency report does not match the record");
          end
          if (record_seen !== expected) begin
            $fatal(1, "record mismatch\n  expected %p\n  observed %p", expected, record_seen);
          end
          records_seen++;
          record_cycles.push_back(cycle);
          record_cycle[int'(record_seen.patch)] = cycle;
          if (held[int'(record_seen.patch)] == 0) $fatal(1, "record of a result that was not held");
          held[int'(record_seen.patch)]--;
        end
      end
      if (wm_valid && wm_ready) begin
        if (!wm_in_packet) wm_patch = wm_flit.data[PATCH_W-1:0];
        wm_in_packet = !wm_flit.last;
        if (wm_flit.last) begin
          transfers_owed[int'(wm_patch)]--;
          decisions_cycle[int'(wm_patch)] = cycle;
        end
        if (expected_wm.size() == 0) $fatal(1, "unexpected decision flit");
        if (wm_flit.data !== expected_wm.pop_front()) $fatal(1, "decision flit mismatch");
        if (wm_flit.last !== expected_wm_last.pop_front()) $fatal(1, "decision last mismatch");
      end
      if (count_stale) stale_seen++;
      if (result_valid && !result_ready) result_stalls++;
    end
  end
  /* verilator lint_on BLKSEQ */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) record_offered_q <= 1'b0;
    else record_offered_q <= frm_req.tvalid && !frm_rsp.tready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamp <= '0;
    else stamp <= stamp + 1'b1;
  end

  always_ff @(posedge clk) begin
    frm_rsp.tready <= !frame_hold && ($urandom_range(99) < ready_percent);
    wm_ready <= ($urandom_range(99) < ready_percent);
  end

  // a transfer happens at the edge where valid and ready are both high
  task automatic wait_accept_table();
    logic taken;
    do begin
      taken = table_ready;
      step();
    end while (!taken);
  endtask

  task automatic wait_accept_result();
    logic taken;
    do begin
      taken = result_ready;
      step();
    end while (!taken);
  endtask

  task automatic load_masks();
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        for (int word = 0; word < MASK_WORDS; word++) begin
          masks[profile][phase][word] = {$urandom, $urandom};
          table_valid = 1'b1;
          table_flit = '0;
          table_flit.kind = TABLE_OBSERVABLES;
          table_flit.profile = profile_t'(profile);
          table_flit.phase = phase_t'(phase);
          table_flit.index = TABLE_INDEX_W'(word);
          table_flit.data = masks[profile][phase][word];
          wait_accept_table();
          table_valid = 1'b0;
          if ($urandom_range(3) == 0) step();
        end
      end
    end
    table_valid = 1'b1;
    table_flit = '0;
    table_flit.kind = TABLE_FENCE;
    wait_accept_table();
    table_valid = 1'b0;
    if (!fence_ack) $fatal(1, "fence not acknowledged");
  endtask

  task automatic send_result(int patch, bit stale, bit halted);
    fbp_result_header_t header = '0;
    logic [MAX_RESULT_FLITS-2:0][FLIT_W-1:0] data;
    int flits;
    fbp_frame_record_t expected = '0;
    header.patch = patch_t'(patch);
    header.epoch = stale ? epoch[patch] - 1'b1 : epoch[patch];
    header.window_start = next_round[patch];
    header.commit_rounds = window_t'($urandom_range(8, 1));
    header.final_job = $urandom_range(3) == 0;
    if (!stale && !halted) begin
      next_round[patch] = header.final_job ? round_t'($urandom) :
          header.window_start + round_t'(header.commit_rounds);
    end
    header.iterations = iter_t'($urandom_range(32, 1));
    header.converged = $urandom_range(3) != 0;
    header.engine = engine_t'($urandom);
    header.deadline = stamp + stamp_t'($urandom_range(DEADLINE_CYCLES + 40, DEADLINE_CYCLES - 400));
    for (int s = 0; s < MAX_WINDOW; s++) begin
      header.profile_phase[s] = {profile_t'($urandom), phase_t'($urandom_range(PHASES - 1))};
    end
    for (int f = 0; f < MAX_RESULT_FLITS - 1; f++)
      data[f] = {$urandom, $urandom, $urandom, $urandom};
    flits = result_flits(int'(header.commit_rounds));
    if (!stale && !halted) begin
      expected.patch = header.patch;
      expected.first_round = header.window_start;
      expected.rounds = header.commit_rounds;
      expected.observables = project(header, data);
      expected.failed = !header.converged;
      expected.final_job = header.final_job;
      expected.iterations = header.iterations;
      // latency field carries the deadline until the monitor resolves it
      expected.latency = header.deadline;
      expected_records.push_back(expected);
      if (!header.converged) failures_expected++;
      expected_wm.push_back(FLIT_W'(header));
      expected_wm_last.push_back(1'b0);
      for (int f = 0; f < flits - 1; f++) begin
        expected_wm.push_back(data[f]);
        expected_wm_last.push_back(f == flits - 2);
      end
    end else begin
      stale_expected++;
    end
    // the window manager issues a patch's next job only after its decisions came back
    while (transfers_owed[patch] != 0) step();
    if (!stale && !halted) transfers_owed[patch]++;
    sent_lengths.push_back(flits);
    if (halted) halt[patch] = 1'b1;
    for (int f = 0; f < flits; f++) begin
      result_valid = 1'b1;
      result_flit.source = header.engine;
      result_flit.last = (f == flits - 1);
      result_flit.data = (f == 0) ? FLIT_W'(header) : data[f-1];
      wait_accept_result();
      if (f == 0 && !stale && !halted) held[patch]++;
      result_valid = 1'b0;
      if (halted) halt[patch] = 1'b0;
      if (f < flits - 1 &&
          (f == gap_after || (gap_after == BEFORE_LAST && f == flits - 2) || gap_each)) begin
        // valid low between flits, as a result network stage can leave it
        in_gap = 1'b1;
        repeat (gap_each ? $urandom_range(6, 1) : gap_cycles) step();
        in_gap = 1'b0;
      end else if (!gapless && $urandom_range(4) == 0) begin
        step();
      end
    end
    gap_after = -1;
    gap_each  = 1'b0;
  endtask

  // the register unit's flush: halt, then one pulse once the commit unit holds nothing of the patch
  task automatic flush_patch(int patch);
    halt[patch] = 1'b1;
    step();
    while (holding[patch]) step();
    if (held[patch] != 0 || transfers_owed[patch] != 0) begin
      $fatal(1, "flush of patch %0d with a result still owed", patch);
    end
    flush[patch] = 1'b1;
    step();
    flush[patch] = 1'b0;
    epoch[patch] = epoch[patch] + 1'b1;
    halt[patch]  = 1'b0;
  endtask

  // a flush asked for one cycle after a result's header is taken
  task automatic flush_after_header(int patch, bit hold_frame);
    int unsigned released = 0;
    int unsigned flushed = 0;
    int unsigned stale_before = stale_seen;
    frame_hold = hold_frame;
    fork
      send_result(patch, 1'b0, 1'b0);
      begin
        while (held[patch] == 0) step();
        flush_patch(patch);
        flushed = cycle;
      end
      begin
        if (hold_frame) begin
          repeat (120) step();
          released   = cycle;
          frame_hold = 1'b0;
        end
      end
    join
    if (hold_frame && flushed <= released) $fatal(1, "flush went ahead of a held record");
    drain();

    // a result of the old epoch is discarded whole, the next one of the new epoch is recorded
    send_result(patch, 1'b1, 1'b0);
    send_result(patch, 1'b0, 1'b0);
    drain();
    if (stale_seen != stale_before + 1)
      $fatal(1, "old-epoch result of patch %0d not discarded", patch);
  endtask

  // A flush asked while a kept result's valid is low between flits. The commit unit holds the
  // flush across the gap, so the record is taken and the decisions handed over before it ends.
  task automatic flush_in_gap(int patch, int after, bit each, int unsigned lead, bit hold_frame);
    int unsigned flushed = 0;
    int unsigned records_before = records_seen;
    int unsigned stale_before = stale_seen;
    ready_percent = 100;
    gap_after = after;
    gap_each = each;
    gap_cycles = 12 + $urandom_range(20);
    frame_hold = hold_frame;
    fork
      send_result(patch, 1'b0, 1'b0);
      begin
        while (!in_gap) step();
        repeat (lead) step();
        flush_patch(patch);
        flushed = cycle;
      end
      begin
        if (hold_frame) begin
          repeat (80) step();
          frame_hold = 1'b0;
        end
      end
    join
    if (records_seen != records_before + 1 || stale_seen != stale_before) begin
      $fatal(1, "flush in a gap of patch %0d: %0d records and %0d stale, expected 1 and 0", patch,
             records_seen - records_before, stale_seen - stale_before);
    end
    if (flushed <= record_cycle[patch] || flushed <= decisions_cycle[patch]) begin
      $fatal(1, "flush of patch %0d ended at %0d, record at %0d, decisions at %0d", patch, flushed,
             record_cycle[patch], decisions_cycle[patch]);
    end
    gap_flushes++;
    drain();
  endtask

  task automatic drain();
    int unsigned guard = 0;
    while ((expected_records.size() != 0 || expected_wm.size() != 0) && guard < 20_000) begin
      step();
      guard++;
    end
    if (guard >= 20_000) $fatal(1, "records or decisions not delivered");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    ready_percent = 100;
    result_valid = 1'b0;
    result_flit = '0;
    table_valid = 1'b0;
    table_flit = '0;
    epoch = '0;
    foreach (next_round[patch]) next_round[patch] = round_t'($urandom);
    halt = '0;
    flush = '0;
    fault = '0;
    expected_round = '0;
    records_seen = 0;
    faults_seen = 0;
    stale_seen = 0;
    stale_expected = 0;
    commit_pulses = 0;
    late_pulses = 0;
    late_seen = 0;
    failure_pulses = 0;
    failures_expected = 0;
    rst_n = 1'b0;
    foreach (held[patch]) held[patch] = 0;
    foreach (transfers_owed[patch]) transfers_owed[patch] = 0;
    wm_in_packet = 1'b0;
    gapless = 1'b0;
    frame_hold = 1'b0;
    result_stalls = 0;
    gap_after = -1;
    gap_cycles = 0;
    gap_each = 1'b0;
    in_gap = 1'b0;
    gap_flushes = 0;
    foreach (record_cycle[patch]) record_cycle[patch] = 0;
    foreach (decisions_cycle[patch]) decisions_cycle[patch] = 0;
    repeat (3) step();
    rst_n = 1'b1;

    // first cycle after reset: a table word and a result header are offered at once
    load_masks();

    // directed: every commit depth, consumer always ready
    for (int n = 1; n <= 8; n++) begin
      send_result(n % P, 1'b0, 1'b0);
    end
    drain();

    // random results with backpressure, stale epochs and halted patches
    for (int i = 0; i < 300; i++) begin
      ready_percent = (i < 100) ? 100 : ((i < 200) ? 50 : 10);
      send_result($urandom_range(P - 1), $urandom_range(9) == 0, $urandom_range(19) == 0);
    end
    drain();
    if (stale_seen != stale_expected)
      $fatal(1, "stale count %0d, expected %0d", stale_seen, stale_expected);

    // a wave of every patch back to back: no stall, records a packet's length apart
    ready_percent = 100;
    gapless = 1'b1;
    for (int wave = 0; wave < 4; wave++) begin
      int unsigned first_record;
      record_cycles.delete();
      sent_lengths.delete();
      result_stalls = 0;
      for (int patch = 0; patch < P; patch++) begin
        send_result(patch, 1'b0, 1'b0);
      end
      drain();
      repeat (4) step();
      if (result_stalls != 0)
        $fatal(1, "wave %0d stalled the result network %0d cycles", wave, result_stalls);
      first_record = record_cycles[0];
      for (int index = 1; index < P; index++) begin
        if (record_cycles[index] - record_cycles[index-1] != sent_lengths[index]) begin
          $fatal(1, "wave %0d: record %0d left %0d cycles after the one before, packet of %0d",
                 wave, index, record_cycles[index] - record_cycles[index-1], sent_lengths[index]);
        end
      end
      $display("wave %0d: %0d records in %0d cycles", wave, P,
               record_cycles[P-1] - first_record + 1);
    end

    // the same wave against a held frame port: it backs up, and nothing is lost or reordered
    frame_hold = 1'b1;
    fork
      for (int patch = 0; patch < P; patch++) begin
        send_result(patch, 1'b0, 1'b0);
      end
      begin
        repeat (200) step();
        if (records_seen == 0) $fatal(1, "no record");
        frame_hold = 1'b0;
      end
    join
    drain();
    gapless = 1'b0;

    // flush one cycle after a header, with the frame port free and held
    for (int patch = 0; patch < P; patch++) begin
      flush_after_header(patch, patch % 2 == 1);
    end

    // flush while the result's valid is low: after the header, after a middle flit, before the
    // last flit, and between every flit, with the frame port free and held
    for (int round = 0; round < 2 * P; round++) begin
      int where;
      where = $urandom_range(2);
      flush_in_gap(round % P, (where == 2) ? BEFORE_LAST : where, round % 4 == 3, $urandom_range(3),
                   round % 2 == 1);
    end
    $display("flush in a gap: %0d results recorded and handed over before their flush ended",
             gap_flushes);

    // fault records: one per fault, after the result in progress
    ready_percent = 30;
    for (int patch = 0; patch < P; patch++) begin
      expected_round[patch] = round_t'(100 + patch);
    end
    fault.valid = 1'b1;
    fault.patch = patch_t'(3);
    fault.cause = FAULT_MISSING;
    step();
    fault.valid = 1'b1;
    step();
    fault = '0;
    send_result(5, 1'b0, 1'b0);
    drain();
    repeat (50) step();
    if (faults_seen != 1) $fatal(1, "fault records %0d, expected 1", faults_seen);

    // reset in mid-result: what was in flight is gone, the next result is clean
    ready_percent = 100;
    fork
      send_result(1, 1'b0, 1'b0);
      begin
        repeat (4) step();
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    result_valid = 1'b0;
    foreach (expected_records[index]) begin
      if (expected_records[index].failed) failures_expected--;
    end
    expected_records.delete();
    expected_wm.delete();
    expected_wm_last.delete();
    latency_reports.delete();
    foreach (held[patch]) held[patch] = 0;
    foreach (transfers_owed[patch]) transfers_owed[patch] = 0;
    wm_in_packet = 1'b0;
    foreach (next_round[patch]) next_round[patch] = round_t'($urandom);
    repeat (2) step();
    rst_n = 1'b1;
    load_masks();
    send_result(2, 1'b0, 1'b0);
    drain();

    if (late_pulses != late_seen)
      $fatal(1, "late pulses %0d, late records %0d", late_pulses, late_seen);
    if (commit_pulses != records_seen || failure_pulses != failures_expected) begin
      $fatal(1, "counter pulses %0d commits and %0d failures, expected %0d and %0d", commit_pulses,
             failure_pulses, records_seen, failures_expected);
    end
    $display("commit: %0d records, %0d fault records, %0d stale", records_seen, faults_seen,
             stale_seen);
    $display("PASS tb_commit");
    $finish;
  end

endmodule
