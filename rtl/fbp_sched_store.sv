module fbp_sched_store
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    parameter type axi_req_t = fbp_axi_w_req_t,
    parameter type axi_rsp_t = fbp_axi_w_rsp_t,
    parameter int unsigned REPLICAS = CFG.engines + 2,
    localparam int unsigned PHASE_COUNT_W = PHASE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,

    output logic                           table_valid_o,
    input  logic                           table_ready_i,
    output fbp_table_flit_t                table_flit_o,
    input  logic            [REPLICAS-1:0] fence_ack_i,

    input  logic     sel_write_valid_i,
    input  patch_t   sel_write_patch_i,
    input  profile_t sel_write_profile_i,
    input  phase_t   sel_write_phase_i,
    input  round_t   sel_write_round_i,
    output logic     sel_write_ok_o,
    output logic     sel_write_done_o,

    output logic     [CFG.patches-1:0] pending_valid_o,
    output profile_t [CFG.patches-1:0] pending_profile_o,
    output phase_t   [CFG.patches-1:0] pending_phase_o,
    output round_t   [CFG.patches-1:0] pending_round_o,
    input  logic     [CFG.patches-1:0] select_taken_i,
    input  logic     [CFG.patches-1:0] active_valid_i,
    input  profile_t [CFG.patches-1:0] active_profile_i,

    input logic [PROFILES-1:0] slot_busy_i,

    output fbp_slot_state_e [PROFILES-1:0] slot_state_o,
    output logic            [         3:0] error_code_o,
    output profile_t                       error_slot_o,

    output logic [PROFILES-1:0][PHASE_COUNT_W-1:0] slot_phases_o
);

  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned RESPONSES = 4;
  localparam int unsigned RESPONSE_W = $clog2(RESPONSES);
  localparam int unsigned CODE_W = 4;
  localparam int unsigned WORD_COUNT_W = TABLE_INDEX_W + 1;
  localparam int unsigned BURST_LEN_W = 8;
  localparam int unsigned STORED_BEAT_WORDS = BEATS_PER_SLICE * LANES / LANES_PER_WORD;
  localparam int unsigned STORE_INDEX_W = $clog2(STORED_BEAT_WORDS);
  // the beat table keeps room for eight beats, and words past the seven a slice may use are
  // accepted and dropped, so an eight-beat image loads and is refused only at activation
  localparam int unsigned BEAT_MAP_WORDS = IMAGE_BEATS * LANES / LANES_PER_WORD;
  localparam logic [2:0] TABLE_ACTIVATE = 3'd7;
  localparam phase_t SLOT_PHASE = 3'd7;
  localparam logic [2:0] AXI_SIZE_WORD = 3'd3;

  typedef struct packed {
    logic [9:0]               zero;
    profile_t                 slot;
    phase_t                   phase;
    logic [2:0]               kind;
    logic [TABLE_INDEX_W-1:0] index;
    logic [2:0]               offset;
  } profile_addr_t;

  function automatic logic [WORD_COUNT_W-1:0] table_words(logic [2:0] kind);
    unique case (kind)
      TABLE_SLOT_HEADER, TABLE_PHASE_HEADER, TABLE_ACTIVATE: return WORD_COUNT_W'(1);
      TABLE_DETECTORS: return WORD_COUNT_W'(DETS_PER_ROUND * WORDS_PER_DET);
      TABLE_BEATS: return WORD_COUNT_W'(BEAT_MAP_WORDS);
      TABLE_PRIORS: return WORD_COUNT_W'(PRIOR_WORDS);
      TABLE_OBSERVABLES: return WORD_COUNT_W'(MASK_WORDS);
      default: return '0;
    endcase
  endfunction

  function automatic logic phase_fits(logic [2:0] kind, phase_t phase);
    unique case (kind)
      TABLE_SLOT_HEADER, TABLE_ACTIVATE: return phase == SLOT_PHASE;
      TABLE_PHASE_HEADER, TABLE_DETECTORS, TABLE_BEATS, TABLE_PRIORS, TABLE_OBSERVABLES:
      return phase < PHASE_W'(PHASES);
      default: return 1'b0;
    endcase
  endfunction

  // address checks at AW time
  profile_addr_t aw_addr;
  logic          aw_fire;
  logic          aw_bad;

  assign aw_addr = axi_req_i.awaddr;

  always_comb begin
    aw_bad = 1'b0;
    if (aw_addr.zero != '0 || aw_addr.offset != '0) begin
      aw_bad = 1'b1;
    end
    if (!phase_fits(aw_addr.kind, aw_addr.phase)) begin
      aw_bad = 1'b1;
    end
    if (WORD_COUNT_W'(aw_addr.index) + WORD_COUNT_W'(axi_req_i.awlen) >= table_words(
            aw_addr.kind
        )) begin
      aw_bad = 1'b1;
    end
    if (axi_req_i.awsize != AXI_SIZE_WORD || axi_req_i.awburst != AXI_BURST_INCR) begin
      aw_bad = 1'b1;
    end
  end

  // address held until the burst can start
  logic                         awready_q;
  logic                         hold_valid_q;
  logic                         hold_valid_d;
  logic                         hold_bad_q;
  logic     [     AXI_ID_W-1:0] hold_id_q;
  profile_t                     hold_slot_q;
  phase_t                       hold_phase_q;
  logic     [              2:0] hold_kind_q;
  logic     [TABLE_INDEX_W-1:0] hold_index_q;
  logic     [  BURST_LEN_W-1:0] hold_len_q;

  assign aw_fire = axi_req_i.awvalid && awready_q;

  // current burst
  logic                                cur_valid_q;
  logic                                cur_ok_q;
  profile_t                            cur_slot_q;
  phase_t                              cur_phase_q;
  logic            [              2:0] cur_kind_q;
  logic            [TABLE_INDEX_W-1:0] cur_index_q;
  logic            [  BURST_LEN_W-1:0] cur_left_q;
  logic            [   RESPONSE_W-1:0] cur_entry_q;
  logic                                cur_last;
  logic                                cur_free;

  // beats
  logic                                wready;
  logic                                beat_fire;
  logic                                beat_write;
  logic                                beat_partial;
  logic                                table_beat;
  logic                                table_word;
  logic                                beat_unused;
  logic                                activate_beat;
  logic                                check_start;
  logic                                deactivate;

  // activation
  logic                                act_busy_q;
  profile_t                            act_slot_q;
  logic            [   RESPONSE_W-1:0] act_entry_q;
  logic                                scan_done_q;
  logic            [       CODE_W-1:0] scan_code_q;
  logic            [     REPLICAS-1:0] ack_seen_q;
  logic                                act_finish;
  logic                                check_busy;
  logic                                check_done;
  logic            [       CODE_W-1:0] check_code;

  // burst start
  logic                                guard_valid;
  profile_t                            guard_slot;
  logic                                conflict;
  logic                                response_room;
  logic                                burst_start;
  logic                                start_ok;
  logic            [     PROFILES-1:0] slot_in_use;
  logic            [     PROFILES-1:0] slot_locked;

  // responses
  logic            [    RESPONSES-1:0] response_done_q;
  logic            [    RESPONSES-1:0] response_wait_q;
  logic            [    RESPONSES-1:0] response_error_q;
  logic            [     AXI_ID_W-1:0] response_id_q     [RESPONSES];
  logic            [   RESPONSE_W-1:0] response_head_q;
  logic            [   RESPONSE_W-1:0] response_tail_q;
  logic            [     RESPONSE_W:0] response_count_q;
  logic                                bvalid;
  logic                                b_fire;

  // selections
  logic            [      PATCHES-1:0] pending_valid_q;
  profile_t        [      PATCHES-1:0] pending_profile_q;
  phase_t          [      PATCHES-1:0] pending_phase_q;
  round_t          [      PATCHES-1:0] pending_round_q;
  logic            [      PATCHES-1:0] pending_fresh_q;
  logic                                sel_accept;
  logic                                sel_ok_q;
  logic                                sel_done_q;

  fbp_slot_state_e [     PROFILES-1:0] slot_state_q;
  logic            [       CODE_W-1:0] error_code_q;
  profile_t                            error_slot_q;

  // slots in use by a selection or by stored work
  always_comb begin
    slot_in_use = slot_busy_i;
    for (int p = 0; p < PATCHES; p++) begin
      if (pending_valid_q[p]) begin
        slot_in_use[pending_profile_q[p]] = 1'b1;
      end
      if (active_valid_i[p]) begin
        slot_in_use[active_profile_i[p]] = 1'b1;
      end
    end
  end

  // a burst waits while an activation of its slot runs, and any activate word waits for the
  // running one, so that a check always sees its own slot's tables unchanged
  assign guard_valid = act_busy_q || (cur_valid_q && cur_kind_q == TABLE_ACTIVATE);
  assign guard_slot = act_busy_q ? act_slot_q : cur_slot_q;
  assign conflict = guard_valid && (hold_slot_q == guard_slot || hold_kind_q == TABLE_ACTIVATE);
  assign response_room = response_count_q < (RESPONSE_W + 1)'(RESPONSES);
  assign cur_last = cur_left_q == '0;
  assign cur_free = !cur_valid_q || (beat_fire && cur_last);
  assign burst_start = hold_valid_q && cur_free && !conflict && response_room;
  assign start_ok = !hold_bad_q && !slot_in_use[hold_slot_q];

  always_comb begin
    hold_valid_d = hold_valid_q;
    if (burst_start) begin
      hold_valid_d = 1'b0;
    end
    if (aw_fire) begin
      hold_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_q <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_bad_q <= 1'b0;
      hold_id_q <= '0;
      hold_slot_q <= '0;
      hold_phase_q <= '0;
      hold_kind_q <= '0;
      hold_index_q <= '0;
      hold_len_q <= '0;
    end else begin
      awready_q <= !hold_valid_d;
      hold_valid_q <= hold_valid_d;
      if (aw_fire) begin
        hold_bad_q <= aw_bad;
        hold_id_q <= axi_req_i.awid;
        hold_slot_q <= aw_addr.slot;
        hold_phase_q <= aw_addr.phase;
        hold_kind_q <= aw_addr.kind;
        hold_index_q <= aw_addr.index;
        hold_len_q <= axi_req_i.awlen;
      end
    end
  end

  // write beats
  logic flit_ready;

  assign wready = cur_valid_q && (flit_ready || !cur_ok_q);
  assign beat_fire = axi_req_i.wvalid && wready;
  assign beat_write = beat_fire && cur_ok_q && &axi_req_i.wstrb;
  assign beat_partial = beat_fire && !(&axi_req_i.wstrb);
  assign table_word = beat_write && cur_kind_q != TABLE_ACTIVATE;
  assign beat_unused = cur_kind_q == TABLE_BEATS && cur_index_q >= TABLE_INDEX_W'(STORED_BEAT_WORDS);
  assign table_beat = table_word && !beat_unused;
  assign activate_beat = beat_write && cur_kind_q == TABLE_ACTIVATE;
  assign check_start = activate_beat && axi_req_i.wdata[0];
  assign deactivate = activate_beat && !axi_req_i.wdata[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_ok_q <= 1'b0;
      cur_slot_q <= '0;
      cur_phase_q <= '0;
      cur_kind_q <= '0;
      cur_index_q <= '0;
      cur_left_q <= '0;
      cur_entry_q <= '0;
    end else begin
      if (burst_start) begin
        cur_valid_q <= 1'b1;
        cur_ok_q <= start_ok;
        cur_slot_q <= hold_slot_q;
        cur_phase_q <= hold_phase_q;
        cur_kind_q <= hold_kind_q;
        cur_index_q <= hold_index_q;
        cur_left_q <= hold_len_q;
        cur_entry_q <= response_tail_q;
      end else if (beat_fire) begin
        if (cur_last) begin
          cur_valid_q <= 1'b0;
        end else begin
          cur_index_q <= cur_index_q + 1'b1;
          cur_left_q  <= cur_left_q - 1'b1;
        end
      end
    end
  end

  // table flits, two entries so that wready comes from a flop
  logic            flit_push;
  fbp_table_flit_t flit_in;

  assign flit_push = table_beat || check_start;

  always_comb begin
    flit_in.kind = check_start ? TABLE_FENCE : fbp_table_kind_e'(cur_kind_q);
    flit_in.profile = cur_slot_q;
    flit_in.phase = cur_phase_q;
    flit_in.index = cur_index_q;
    flit_in.data = check_start ? '0 : axi_req_i.wdata;
  end

  fbp_eb_buffer #(
      .flit_t(fbp_table_flit_t)
  ) u_table_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (flit_push),
      .in_ready_o (flit_ready),
      .in_flit_i  (flit_in),
      .out_valid_o(table_valid_o),
      .out_ready_i(table_ready_i),
      .out_flit_o (table_flit_o)
  );

  // store copy and load-time checks
  fbp_sched_store_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(table_beat),
      .write_kind_i (fbp_table_kind_e'(cur_kind_q)),
      .write_slot_i (cur_slot_q),
      .write_phase_i(cur_phase_q),
      .write_index_i(cur_index_q[STORE_INDEX_W-1:0]),
      .write_data_i (axi_req_i.wdata),
      .clear_valid_i(deactivate),
      .clear_slot_i (cur_slot_q),
      .start_i      (check_start),
      .start_slot_i (cur_slot_q),
      .busy_o       (check_busy),
      .done_o       (check_done),
      .code_o       (check_code),
      .slot_phases_o(slot_phases_o)
  );

  // activation waits for the checks and for every replica's fence acknowledge
  assign act_finish = act_busy_q && scan_done_q && &ack_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_busy_q  <= 1'b0;
      act_slot_q  <= '0;
      act_entry_q <= '0;
      scan_done_q <= 1'b0;
      scan_code_q <= '0;
      ack_seen_q  <= '0;
    end else begin
      if (check_start) begin
        act_busy_q  <= 1'b1;
        act_slot_q  <= cur_slot_q;
        act_entry_q <= cur_entry_q;
        scan_done_q <= 1'b0;
        ack_seen_q  <= '0;
      end else begin
        if (act_finish) begin
          act_busy_q <= 1'b0;
        end
        if (check_done) begin
          scan_done_q <= 1'b1;
          scan_code_q <= check_code;
        end
        if (act_busy_q) begin
          ack_seen_q <= ack_seen_q | fence_ack_i;
        end
      end
    end
  end

  // slot states and the last error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {PROFILES{SLOT_EMPTY}};
      error_code_q <= '0;
      error_slot_q <= '0;
    end else begin
      if (table_word) begin
        slot_state_q[cur_slot_q] <= SLOT_LOADING;
      end
      if (check_start) begin
        slot_state_q[cur_slot_q] <= SLOT_CHECKING;
      end
      if (deactivate) begin
        slot_state_q[cur_slot_q] <= SLOT_EMPTY;
      end
      if (act_finish) begin
        slot_state_q[act_slot_q] <= scan_code_q == '0 ? SLOT_ACTIVE : SLOT_LOADING;
        error_code_q <= scan_code_q;
        error_slot_q <= act_slot_q;
      end
    end
  end

  assign slot_state_o = slot_state_q;
  assign error_code_o = error_code_q;
  assign error_slot_o = error_slot_q;

  // write responses in burst order, allocated when a burst starts
  assign bvalid = response_count_q != '0 && response_done_q[response_head_q] &&
      !response_wait_q[response_head_q];
  assign b_fire = bvalid && axi_req_i.bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_done_q  <= '0;
      response_wait_q  <= '0;
      response_error_q <= '0;
      response_head_q  <= '0;
      response_tail_q  <= '0;
      response_count_q <= '0;
    end else begin
      if (burst_start) begin
        response_done_q[response_tail_q] <= 1'b0;
        response_wait_q[response_tail_q] <= 1'b0;
        response_error_q[response_tail_q] <= !start_ok;
        response_tail_q <= response_tail_q + 1'b1;
      end
      if (beat_partial) begin
        response_error_q[cur_entry_q] <= 1'b1;
      end
      if (beat_fire && cur_last) begin
        response_done_q[cur_entry_q] <= 1'b1;
      end
      if (check_start) begin
        response_wait_q[cur_entry_q] <= 1'b1;
      end
      if (act_finish) begin
        response_wait_q[act_entry_q]  <= 1'b0;
        response_error_q[act_entry_q] <= scan_code_q != '0;
      end
      if (b_fire) begin
        response_head_q <= response_head_q + 1'b1;
      end
      response_count_q <= response_count_q + (RESPONSE_W + 1)'(burst_start) -
          (RESPONSE_W + 1)'(b_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_start) begin
      response_id_q[response_tail_q] <= hold_id_q;
    end
  end

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.awready = awready_q;
    axi_rsp_o.wready = wready;
    axi_rsp_o.bvalid = bvalid;
    axi_rsp_o.bid = response_id_q[response_head_q];
    axi_rsp_o.bresp = response_error_q[response_head_q] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  end

  // selections, refused for a slot that is not active or that a starting or running burst
  // writes, so the table write wins when both meet
  always_comb begin
    slot_locked = '0;
    if (cur_valid_q && cur_ok_q) begin
      slot_locked[cur_slot_q] = 1'b1;
    end
    if (burst_start && start_ok) begin
      slot_locked[hold_slot_q] = 1'b1;
    end
  end

  assign sel_accept = sel_write_valid_i && 32'(sel_write_patch_i) < PATCHES &&
      slot_state_q[sel_write_profile_i] == SLOT_ACTIVE && !slot_locked[sel_write_profile_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_ok_q <= 1'b0;
      sel_done_q <= 1'b0;
      pending_valid_q <= '0;
      pending_fresh_q <= '0;
    end else begin
      sel_ok_q   <= sel_accept;
      sel_done_q <= sel_write_valid_i;
      for (int p = 0; p < PATCHES; p++) begin
        // select_taken_i answers the selection the former saw a cycle earlier, so it leaves a
        // selection written in that cycle pending
        pending_fresh_q[p] <= sel_accept && sel_write_patch_i == patch_t'(p);
        if (select_taken_i[p] && !pending_fresh_q[p]) begin
          pending_valid_q[p] <= 1'b0;
        end
        if (sel_accept && sel_write_patch_i == patch_t'(p)) begin
          pending_valid_q[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PATCHES; p++) begin
      if (sel_accept && sel_write_patch_i == patch_t'(p)) begin
        pending_profile_q[p] <= sel_write_profile_i;
        pending_phase_q[p]   <= sel_write_phase_i;
        pending_round_q[p]   <= sel_write_round_i;
      end
    end
  end

  assign sel_write_ok_o = sel_ok_q;
  assign sel_write_done_o = sel_done_q;
  assign pending_valid_o = pending_valid_q;
  assign pending_profile_o = pending_profile_q;
  assign pending_phase_o = pending_phase_q;
  assign pending_round_o = pending_round_q;

`ifndef SYNTHESIS
  initial begin
    assert (REPLICAS >= 1)
    else $fatal(1, "fbp_sched_store needs at least one replica");
    assert (PATCHES >= 1 && PATCHES <= MAX_PATCHES)
    else $fatal(1, "fbp_sched_store supports 1 to MAX_PATCHES patches");
  end

  // reset
  fbp_reset_check u_reset_quiet (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .quiet_i(!axi_rsp_o.awready && !axi_rsp_o.wready && !axi_rsp_o.bvalid && !table_valid_o)
  );

  // handshakes
  b_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_o.bvalid && !axi_req_i.bready |=> axi_rsp_o.bvalid && $stable(
      axi_rsp_o.bid
  ) && $stable(
      axi_rsp_o.bresp
  ));

  flit_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_valid_o && !table_ready_i |=> table_valid_o && $stable(
      table_flit_o
  ));

  flit_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_push |-> flit_ready);

  wlast_matches_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire |-> axi_req_i.wlast == cur_last);

  // response queue
  response_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      response_count_q <= (RESPONSE_W + 1)'(RESPONSES));

  cur_entry_allocated_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_valid_q |-> response_count_q != '0 && !response_done_q[cur_entry_q]);

  // activation
  one_activation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_start |-> !act_busy_q);

  checking_slot_untouched_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_busy_q && beat_write |-> cur_slot_q != act_slot_q);

  ack_only_for_fence_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_ack_i != '0 |-> act_busy_q);

  checker_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_busy |-> act_busy_q);

  // a slot that is written is selected by no patch
  written_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_write |-> !slot_in_use[cur_slot_q]);

  sel_ok_with_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_write_ok_o |-> sel_write_done_o);

  selected_slot_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_accept |-> slot_state_q[sel_write_profile_i] == SLOT_ACTIVE);

  // the register unit refuses a starting phase by these counts
  for (genvar slot = 0; slot < PROFILES; slot++) begin : g_phase_count
    active_phase_count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_state_q[slot] == SLOT_ACTIVE |->
        slot_phases_o[slot] != '0 && slot_phases_o[slot] <= PHASE_COUNT_W'(PHASES));
  end
`endif

endmodule
