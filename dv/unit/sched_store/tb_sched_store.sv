module tb_sched_store;

  import fbp_pkg::*;
  import tb_sched_store_pkg::*;

  localparam fbp_cfg_t CFG = FBP_DEFAULT_CFG;
  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned REPLICAS = CFG.engines + 2;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned QUIET_TIMEOUT = 200_000;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    bit activation;
    int unsigned fence;
    bit any_resp;
  } expected_b_t;

  typedef struct {
    bit valid;
    profile_t profile;
    phase_t phase;
    round_t round;
  } selection_t;

  // clock, reset and watchdog
  logic clk_i;
  logic rst_ni;
  longint unsigned cycle;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // device under test
  fbp_axi_w_req_t axi_req;
  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bready;
  fbp_axi_w_rsp_t axi_rsp;
  logic table_valid;
  logic table_ready;
  fbp_table_flit_t table_flit;
  logic [REPLICAS-1:0] fence_ack;
  logic sel_write_valid;
  patch_t sel_write_patch;
  profile_t sel_write_profile;
  phase_t sel_write_phase;
  round_t sel_write_round;
  logic sel_write_ok;
  logic sel_write_done;
  logic [PATCHES-1:0] pending_valid;
  profile_t [PATCHES-1:0] pending_profile;
  phase_t [PATCHES-1:0] pending_phase;
  round_t [PATCHES-1:0] pending_round;
  logic [PATCHES-1:0] select_taken;
  logic [PATCHES-1:0] active_valid;
  profile_t [PATCHES-1:0] active_profile;
  logic [PROFILES-1:0] slot_busy;
  fbp_slot_state_e [PROFILES-1:0] slot_state;
  logic [3:0] error_code;
  profile_t error_slot;
  logic [PROFILES-1:0][PHASE_W:0] slot_phases;

  always_comb begin
    axi_req.awvalid = awvalid;
    axi_req.awid = awid;
    axi_req.awaddr = awaddr;
    axi_req.awlen = awlen;
    axi_req.awsize = awsize;
    axi_req.awburst = awburst;
    axi_req.wvalid = wvalid;
    axi_req.wdata = wdata;
    axi_req.wstrb = wstrb;
    axi_req.wlast = wlast;
    axi_req.bready = bready;
  end

  fbp_sched_store #(
      .CFG(CFG)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .axi_req_i          (axi_req),
      .axi_rsp_o          (axi_rsp),
      .table_valid_o      (table_valid),
      .table_ready_i      (table_ready),
      .table_flit_o       (table_flit),
      .fence_ack_i        (fence_ack),
      .sel_write_valid_i  (sel_write_valid),
      .sel_write_patch_i  (sel_write_patch),
      .sel_write_profile_i(sel_write_profile),
      .sel_write_phase_i  (sel_write_phase),
      .sel_write_round_i  (sel_write_round),
      .sel_write_ok_o     (sel_write_ok),
      .sel_write_done_o   (sel_write_done),
      .pending_valid_o    (pending_valid),
      .pending_profile_o  (pending_profile),
      .pending_phase_o    (pending_phase),
      .pending_round_o    (pending_round),
      .select_taken_i     (select_taken),
      .active_valid_i     (active_valid),
      .active_profile_i   (active_profile),
      .slot_busy_i        (slot_busy),
      .slot_state_o       (slot_state),
      .error_code_o       (error_code),
      .error_slot_o       (error_slot),
      .slot_phases_o      (slot_phases)
  );

  // stimulus knobs
  int unsigned aw_valid_pct;
  int unsigned w_valid_pct;
  int unsigned bready_pct;
  int unsigned tready_pct;
  int unsigned ack_delay_max;
  int late_replica;
  int unsigned late_delay;
  bit aw_at_release;

  // queues shared by the drivers, the monitors and the model
  axi_burst aw_queue[$];
  axi_burst w_queue[$];
  int unsigned w_beat;
  expected_b_t expected_b[$];
  fbp_table_flit_t expected_flits[$];
  fbp_table_flit_t received_flits[$];
  int unsigned acks_outstanding;
  int unsigned ack_timer[REPLICAS];
  int unsigned fences_seen;
  int unsigned codes_seen[7];
  int unsigned fences_acked;
  int unsigned fences_expected;
  int unsigned bursts_checked;
  int unsigned flits_checked;
  logic [1:0] last_b_resp;
  int unsigned b_count;

  // model state
  fbp_slot_state_e slot_state_m[PROFILES];
  int unsigned error_code_m;
  int unsigned error_slot_m;
  selection_t pending_m[PATCHES];
  logic [AXI_ID_W-1:0] next_id;

  // coverage of the race between a selection and a table write
  int unsigned race_same_cycle;
  int unsigned race_sel_won;
  int unsigned race_burst_won;

  // AW driver
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // an address may be offered in the first cycle after reset
      if (aw_at_release && aw_queue.size() > 0) begin
        awvalid <= 1'b1;
        awid <= aw_queue[0].id;
        awaddr <= aw_queue[0].addr;
        awlen <= aw_queue[0].len;
        awsize <= aw_queue[0].size;
        awburst <= aw_queue[0].burst;
      end else begin
        awvalid <= 1'b0;
      end
    end else begin
      if (awvalid && axi_rsp.awready) begin
        void'(aw_queue.pop_front());
      end
      if (!(awvalid && !axi_rsp.awready)) begin
        if (aw_queue.size() > 0 && chance(aw_valid_pct)) begin
          awvalid <= 1'b1;
          awid <= aw_queue[0].id;
          awaddr <= aw_queue[0].addr;
          awlen <= aw_queue[0].len;
          awsize <= aw_queue[0].size;
          awburst <= aw_queue[0].burst;
        end else begin
          awvalid <= 1'b0;
          awaddr  <= 32'(rnd64());
        end
      end
    end
  end

  // W driver, beats may run ahead of their address
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      wvalid <= 1'b0;
      w_beat = 0;
    end else begin
      if (wvalid && axi_rsp.wready) begin
        if (w_beat == int'(w_queue[0].len)) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (!(wvalid && !axi_rsp.wready)) begin
        if (w_queue.size() > 0 && chance(w_valid_pct)) begin
          wvalid <= 1'b1;
          wdata  <= w_queue[0].data[w_beat];
          wstrb  <= w_queue[0].strb[w_beat];
          wlast  <= w_beat == int'(w_queue[0].len);
        end else begin
          wvalid <= 1'b0;
          wdata  <= rnd64();
        end
      end
    end
  end

  // B monitor
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bready <= 1'b0;
    end else begin
      if (axi_rsp.bvalid && bready) begin
        expected_b_t head;
        if (expected_b.size() == 0) begin
          $fatal(1, "unexpected B response id %0d resp %0d", axi_rsp.bid, axi_rsp.bresp);
        end
        head = expected_b.pop_front();
        if (axi_rsp.bid != head.id) begin
          $fatal(1, "B id %0d, expected %0d", axi_rsp.bid, head.id);
        end
        if (!head.any_resp && axi_rsp.bresp != head.resp) begin
          $fatal(1, "B resp %0d for id %0d, expected %0d", axi_rsp.bresp, head.id, head.resp);
        end
        if (head.activation && fences_acked < head.fence) begin
          $fatal(1, "activation answered before every replica acknowledged fence %0d", head.fence);
        end
        last_b_resp = axi_rsp.bresp;
        b_count++;
        bursts_checked++;
      end
      bready <= chance(bready_pct);
    end
  end

  // table flit monitor and replica fence acknowledges
  function automatic void match_flits();
    while (expected_flits.size() > 0 && received_flits.size() > 0) begin
      fbp_table_flit_t want;
      fbp_table_flit_t got;
      want = expected_flits.pop_front();
      got  = received_flits.pop_front();
      if (got != want) begin
        $fatal(
            1,
            "table flit kind %0d slot %0d phase %0d index %0d data %h, expected %0d %0d %0d %0d %h",
            got.kind, got.profile, got.phase, got.index, got.data, want.kind, want.profile,
            want.phase, want.index, want.data);
      end
      flits_checked++;
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      table_ready <= 1'b0;
      fence_ack   <= '0;
      for (int r = 0; r < REPLICAS; r++) begin
        ack_timer[r] = 0;
      end
      acks_outstanding = 0;
    end else begin
      fence_ack <= '0;
      for (int r = 0; r < REPLICAS; r++) begin
        if (ack_timer[r] != 0) begin
          ack_timer[r]--;
          if (ack_timer[r] == 0) begin
            fence_ack[r] <= 1'b1;
            acks_outstanding--;
            if (acks_outstanding == 0) begin
              fences_acked++;
            end
          end
        end
      end
      if (table_valid && table_ready) begin
        received_flits.push_back(table_flit);
        if (table_flit.kind == TABLE_FENCE) begin
          if (acks_outstanding != 0) begin
            $fatal(1, "fence sent while %0d acknowledges are missing", acks_outstanding);
          end
          fences_seen++;
          acks_outstanding = REPLICAS;
          for (int r = 0; r < REPLICAS; r++) begin
            ack_timer[r] = r == late_replica ? late_delay : rnd_range(1, ack_delay_max);
          end
        end
        match_flits();
      end
      table_ready <= chance(tready_pct);
    end
  end

  // cycles from the start of a scan to its end, sampled from the design only to report them
  int unsigned scan_cycles;
  int unsigned scan_count;

  always @(posedge clk_i) begin
    if (rst_ni && dut.check_start) begin
      scan_count = 0;
    end else if (rst_ni && dut.check_busy) begin
      scan_count++;
      if (dut.check_done) begin
        scan_cycles = scan_count;
      end
    end
  end

  // race coverage, sampled from the design only to count meetings
  always @(posedge clk_i) begin
    if (rst_ni && dut.burst_start && dut.start_ok && sel_write_valid &&
        dut.hold_slot_q == sel_write_profile) begin
      race_same_cycle++;
    end
  end

  // model of the profile port
  function automatic bit model_in_use(int unsigned slot);
    if (slot_busy[slot]) begin
      return 1;
    end
    for (int p = 0; p < PATCHES; p++) begin
      if (pending_m[p].valid && 32'(pending_m[p].profile) == slot) begin
        return 1;
      end
      if (active_valid[p] && 32'(active_profile[p]) == slot) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit model_refused(axi_burst b);
    int unsigned kind;
    int unsigned phase;
    int unsigned index;
    kind  = 32'(b.addr[16:14]);
    phase = 32'(b.addr[19:17]);
    index = 32'(b.addr[13:3]);
    if (b.addr[31:22] != 0 || b.addr[2:0] != 0) begin
      return 1;
    end
    if (b.size != 3'd3 || b.burst != 2'b01) begin
      return 1;
    end
    if (kind == 6) begin
      return 1;
    end
    if ((kind == KIND_SLOT_HEADER || kind == KIND_ACTIVATE) && phase != 7) begin
      return 1;
    end
    if (kind != KIND_SLOT_HEADER && kind != KIND_ACTIVATE && phase >= PHASES) begin
      return 1;
    end
    return index + 32'(b.len) >= table_words(kind);
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < PROFILES; s++) begin
      slot_state_m[s] = SLOT_EMPTY;
      slot_header_written[s] = 0;
      for (int p = 0; p < PHASES; p++) begin
        phase_header_written[s][p] = 0;
      end
    end
    for (int p = 0; p < PATCHES; p++) begin
      pending_m[p].valid = 0;
    end
    error_code_m = 0;
    error_slot_m = 0;
  endfunction

  function automatic fbp_table_flit_t flit_of(int unsigned kind, int unsigned slot,
                                              int unsigned phase, int unsigned index,
                                              logic [63:0] data);
    fbp_table_flit_t flit;
    flit.kind = fbp_table_kind_e'(kind);
    flit.profile = profile_t'(slot);
    flit.phase = phase_t'(phase);
    flit.index = TABLE_INDEX_W'(index);
    flit.data = data;
    return flit;
  endfunction

  // applies a burst to the model in burst order and queues what the design must show
  function automatic void model_burst(axi_burst b);
    expected_b_t response;
    int unsigned slot;
    int unsigned phase;
    int unsigned kind;
    int unsigned index;
    slot = 32'(b.addr[21:20]);
    phase = 32'(b.addr[19:17]);
    kind = 32'(b.addr[16:14]);
    index = 32'(b.addr[13:3]);
    response.id = b.id;
    response.resp = AXI_RESP_OKAY;
    response.activation = 0;
    response.fence = 0;
    response.any_resp = 0;
    if (model_refused(b) || model_in_use(slot)) begin
      response.resp = AXI_RESP_SLVERR;
    end else begin
      for (int i = 0; i <= int'(b.len); i++) begin
        if (b.strb[i] != 8'hff) begin
          response.resp = AXI_RESP_SLVERR;
        end else if (kind == KIND_ACTIVATE) begin
          if (b.data[i][0]) begin
            int unsigned code;
            code = model_check(slot);
            codes_seen[code]++;
            expected_flits.push_back(flit_of(32'(TABLE_FENCE), slot, 7, 0, '0));
            response.activation = 1;
            fences_expected++;
            response.fence = fences_expected;
            slot_state_m[slot] = code == 0 ? SLOT_ACTIVE : SLOT_LOADING;
            error_code_m = code;
            error_slot_m = slot;
            if (code != 0) response.resp = AXI_RESP_SLVERR;
          end else begin
            slot_state_m[slot] = SLOT_EMPTY;
            slot_header_written[slot] = 0;
            for (int p = 0; p < PHASES; p++) begin
              phase_header_written[slot][p] = 0;
            end
          end
        end else begin
          store[word_addr(slot, phase, kind, index+i)] = b.data[i];
          if (kind == KIND_SLOT_HEADER) begin
            slot_header_written[slot] = 1;
          end
          if (kind == KIND_PHASE_HEADER) begin
            phase_header_written[slot][phase] = 1;
          end
          // words of beat 7 are taken and go no further
          if (!(kind == KIND_BEATS && index + i >= BEAT_TABLE_WORDS)) begin
            expected_flits.push_back(flit_of(kind, slot, phase, index + i, b.data[i]));
          end
          slot_state_m[slot] = SLOT_LOADING;
        end
      end
    end
    expected_b.push_back(response);
    match_flits();
  endfunction

  // burst builders
  typedef enum int {
    DATA_GOLD,
    DATA_RANDOM,
    DATA_ZERO
  } data_mode_e;

  function automatic axi_burst make_burst(int unsigned slot, int unsigned phase, int unsigned kind,
                                          int unsigned index, int unsigned beats, data_mode_e mode);
    axi_burst b;
    b = new;
    b.id = next_id;
    next_id = next_id + 1'b1;
    b.addr = word_addr(slot, table_phase(kind, phase), kind, index) << 3;
    b.len = 8'(beats - 1);
    b.size = 3'd3;
    b.burst = 2'b01;
    for (int i = 0; i < int'(beats); i++) begin
      logic [63:0] word;
      case (mode)
        DATA_GOLD: word = gold[word_addr(slot, table_phase(kind, phase), kind, index+i)];
        DATA_RANDOM: word = rnd64();
        default: word = '0;
      endcase
      b.data.push_back(word);
      b.strb.push_back(8'hff);
    end
    return b;
  endfunction

  function automatic axi_burst make_activate(int unsigned slot, bit value);
    axi_burst b;
    b = make_burst(slot, 7, KIND_ACTIVATE, 0, 1, DATA_ZERO);
    // reserved bits set, only bit 0 counts
    b.data[0] = rnd64() & 64'hffff_0000_0000_0000;
    b.data[0][0] = value;
    return b;
  endfunction

  task automatic send(axi_burst b);
    model_burst(b);
    aw_queue.push_back(b);
    w_queue.push_back(b);
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  // waits until every queued burst was answered and every flit seen, then compares the state
  task automatic wait_quiet(string where);
    int unsigned waited;
    waited = 0;
    while (aw_queue.size() != 0 || w_queue.size() != 0 || expected_b.size() != 0 ||
           expected_flits.size() != 0 || received_flits.size() != 0 || acks_outstanding != 0 ||
           table_valid) begin
      @(posedge clk_i);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        $fatal(1, "%s: no quiet after %0d cycles (aw %0d w %0d b %0d flits %0d/%0d acks %0d)",
               where, waited, aw_queue.size(), w_queue.size(), expected_b.size(),
               expected_flits.size(), received_flits.size(), acks_outstanding);
      end
    end
    wait_cycles(3);
    check_state(where);
  endtask

  task automatic check_state(string where);
    for (int s = 0; s < PROFILES; s++) begin
      logic [3:0] phases_m;
      if (slot_state[s] != slot_state_m[s]) begin
        $fatal(1, "%s: slot %0d state %s, expected %s", where, s, slot_state[s].name(),
               slot_state_m[s].name());
      end

      // phase count of the last slot header, zero once the slot is emptied
      phases_m = slot_header_written[s] ? store[word_addr(s, 7, KIND_SLOT_HEADER, 0)][3:0] : '0;
      if (slot_phases[s] != phases_m) begin
        $fatal(1, "%s: slot %0d phase count %0d, expected %0d", where, s, slot_phases[s], phases_m);
      end
    end
    if (error_code != 4'(error_code_m) || error_slot != profile_t'(error_slot_m)) begin
      $fatal(1, "%s: error code %0d slot %0d, expected %0d slot %0d", where, error_code,
             error_slot, error_code_m, error_slot_m);
    end
    for (int p = 0; p < PATCHES; p++) begin
      if (pending_valid[p] != pending_m[p].valid) begin
        $fatal(1, "%s: patch %0d pending %0d, expected %0d", where, p, pending_valid[p],
               pending_m[p].valid);
      end
      if (pending_m[p].valid && (pending_profile[p] != pending_m[p].profile ||
                                 pending_phase[p] != pending_m[p].phase ||
                                 pending_round[p] != pending_m[p].round)) begin
        $fatal(1, "%s: patch %0d pending selection differs", where, p);
      end
    end
    if (axi_rsp.bvalid) begin
      $fatal(1, "%s: B response without a burst", where);
    end
  endtask

  // selection write through the register unit's port, checked against the model
  task automatic select(int unsigned patch, int unsigned slot, int unsigned phase,
                        int unsigned round);
    bit want_ok;
    want_ok = patch < PATCHES && slot_state_m[slot] == SLOT_ACTIVE;
    sel_write_valid   <= 1'b1;
    sel_write_patch   <= patch_t'(patch);
    sel_write_profile <= profile_t'(slot);
    sel_write_phase   <= phase_t'(phase);
    sel_write_round   <= round_t'(round);
    @(posedge clk_i);
    sel_write_valid <= 1'b0;
    @(posedge clk_i);
    if (!sel_write_done || sel_write_ok != want_ok) begin
      $fatal(1, "selection of slot %0d for patch %0d: done %0d ok %0d, expected ok %0d", slot,
             patch, sel_write_done, sel_write_ok, want_ok);
    end
    if (want_ok) begin
      pending_m[patch].valid   = 1;
      pending_m[patch].profile = profile_t'(slot);
      pending_m[patch].phase   = phase_t'(phase);
      pending_m[patch].round   = round_t'(round);
    end
    @(posedge clk_i);
    if (sel_write_done) begin
      $fatal(1, "selection done held for more than a cycle");
    end
  endtask

  task automatic take(int unsigned patch);
    select_taken[patch] <= 1'b1;
    @(posedge clk_i);
    select_taken[patch] <= 1'b0;
    pending_m[patch].valid = 0;
    wait_cycles(2);
  endtask

  task automatic release_all_selections();
    for (int p = 0; p < PATCHES; p++) begin
      if (pending_m[p].valid) begin
        take(p);
      end
    end
    active_valid <= '0;
    slot_busy <= '0;
    wait_cycles(2);
  endtask

  // writes a whole table from the golden image in bursts of random length
  task automatic load_table(int unsigned slot, int unsigned phase, int unsigned kind);
    int unsigned words;
    int unsigned index;
    words = table_words(kind);
    index = 0;
    while (index < words) begin
      int unsigned beats;
      beats = chance(30) ? rnd_range(1, 4) : rnd_range(1, 256);
      if (beats > words - index) begin
        beats = words - index;
      end
      send(make_burst(slot, phase, kind, index, beats, DATA_GOLD));
      index += beats;
    end
  endtask

  task automatic load_slot(int unsigned slot);
    load_table(slot, 7, KIND_SLOT_HEADER);
    for (int p = 0; p < PHASES; p++) begin
      load_table(slot, p, KIND_PHASE_HEADER);
      load_table(slot, p, KIND_DETECTORS);
      load_table(slot, p, KIND_BEATS);
      load_table(slot, p, KIND_PRIORS);
      load_table(slot, p, KIND_OBSERVABLES);
    end
  endtask

  task automatic activate_expect(int unsigned slot, int unsigned code, string where);
    int unsigned model_code;
    model_code = model_check(slot);
    if (model_code != code) begin
      $fatal(1, "%s: crafted image of slot %0d gives code %0d in the model, meant %0d", where,
             slot, model_code, code);
    end
    send(make_activate(slot, 1'b1));
    wait_quiet(where);
  endtask

  // image words for the crafted checks
  task automatic write_beat(int unsigned slot, int unsigned phase, int unsigned beat,
                            logic [31:0] lanes[LANES]);
    axi_burst b;
    b = make_burst(slot, phase, KIND_BEATS, WORDS_PER_BEAT * beat, WORDS_PER_BEAT, DATA_ZERO);
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      b.data[w] = {lanes[2*w+1], lanes[2*w]};
    end
    send(b);
  endtask

  task automatic write_word(int unsigned slot, int unsigned phase, int unsigned kind,
                            int unsigned index, logic [63:0] word);
    axi_burst b;
    b = make_burst(slot, phase, kind, index, 1, DATA_ZERO);
    b.data[0] = word;
    send(b);
  endtask

  task automatic restore_beat(int unsigned slot, int unsigned phase, int unsigned beat);
    send(make_burst(slot, phase, KIND_BEATS, WORDS_PER_BEAT * beat, WORDS_PER_BEAT, DATA_GOLD));
  endtask

  function automatic void clear_lanes(output logic [31:0] lanes[LANES]);
    for (int l = 0; l < LANES; l++) begin
      lanes[l] = '0;
    end
  endfunction

  // reset, with an address offered in the first cycle after it ends
  task automatic reset_and_offer(string where);
    axi_burst b;
    #2 rst_ni = 1'b0;
    aw_queue.delete();
    w_queue.delete();
    expected_b.delete();
    expected_flits.delete();
    received_flits.delete();
    model_reset();
    wait_cycles(1);
    fences_expected = fences_seen;
    fences_acked = fences_seen;
    select_taken <= '0;
    sel_write_valid <= 1'b0;
    wait_cycles(4);
    b = make_burst(0, 2, KIND_PRIORS, 5, 3, DATA_GOLD);
    send(b);
    @(negedge clk_i);
    aw_at_release = 1;
    @(posedge clk_i);
    rst_ni <= 1'b1;
    @(negedge clk_i);
    aw_at_release = 0;
    if (!awvalid || !rst_ni) begin
      $fatal(1, "%s: no address in the first cycle after reset", where);
    end
    wait_quiet(where);
  endtask

  // tests
  task automatic test_load_all();
    int unsigned zeros [PHASES];
    int unsigned checks[PHASES];
    int unsigned dets  [PHASES];
    int unsigned mechs [PHASES];
    int unsigned beats [PHASES];
    for (int p = 0; p < PHASES; p++) begin
      zeros[p]  = 0;
      checks[p] = 0;
      dets[p]   = 0;
      mechs[p]  = 0;
      beats[p]  = 0;
    end
    // slot 1 has fixed counts and no split checks for the crafted checks
    checks[0] = 100;
    dets[0]   = 40;
    mechs[0]  = 288;
    beats[0]  = 2;
    checks[1] = 288;
    dets[1]   = 96;
    mechs[1]  = 160;
    beats[1]  = 1;
    checks[2] = 50;
    dets[2]   = 20;
    mechs[2]  = 200;
    beats[2]  = 3;
    for (int s = 0; s < PROFILES; s++) begin
      if (s == 1) begin
        gen_image(s, 3, checks, dets, mechs, beats, 0);
      end else begin
        gen_image(s, 0, zeros, zeros, zeros, zeros);
      end
    end
    for (int s = 0; s < PROFILES; s++) begin
      load_slot(s);
      activate_expect(s, 0, "load_all");
      if (slot_state[s] != SLOT_ACTIVE) begin
        $fatal(1, "slot %0d not active after loading", s);
      end
    end
  endtask

  task automatic test_refused_bursts();
    axi_burst b;
    // address bits above the map and a byte offset
    b = make_burst(0, 0, KIND_PRIORS, 0, 3, DATA_RANDOM);
    b.addr[22] = 1'b1;
    send(b);
    b = make_burst(0, 0, KIND_PRIORS, 0, 2, DATA_RANDOM);
    b.addr[31] = 1'b1;
    send(b);
    b = make_burst(2, 1, KIND_PRIORS, 0, 1, DATA_RANDOM);
    b.addr[2:0] = 3'd4;
    send(b);
    // phase 6, and phases that do not fit the table
    send(make_burst(1, 6, KIND_BEATS, 0, 4, DATA_RANDOM));
    b = make_burst(1, 0, KIND_SLOT_HEADER, 0, 1, DATA_RANDOM);
    b.addr[19:17] = 3'd2;
    send(b);
    send(make_burst(1, 7, KIND_DETECTORS, 0, 1, DATA_RANDOM));
    b = make_activate(3, 1'b1);
    b.addr[19:17] = 3'd0;
    send(b);
    // table 6
    send(make_burst(2, 0, 6, 0, 2, DATA_RANDOM));
    // first word beyond the table, and the last word beyond it
    send(make_burst(0, 3, KIND_PRIORS, 24, 1, DATA_RANDOM));
    send(make_burst(0, 3, KIND_OBSERVABLES, 5, 5, DATA_RANDOM));
    send(make_burst(3, 4, KIND_BEATS, 500, 13, DATA_RANDOM));
    send(make_burst(3, 4, KIND_BEATS, 449, 64, DATA_RANDOM));
    send(make_burst(3, 4, KIND_DETECTORS, 280, 9, DATA_RANDOM));
    send(make_burst(3, 0, KIND_PHASE_HEADER, 0, 2, DATA_RANDOM));
    send(make_burst(3, 7, KIND_ACTIVATE, 0, 2, DATA_RANDOM));
    // size and burst type
    b = make_burst(0, 1, KIND_PRIORS, 0, 4, DATA_RANDOM);
    b.size = 3'd2;
    send(b);
    b = make_burst(0, 1, KIND_PRIORS, 0, 4, DATA_RANDOM);
    b.burst = 2'b00;
    send(b);
    b = make_burst(0, 1, KIND_PRIORS, 0, 4, DATA_RANDOM);
    b.burst = 2'b10;
    send(b);
    b = make_burst(0, 1, KIND_PRIORS, 0, 1, DATA_RANDOM);
    b.burst = 2'b11;
    send(b);
    wait_quiet("refused_bursts");
  endtask

  task automatic test_partial_strobe();
    axi_burst b;
    b = make_burst(2, 1, KIND_PRIORS, 3, 6, DATA_GOLD);
    b.strb[2] = 8'hfe;
    b.strb[4] = 8'h00;
    send(b);
    wait_quiet("partial_strobe");
    b = make_activate(2, 1'b1);
    b.strb[0] = 8'h7f;
    send(b);
    wait_quiet("partial_strobe_activate");
    activate_expect(2, 0, "partial_strobe_reactivate");
  endtask

  task automatic test_selection();
    axi_burst b;
    // a slot that is not active cannot be selected
    send(make_burst(3, 0, KIND_PRIORS, 0, 1, DATA_GOLD));
    wait_quiet("selection_loading");
    select(2, 3, 1, 100);
    select(9, 0, 0, 0);
    select(15, 0, 0, 0);
    activate_expect(3, 0, "selection_reactivate");

    // a pending selection makes the slot in use until the former takes it
    select(3, 0, 4, 1234);
    check_state("selection_pending");
    send(make_burst(0, 2, KIND_BEATS, 64, 16, DATA_RANDOM));
    send(make_activate(0, 1'b1));
    send(make_activate(0, 1'b0));
    send(make_burst(1, 2, KIND_BEATS, 64, 2, DATA_GOLD));
    wait_quiet("selection_pending_refused");
    activate_expect(1, 0, "selection_other_slot");
    if (fences_seen == 0) begin
      $fatal(1, "no fence seen");
    end

    // a newer selection replaces the pending one, also when the former takes it at once
    select_taken[3]   <= 1'b1;
    sel_write_valid   <= 1'b1;
    sel_write_patch   <= 4'd3;
    sel_write_profile <= 2'd2;
    sel_write_phase   <= 3'd1;
    sel_write_round   <= 16'hbeef;
    @(posedge clk_i);
    select_taken[3] <= 1'b0;
    sel_write_valid <= 1'b0;
    @(posedge clk_i);
    if (!sel_write_ok) begin
      $fatal(1, "selection meeting select_taken was refused");
    end
    pending_m[3].valid   = 1;
    pending_m[3].profile = 2'd2;
    pending_m[3].phase   = 3'd1;
    pending_m[3].round   = 16'hbeef;
    wait_cycles(2);
    check_state("selection_replaced");
    send(make_burst(0, 2, KIND_PRIORS, 0, 1, DATA_GOLD));
    wait_quiet("selection_old_slot_free");
    activate_expect(0, 0, "selection_old_slot_reactivate");
    take(3);
    check_state("selection_taken");

    // a taken pulse right after a new write answers the older selection and keeps the new one
    sel_write_valid   <= 1'b1;
    sel_write_patch   <= 4'd4;
    sel_write_profile <= 2'd1;
    sel_write_phase   <= 3'd5;
    sel_write_round   <= 16'd77;
    @(posedge clk_i);
    sel_write_valid <= 1'b0;
    select_taken[4] <= 1'b1;
    @(posedge clk_i);
    select_taken[4] <= 1'b0;
    if (!sel_write_ok) begin
      $fatal(1, "selection before a taken pulse was refused");
    end
    pending_m[4].valid   = 1;
    pending_m[4].profile = 2'd1;
    pending_m[4].phase   = 3'd5;
    pending_m[4].round   = 16'd77;
    wait_cycles(2);
    check_state("selection_after_taken");
    take(4);
    check_state("selection_after_taken_cleared");

    // the active selection of the former
    active_valid[6]   <= 1'b1;
    active_profile[6] <= 2'd2;
    wait_cycles(1);
    send(make_burst(2, 0, KIND_OBSERVABLES, 0, 9, DATA_RANDOM));
    send(make_activate(2, 1'b0));
    wait_quiet("selection_active_refused");
    active_valid <= '0;
    wait_cycles(1);

    // stored work of the window manager
    slot_busy[3] <= 1'b1;
    wait_cycles(1);
    send(make_burst(3, 5, KIND_DETECTORS, 0, 100, DATA_RANDOM));
    b = make_burst(2, 5, KIND_DETECTORS, 0, 3, DATA_GOLD);
    send(b);
    wait_quiet("selection_busy_refused");
    slot_busy <= '0;
    wait_cycles(1);
    activate_expect(2, 0, "selection_busy_other");

    // a slot emptied by writing 0 fails its checks with code 3
    send(make_activate(2, 1'b0));
    wait_quiet("selection_empty");
    select(1, 2, 0, 0);
    activate_expect(2, 3, "selection_empty_activate");
    load_table(2, 7, KIND_SLOT_HEADER);
    for (int p = 0; p < PHASES; p++) begin
      load_table(2, p, KIND_PHASE_HEADER);
    end
    activate_expect(2, 0, "selection_reloaded");
  endtask

  // one valid lane per bank key (mech - 289 back) mod 160 in a beat
  task automatic pair_expect(int unsigned mech, int unsigned back, int unsigned code,
                             string where, int unsigned first_mech = 0);
    logic [31:0] lanes[LANES];
    clear_lanes(lanes);
    lanes[0] = lane_word(first_mech, 0, 1, 0, 1, 0);
    lanes[1] = lane_word(mech, back, 0, 0, 1, 0);
    write_beat(1, 0, 0, lanes);
    activate_expect(1, code, where);
  endtask

  task automatic test_bank_collision();
    logic [31:0] lanes[LANES];

    // pairs with lane 0 (mech 0 unless given, back 0), alone in phase 0 so that no other check
    // holds their detector; lanes of phase 0 read phases 0, 2, 1, 0, 2, 1 and 0 for back 0 to 6
    clear_lanes(lanes);
    write_beat(1, 0, 1, lanes);
    pair_expect(160, 0, 1, "bank_mech_160");
    pair_expect(129, 1, 1, "bank_back_1");
    pair_expect(128, 0, 0, "bank_mech_128");
    pair_expect(33, 1, 0, "bank_back_33");
    pair_expect(159, 0, 0, "bank_mech_159");
    pair_expect(161, 0, 0, "bank_mech_161");

    // every lookback, with the keys beside it, and key 159 against mech 159 at back 0, whose
    // difference wraps
    for (int back = 1; back <= MAX_LOOKBACK; back++) begin
      int unsigned mech;
      mech = key_mech(0, back);
      pair_expect(mech, back, 1, $sformatf("bank_back_%0d", back));
      pair_expect(mech + 1, back, 0, $sformatf("bank_back_%0d_above", back));
      if (mech > 0) begin
        pair_expect(mech - 1, back, 0, $sformatf("bank_back_%0d_below", back));
      end
      mech = key_mech(159, back);
      pair_expect(mech, back, 1, $sformatf("bank_back_%0d_wrap", back), 159);
      pair_expect(mech + 1, back, 0, $sformatf("bank_back_%0d_wrap_above", back), 159);
    end
    pair_expect(227, 3, 1, "bank_back_3_high");

    // mech values past the mechanisms keep their key, so the bank code wins over the range code
    pair_expect(320, 0, 1, "bank_mech_320");
    pair_expect(480, 0, 1, "bank_mech_480");
    pair_expect(481, 0, 2, "bank_mech_481");
    restore_beat(1, 0, 0);
    restore_beat(1, 0, 1);

    // full beats of 128 lanes, checks of twelve lanes with a detector each, over keys 0 to 127
    // and over keys 0 to 63 with 96 to 159, and collisions between the last lanes
    clear_lanes(lanes);
    write_beat(1, 2, 0, lanes);
    write_beat(1, 2, 1, lanes);
    for (int l = 0; l < LANES; l++) begin
      lanes[l] = lane_word(l, 0, l % 12 == 0, 0, 1, l / 12);
    end
    write_beat(1, 2, 2, lanes);
    activate_expect(1, 0, "bank_full_beat");
    lanes[127] = lane_word(key_mech(127, 6) + BANK_COUNT, 6, 0, 0, 1, 10);
    write_beat(1, 2, 2, lanes);
    activate_expect(1, 2, "bank_full_beat_mech");
    lanes[127] = lane_word(126, 0, 0, 0, 1, 10);
    write_beat(1, 2, 2, lanes);
    activate_expect(1, 1, "bank_full_beat_collision");
    for (int l = 0; l < LANES; l++) begin
      lanes[l] = lane_word(l < 64 ? l : l + 32, 0, l % 12 == 0, 0, 1, l / 12);
    end
    write_beat(1, 2, 2, lanes);
    activate_expect(1, 0, "bank_full_beat_high");
    lanes[126] = lane_word(key_mech(159, 2), 2, 0, 0, 1, 10);
    write_beat(1, 2, 2, lanes);
    activate_expect(1, 1, "bank_full_beat_high_collision");
    restore_beat(1, 2, 0);
    restore_beat(1, 2, 1);
    restore_beat(1, 2, 2);
  endtask

  task automatic test_check_codes();
    logic [31:0] lanes[LANES];
    logic [63:0] word;

    // phase 0 holds only the crafted checks, so that no other check holds their detectors
    clear_lanes(lanes);
    write_beat(1, 0, 0, lanes);
    write_beat(1, 0, 1, lanes);

    // mech against the mechanisms of the phase the lane reads
    lanes[0] = lane_word(160, 2, 1, 0, 1, 0);
    write_beat(1, 0, 0, lanes);
    activate_expect(1, 2, "code2_mech");
    lanes[0] = lane_word(159, 2, 1, 0, 1, 0);
    write_beat(1, 0, 0, lanes);
    activate_expect(1, 0, "code2_mech_near");
    lanes[0] = lane_word(160, 1, 1, 0, 1, 0);
    write_beat(1, 0, 0, lanes);
    activate_expect(1, 0, "code2_mech_other_phase");
    // det against the detectors of the lane's own phase
    lanes[0] = lane_word(0, 0, 1, 0, 1, 40);
    write_beat(1, 0, 0, lanes);
    activate_expect(1, 2, "code2_det");
    lanes[0] = lane_word(0, 0, 1, 0, 1, 39);
    write_beat(1, 0, 0, lanes);
    activate_expect(1, 0, "code2_det_near");
    clear_lanes(lanes);
    write_beat(1, 0, 0, lanes);

    // term check against the checks of the phase it reads
    word = '0;
    word[15:0] = term_word(60, 1, 0, 0, 1);
    write_word(1, 0, KIND_DETECTORS, 0, word);
    activate_expect(1, 2, "code2_term");
    word[15:0] = term_word(60, 2, 0, 0, 1);
    write_word(1, 0, KIND_DETECTORS, 0, word);
    activate_expect(1, 0, "code2_term_near");
    // the last word of the last detector counts, the word after it does not
    word = '0;
    word[63:48] = term_word(300, 0, 0, 0, 1);
    write_word(1, 2, KIND_DETECTORS, 59, word);
    activate_expect(1, 2, "code2_term_last");
    write_word(1, 2, KIND_DETECTORS, 59, gold[word_addr(1, 2, KIND_DETECTORS, 59)]);
    write_word(1, 2, KIND_DETECTORS, 60, word);
    activate_expect(1, 0, "code2_term_unused");
    write_word(1, 0, KIND_DETECTORS, 0, gold[word_addr(1, 0, KIND_DETECTORS, 0)]);

    // counts
    word = gold[word_addr(1, 7, KIND_SLOT_HEADER, 0)];
    word[3:0] = 4'd0;
    write_word(1, 7, KIND_SLOT_HEADER, 0, word);
    activate_expect(1, 3, "code3_phases_zero");
    word[3:0] = 4'd7;
    write_word(1, 7, KIND_SLOT_HEADER, 0, word);
    activate_expect(1, 3, "code3_phases_seven");
    write_word(1, 7, KIND_SLOT_HEADER, 0, gold[word_addr(1, 7, KIND_SLOT_HEADER, 0)]);
    write_word(1, 1, KIND_PHASE_HEADER, 0, phase_header_word(288, 96, 160, 0));
    activate_expect(1, 3, "code3_beats_zero");
    write_word(1, 1, KIND_PHASE_HEADER, 0, phase_header_word(288, 96, 160, 8));
    activate_expect(1, 3, "code3_beats_eight");
    write_word(1, 1, KIND_PHASE_HEADER, 0, gold[word_addr(1, 1, KIND_PHASE_HEADER, 0)]);
    // a phase beyond the phase count may hold anything
    write_word(1, 4, KIND_PHASE_HEADER, 0, phase_header_word(0, 0, 0, 0));
    activate_expect(1, 0, "code3_unused_phase");

    // offsets beyond six rounds
    clear_lanes(lanes);
    lanes[0] = lane_word(0, 7, 1, 0, 1, 0);
    write_beat(1, 1, 0, lanes);
    activate_expect(1, 4, "code4_back");
    restore_beat(1, 1, 0);
    word = gold[word_addr(1, 1, KIND_DETECTORS, 7)];
    word[31:16] = term_word(0, 7, 0, 0, 1);
    write_word(1, 1, KIND_DETECTORS, 7, word);
    activate_expect(1, 4, "code4_offset");
    word[31:16] = term_word(0, 7, 0, 0, 0);
    write_word(1, 1, KIND_DETECTORS, 7, word);
    activate_expect(1, 0, "code4_offset_invalid");
    write_word(1, 1, KIND_DETECTORS, 7, gold[word_addr(1, 1, KIND_DETECTORS, 7)]);

    // lane layout
    clear_lanes(lanes);
    lanes[0] = lane_word(0, 0, 1, 0, 1, 0);
    lanes[2] = lane_word(2, 0, 1, 0, 1, 0);
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 5, "code5_gap");
    clear_lanes(lanes);
    lanes[0] = lane_word(0, 0, 0, 0, 1, 0);
    lanes[1] = lane_word(1, 0, 1, 0, 1, 0);
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 5, "code5_lane0");
    clear_lanes(lanes);
    for (int l = 0; l < 13; l++) begin
      lanes[l] = lane_word(l, 0, l == 0, 0, 1, 0);
    end
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 5, "code5_long_check");
    lanes[12] = lane_word(12, 0, 1, 0, 1, 1);
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 0, "code5_twelve");
    clear_lanes(lanes);
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 0, "code5_empty_beat");

    // one detector in two checks of a phase, in one beat and across beats
    clear_lanes(lanes);
    write_beat(1, 0, 0, lanes);
    lanes[0] = lane_word(0, 0, 1, 0, 1, 5);
    lanes[1] = lane_word(1, 0, 1, 0, 1, 5);
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 5, "code5_split_detector");
    lanes[1] = lane_word(1, 0, 1, 0, 1, 6);
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 0, "code5_split_detector_near");
    clear_lanes(lanes);
    lanes[0] = lane_word(0, 0, 1, 0, 1, 5);
    write_beat(1, 0, 0, lanes);
    lanes[0] = lane_word(1, 0, 1, 0, 1, 5);
    write_beat(1, 0, 1, lanes);
    activate_expect(1, 5, "code5_split_detector_beats");
    clear_lanes(lanes);
    write_beat(1, 0, 1, lanes);
    lanes[0] = lane_word(1, 0, 1, 0, 1, 5);
    write_beat(1, 1, 0, lanes);
    activate_expect(1, 0, "code5_detector_other_phase");
    restore_beat(1, 0, 0);
    restore_beat(1, 0, 1);
    restore_beat(1, 1, 0);

    // the lowest code wins when several checks fail
    clear_lanes(lanes);
    lanes[0] = lane_word(0, 0, 0, 0, 1, 0);
    lanes[1] = lane_word(0, 0, 0, 0, 1, 0);
    write_beat(1, 2, 0, lanes);
    activate_expect(1, 1, "codes_lowest");
    restore_beat(1, 2, 0);
    activate_expect(1, 0, "codes_restored");
  endtask

  // phase 2 of slot 1 (3 beats, 20 detectors, 200 mechanisms): ten checks of 12 lanes, then
  // detector 10 from lane 120 to the end of beat 0 and on into lanes 0 to tail - 1 of beat 1,
  // then detector 11 of 12 lanes
  task automatic write_split(int unsigned tail, logic [7:0] continued);
    logic [31:0] lanes[LANES];
    clear_lanes(lanes);
    for (int l = 0; l < LANES; l++) begin
      lanes[l] = lane_word(l, 0, l % 12 == 0, 0, 1, l / 12);
    end
    write_beat(1, 2, 0, lanes);
    clear_lanes(lanes);
    for (int l = 0; l < int'(tail); l++) begin
      lanes[l] = lane_word(l, 0, 0, 0, 1, 10);
    end
    for (int l = 0; l < 12; l++) begin
      lanes[tail+l] = lane_word(tail + l, 0, l == 0, 0, 1, 11);
    end
    write_beat(1, 2, 1, lanes);
    clear_lanes(lanes);
    write_beat(1, 2, 2, lanes);
    write_word(1, 2, KIND_PHASE_HEADER, 0, phase_header_word(50, 20, 200, 3, continued));
  endtask

  task automatic restore_phase(int unsigned slot, int unsigned phase);
    write_word(slot, phase, KIND_PHASE_HEADER, 0, gold[word_addr(slot, phase, KIND_PHASE_HEADER, 0)]);
    for (int beat = 0; beat < int'(IMAGE_BEAT_COUNT); beat++) begin
      restore_beat(slot, phase, beat);
    end
  endtask

  task automatic test_split_checks();
    logic [31:0] lanes[LANES];

    // a check over two beats, its second part reusing the banks of the first
    write_split(3, 8'b0000_0001);
    activate_expect(1, 0, "split");
    write_split(4, 8'b0000_0001);
    activate_expect(1, 0, "split_twelve_lanes");
    write_split(5, 8'b0000_0001);
    activate_expect(1, 5, "split_thirteen_lanes");

    // flags on the last beat or past it, and a split without its flag
    write_split(3, 8'b0000_0101);
    activate_expect(1, 5, "split_flag_last_beat");
    write_split(3, 8'b0001_0001);
    activate_expect(1, 5, "split_flag_past_beats");
    write_split(3, 8'b0000_0000);
    activate_expect(1, 5, "split_without_flag");
    write_split(3, 8'b0000_0010);
    activate_expect(1, 5, "split_flag_on_second_beat");

    // a continued beat that is not full
    write_split(3, 8'b0000_0001);
    clear_lanes(lanes);
    for (int l = 0; l < LANES - 1; l++) begin
      lanes[l] = lane_word(l, 0, l % 12 == 0, 0, 1, l / 12);
    end
    write_beat(1, 2, 0, lanes);
    activate_expect(1, 5, "split_beat_not_full");

    // lane 0 of the beat after a continued beat: first set, another detector, invalid
    write_split(3, 8'b0000_0001);
    clear_lanes(lanes);
    lanes[0] = lane_word(0, 0, 1, 0, 1, 12);
    for (int l = 0; l < 12; l++) begin
      lanes[1+l] = lane_word(1 + l, 0, l == 0, 0, 1, 11);
    end
    write_beat(1, 2, 1, lanes);
    activate_expect(1, 5, "split_lane0_first");
    lanes[0] = lane_word(0, 0, 0, 0, 1, 12);
    write_beat(1, 2, 1, lanes);
    activate_expect(1, 5, "split_lane0_other_detector");
    lanes[0] = lane_word(0, 0, 0, 0, 1, 10);
    write_beat(1, 2, 1, lanes);
    activate_expect(1, 0, "split_lane0_near");
    clear_lanes(lanes);
    write_beat(1, 2, 1, lanes);
    activate_expect(1, 5, "split_lane0_invalid");
    restore_phase(1, 2);
    activate_expect(1, 0, "split_restored");
  endtask

  // a phase at every limit passes, one more check, detector, mechanism or lane fails with code 6;
  // eight edges on one bank need eight beats, so they fail with code 3 in eight beats and code 1
  // in seven
  task automatic test_limits();
    logic [31:0] lanes[LANES];
    logic [63:0] header;

    gen_limit_image(3, 2);
    load_slot(3);
    activate_expect(3, 0, "limits");
    $display("scan of the limit image: %0d cycles", scan_cycles);
    if (slot_state[3] != SLOT_ACTIVE) begin
      $fatal(1, "limits: slot 3 not active");
    end
    header = gold[word_addr(3, 1, KIND_PHASE_HEADER, 0)];
    write_word(3, 1, KIND_PHASE_HEADER, 0, {header[63:16], 16'(LIMIT_CHECKS + 1)});
    activate_expect(3, 6, "limit_checks");
    write_word(3, 1, KIND_PHASE_HEADER, 0, {header[63:32], 16'(LIMIT_DETS + 1), header[15:0]});
    activate_expect(3, 6, "limit_detectors");
    write_word(3, 1, KIND_PHASE_HEADER, 0, {header[63:48], 16'(LIMIT_MECHS + 1), header[31:0]});
    activate_expect(3, 6, "limit_mechanisms");
    write_word(3, 1, KIND_PHASE_HEADER, 0, {header[63:56], 8'(LIMIT_BEATS + 1), header[47:0]});
    activate_expect(3, 3, "limit_beats");
    write_word(3, 1, KIND_PHASE_HEADER, 0, header);

    // detector 95 takes a tenth lane, lane 96 of the last beat
    for (int l = 0; l < LANES; l++) begin
      logic [63:0] word;
      word = gold[word_addr(3, 0, KIND_BEATS, WORDS_PER_BEAT * 6 + l / 2)];
      lanes[l] = l % 2 == 1 ? word[63:32] : word[31:0];
    end
    lanes[96] = lane_word(96, 0, 0, 0, 1, 95);
    write_beat(3, 0, 6, lanes);
    activate_expect(3, 6, "limit_lanes");
    restore_beat(3, 0, 6);
    activate_expect(3, 0, "limits_restored");

    // bank load of eight, key 0 at back 0 and 1, the eighth edge in beat 6 or in beat 7
    for (int beat = 0; beat < int'(IMAGE_BEAT_COUNT); beat++) begin
      clear_lanes(lanes);
      lanes[0] = lane_word(beat % 2 == 0 ? 0 : key_mech(0, 1), beat % 2, 1, 0, 1, beat);
      if (beat == LIMIT_BEATS - 1) begin
        lanes[1] = lane_word(160, 0, 1, 0, 1, beat + 1);
      end
      write_beat(1, 2, beat, lanes);
    end
    write_word(1, 2, KIND_PHASE_HEADER, 0, phase_header_word(50, 20, 200, 7));
    activate_expect(1, 1, "bank_load_seven_beats");
    clear_lanes(lanes);
    lanes[0] = lane_word(key_mech(0, 1), 1, 1, 0, 1, 6);
    write_beat(1, 2, 6, lanes);
    lanes[0] = lane_word(160, 0, 1, 0, 1, 7);
    write_beat(1, 2, 7, lanes);
    activate_expect(1, 0, "bank_load_seven_of_eight_beats");
    write_word(1, 2, KIND_PHASE_HEADER, 0, phase_header_word(50, 20, 200, 8));
    activate_expect(1, 3, "bank_load_eight_beats");
    restore_phase(1, 2);
    activate_expect(1, 0, "bank_load_restored");
  endtask

  // a stored profile image, one word a line as a byte address and the word in hex, loaded into
  // the given slot whatever slot it was written for; the activate word is left to the caller
  task automatic load_image_file(string option, int unsigned slot);
    string path;
    string line;
    int fd;
    int unsigned words;
    if (!$value$plusargs({option, "=%s"}, path)) begin
      $fatal(1, "no +%s given", option);
    end
    for (int unsigned word = 0; word < (1 << 17); word++) begin
      gold[(slot << 17) | word] = '0;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    words = 0;
    while ($fgets(line, fd) != 0) begin
      logic [31:0] addr;
      logic [63:0] data;
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      if ($sscanf(line, "%h %h", addr, data) != 2 || addr[2:0] != 0 || addr[31:22] != 0) begin
        $fatal(1, "%s: bad line '%s'", path, line);
      end
      if (addr[16:14] != 3'(KIND_ACTIVATE)) begin
        gold[(slot << 17) | 32'(addr[19:3])] = data;
        words++;
      end
    end
    $fclose(fd);
    if (words == 0) begin
      $fatal(1, "%s holds no image word", path);
    end
    $display("%s: %0d words", path, words);
    load_slot(slot);
  endtask

  // the 12x18 honeycomb profile as compiled for eight beats a slice (code 3) and for seven
  task automatic test_profiles();
    load_image_file("image_eight_beats", 3);
    activate_expect(3, 3, "honeycomb_eight_beats");
    $display("scan of the eight-beat image: %0d cycles", scan_cycles);
    load_image_file("image_seven_beats", 3);
    activate_expect(3, 0, "honeycomb_seven_beats");
    $display("scan of the seven-beat image: %0d cycles", scan_cycles);
    if (slot_state[3] != SLOT_ACTIVE) begin
      $fatal(1, "profiles: slot 3 not active");
    end
  endtask

  task automatic test_late_ack();
    int unsigned waited;
    // later than the longest scan, so that only the acknowledge holds the response
    late_replica = REPLICAS - 1;
    late_delay   = 4000;
    send(make_burst(3, 0, KIND_PRIORS, 0, 24, DATA_GOLD));
    send(make_activate(3, 1'b1));
    send(make_burst(0, 1, KIND_PRIORS, 0, 8, DATA_GOLD));
    send(make_burst(3, 0, KIND_PRIORS, 0, 1, DATA_GOLD));
    waited = 0;
    while (acks_outstanding == 0) begin
      @(posedge clk_i);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        $fatal(1, "late_ack: no fence");
      end
    end
    wait_cycles(3600);
    if (slot_state[3] != SLOT_CHECKING || acks_outstanding != 1 || expected_b.size() != 3 ||
        !dut.scan_done_q) begin
      $fatal(1, "late_ack: state %s, %0d acknowledges missing, %0d responses due, scan done %0d",
             slot_state[3].name(), acks_outstanding, expected_b.size(), dut.scan_done_q);
    end
    wait_quiet("late_ack");
    activate_expect(3, 0, "late_ack_reactivate");
    late_replica = -1;
  endtask

  // a selection and a table write of one slot, the selection offered at several distances
  task automatic test_race();
    aw_valid_pct = 100;
    w_valid_pct  = 100;
    bready_pct   = 100;
    for (int offset = 0; offset < 8; offset++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        axi_burst b;
        expected_b_t response;
        bit sel_ok;
        int unsigned len;
        int unsigned waited;
        len = repeat_index == 0 ? 1 : 3;
        b = make_burst(0, 3, KIND_PRIORS, 10, len, DATA_GOLD);
        response.id = b.id;
        response.resp = AXI_RESP_OKAY;
        response.activation = 0;
        response.fence = 0;
        response.any_resp = 1;
        expected_b.push_back(response);
        b_count = 0;
        aw_queue.push_back(b);
        w_queue.push_back(b);
        wait_cycles(offset);
        sel_write_valid   <= 1'b1;
        sel_write_patch   <= 4'd5;
        sel_write_profile <= 2'd0;
        sel_write_phase   <= 3'd2;
        sel_write_round   <= 16'(offset);
        @(posedge clk_i);
        sel_write_valid <= 1'b0;
        @(posedge clk_i);
        sel_ok = sel_write_ok;
        waited = 0;
        while (b_count == 0) begin
          @(posedge clk_i);
          waited++;
          if (waited > QUIET_TIMEOUT) begin
            $fatal(1, "race at offset %0d: no write response", offset);
          end
        end
        if (sel_ok == (last_b_resp == AXI_RESP_OKAY)) begin
          $fatal(1, "race at offset %0d: selection ok %0d and write response %0d", offset, sel_ok,
                 last_b_resp);
        end
        if (sel_ok) begin
          race_sel_won++;
          pending_m[5].valid   = 1;
          pending_m[5].profile = 2'd0;
          pending_m[5].phase   = 3'd2;
          pending_m[5].round   = 16'(offset);
        end else begin
          race_burst_won++;
          for (int i = 0; i < int'(len); i++) begin
            store[word_addr(0, 3, KIND_PRIORS, 10+i)] = b.data[i];
            expected_flits.push_back(flit_of(KIND_PRIORS, 0, 3, 10 + i, b.data[i]));
          end
          match_flits();
          slot_state_m[0] = SLOT_LOADING;
        end
        wait_quiet("race");
        if (sel_ok) begin
          take(5);
        end else begin
          activate_expect(0, 0, "race_reactivate");
        end
      end
    end
    if (race_same_cycle == 0 || race_sel_won == 0 || race_burst_won == 0) begin
      $fatal(1, "race: same cycle %0d, selection won %0d, write won %0d", race_same_cycle,
             race_sel_won, race_burst_won);
    end
  endtask

  // random bursts with every kind of fault under a random set of slots in use
  function automatic axi_burst random_burst();
    axi_burst b;
    int unsigned slot;
    int unsigned kind;
    int unsigned phase;
    int unsigned words;
    int unsigned index;
    int unsigned beats;
    int unsigned pick;
    slot = rnd_range(0, PROFILES - 1);
    pick = rnd_range(0, 99);
    if (pick < 6) begin
      return make_activate(slot, 1'b1);
    end
    if (pick < 8) begin
      return make_activate(slot, 1'b0);
    end
    kind  = rnd_range(0, 5);
    phase = rnd_range(0, PHASES - 1);
    words = table_words(kind);
    index = rnd_range(0, words - 1);
    beats = chance(70) ? rnd_range(1, 8) : rnd_range(1, 64);
    if (beats > words - index) begin
      beats = words - index;
    end
    b = make_burst(slot, phase, kind, index, beats, chance(80) ? DATA_GOLD : DATA_RANDOM);
    for (int i = 0; i < int'(beats); i++) begin
      if (chance(3)) begin
        b.strb[i] = 8'(rnd64());
      end
    end
    if (pick >= 85) begin
      case (rnd_range(
          0, 8
      ))
        0: b.addr[22+rnd_range(0, 9)] = 1'b1;
        1: b.addr[2:0] = 3'(rnd_range(1, 7));
        2: b.addr[19:17] = 3'd6;
        3: b.addr[16:14] = 3'd6;
        4: b.addr[19:17] = kind == 0 ? 3'(rnd_range(0, 5)) : 3'd7;
        5: b.size = 3'(rnd_range(0, 2));
        6: b.burst = chance(50) ? 2'b00 : 2'b10;
        7: b.addr[13:3] = 11'(words - int'(b.len));
        default: b.addr[13:3] = 11'(rnd_range(words, 2047));
      endcase
    end
    return b;
  endfunction

  task automatic randomize_use();
    release_all_selections();
    for (int p = 0; p < PATCHES; p++) begin
      if (chance(12)) begin
        active_valid[p]   <= 1'b1;
        active_profile[p] <= profile_t'(rnd_range(0, PROFILES - 1));
      end
    end
    for (int s = 0; s < PROFILES; s++) begin
      slot_busy[s] <= chance(12);
    end
    wait_cycles(1);
    for (int i = 0; i < 3; i++) begin
      select(rnd_range(0, PATCHES - 1), rnd_range(0, PROFILES - 1), rnd_range(0, PHASES - 1),
             rnd_range(0, 65535));
    end
    check_state("randomize_use");
  endtask

  task automatic randomize_knobs();
    int unsigned levels[4] = '{20, 60, 90, 100};
    aw_valid_pct = levels[rnd_range(0, 3)];
    w_valid_pct = levels[rnd_range(0, 3)];
    bready_pct = levels[rnd_range(0, 3)];
    tready_pct = levels[rnd_range(0, 3)];
    ack_delay_max = chance(20) ? 300 : 40;
  endtask

  task automatic test_random(int unsigned rounds, int unsigned bursts);
    for (int r = 0; r < rounds; r++) begin
      randomize_knobs();
      randomize_use();
      for (int i = 0; i < int'(bursts); i++) begin
        send(random_burst());
        if (chance(20)) begin
          wait_cycles(rnd_range(1, 50));
        end
      end
      wait_quiet("random");
    end
    release_all_selections();
  endtask

  task automatic reload_all(string where);
    randomize_knobs();
    for (int s = 0; s < PROFILES; s++) begin
      load_slot(s);
      activate_expect(s, 0, where);
    end
  endtask

  task automatic test_reset_mid_burst();
    int unsigned waited;
    randomize_knobs();
    w_valid_pct = 60;
    for (int i = 0; i < 20; i++) begin
      send(random_burst());
    end
    send(make_burst(1, 2, KIND_BEATS, 0, 200, DATA_GOLD));
    waited = 0;
    while (!(dut.cur_valid_q && dut.cur_left_q > 8'd3)) begin
      @(posedge clk_i);
      waited++;
      if (waited > QUIET_TIMEOUT) begin
        $fatal(1, "reset_mid_burst: no burst in progress");
      end
    end
    wait_cycles(rnd_range(0, 2));
    reset_and_offer("reset_mid_burst");
    reload_all("reset_reload");
  endtask

  function automatic void announce(string name);
    $display("%0d: %s", cycle, name);
  endfunction

  // sequence
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_seed(seed);
    aw_valid_pct = 70;
    w_valid_pct = 70;
    bready_pct = 70;
    tready_pct = 70;
    ack_delay_max = 40;
    late_delay = 0;
    late_replica = -1;
    aw_at_release = 0;
    error_code_m = 0;
    error_slot_m = 0;
    next_id = '0;
    clk_i = 1'b0;
    rst_ni = 1'b1;
    cycle = 0;
    w_beat = 0;
    acks_outstanding = 0;
    fences_seen = 0;
    fences_acked = 0;
    fences_expected = 0;
    bursts_checked = 0;
    b_count = 0;
    race_same_cycle = 0;
    race_sel_won = 0;
    race_burst_won = 0;
    flits_checked = 0;
    for (int r = 0; r < REPLICAS; r++) begin
      ack_timer[r] = 0;
    end
    for (int c = 0; c < 7; c++) begin
      codes_seen[c] = 0;
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    sel_write_valid = 1'b0;
    sel_write_patch = '0;
    sel_write_profile = '0;
    sel_write_phase = '0;
    sel_write_round = '0;
    select_taken = '0;
    active_valid = '0;
    active_profile = '0;
    slot_busy = '0;
    model_reset();
    for (int s = 0; s < PROFILES; s++) begin
      gen_random_image(s);
    end

    // an edge on rst_ni, whatever value it started with
    #1 rst_ni = 1'b0;
    wait_cycles(3);
    announce("reset_first_cycle");
    reset_and_offer("reset_first_cycle");
    announce("load_all");
    test_load_all();
    announce("refused_bursts");
    test_refused_bursts();
    announce("partial_strobe");
    test_partial_strobe();
    announce("selection");
    test_selection();
    announce("bank_collision");
    test_bank_collision();
    announce("check_codes");
    test_check_codes();
    announce("split_checks");
    test_split_checks();
    announce("limits");
    test_limits();
    announce("late_ack");
    test_late_ack();
    announce("race");
    test_race();
    announce("random");
    test_random(30, 40);
    announce("reset_mid_burst");
    test_reset_mid_burst();
    announce("random");
    test_random(10, 40);
    announce("profiles");
    test_profiles();

    if (bursts_checked < 500 || flits_checked < 10000 || fences_seen < 20 ||
        continued_beats == 0) begin
      $fatal(1, "too little traffic: %0d bursts, %0d flits, %0d fences, %0d continued beats",
             bursts_checked, flits_checked, fences_seen, continued_beats);
    end
    $display("bursts %0d, flits %0d, fences %0d, race same cycle %0d, cycles %0d", bursts_checked,
             flits_checked, fences_seen, race_same_cycle, cycle);
    $display("continued beats in the random images: %0d", continued_beats);
    $display("activation codes 0 to 6: %0d %0d %0d %0d %0d %0d %0d", codes_seen[0],
             codes_seen[1], codes_seen[2], codes_seen[3], codes_seen[4], codes_seen[5],
             codes_seen[6]);
    $display("PASS tb_sched_store");
    $finish;
  end

endmodule
