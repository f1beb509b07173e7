module fbp_syn_ingress #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type syn_req_t = fbp_pkg::fbp_syn_req_t,
    parameter type syn_rsp_t = fbp_pkg::fbp_syn_rsp_t,
    localparam int unsigned STATE_W = 3
) (
    input  logic                                                     clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni is also tready and is sampled by the assertions, besides resetting the flops
    input  logic                                                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  syn_req_t                                                 syn_req_i,
    output syn_rsp_t                                                 syn_rsp_o,
    input  fbp_pkg::stamp_t                                          stamp_i,
    input  logic                                                     global_enable_i,
    input  logic                      [CFG.patches-1:0]              patch_enable_i,
    input  logic                      [CFG.patches-1:0]              patch_halt_i,
    input  logic                      [CFG.patches-1:0]              flush_i,
    input  logic                      [CFG.patches-1:0]              final_done_i,
    output logic                                                     round_valid_o,
    input  logic                                                     round_ready_i,
    output fbp_pkg::fbp_round_beat_t                                 round_beat_o,
    output fbp_pkg::fbp_fault_event_t                                fault_o,
    output logic                      [CFG.patches-1:0][STATE_W-1:0] patch_state_o,
    output fbp_pkg::round_t           [CFG.patches-1:0]              expected_round_o,
    output logic                      [CFG.patches-1:0]              count_round_o,
    output logic                      [CFG.patches-1:0]              count_drop_o,
    output logic                      [CFG.patches-1:0]              count_repeat_o,
    output logic                                                     count_malformed_o
);

  import fbp_pkg::FAULT_MISSING;
  import fbp_pkg::FAULT_NONE;
  import fbp_pkg::FAULT_SHARE;
  import fbp_pkg::MAX_PATCHES;
  import fbp_pkg::ROUND_BEATS;
  import fbp_pkg::fbp_fault_e;
  import fbp_pkg::patch_t;
  import fbp_pkg::round_t;

  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned ROUND_BEAT_W = $clog2(ROUND_BEATS);
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned ENDS_W = 6;

  localparam logic [ROUND_BEAT_W-1:0] LAST_BEAT = ROUND_BEAT_W'(ROUND_BEATS - 1);
  localparam logic [ROUND_BEAT_W-1:0] PAST_LAST_BEAT = ROUND_BEAT_W'(ROUND_BEATS);
  localparam logic [COUNT_W-1:0] SHARE_FULL = COUNT_W'(SLOTS);
  localparam logic [ENDS_W-1:0] ENDS_MAX = '1;
  localparam round_t AHEAD_LIMIT = round_t'(32768);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [ROUND_BEAT_W-1:0] beat_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [STATE_W-1:0] {
    STATE_DISABLED = 3'd0,
    STATE_ARMED    = 3'd1,
    STATE_RUNNING  = 3'd2,
    STATE_ENDING   = 3'd3,
    STATE_FAULTED  = 3'd4
  } state_e;

  typedef enum logic [2:0] {
    VERDICT_ACCEPT  = 3'd0,
    VERDICT_DROP    = 3'd1,
    VERDICT_REPEAT  = 3'd2,
    VERDICT_MISSING = 3'd3,
    VERDICT_SHARE   = 3'd4,
    VERDICT_RANGE   = 3'd5
  } verdict_e;

  typedef struct packed {
    state_e state;
    round_t expected;
    logic [ENDS_W-1:0] ends;
  } patch_status_t;

  // per-patch state and the occupancy of its share
  patch_status_t                      status_q         [   PATCHES];
  logic            [     PATCHES-1:0][COUNT_W-1:0] share_count;
  logic            [     PATCHES-1:0] share_head;

  // packet parser
  logic                               open_q;
  beat_t                              beats_q;
  patch_t                             patch_q;
  round_t                             round_q;
  logic                               start_q;
  logic                               end_q;
  verdict_e                           verdict_q;
  logic                               broken_q;
  logic                               flushed_q;
  logic                               room_q;
  logic                               slot_q;

  logic                               beat_fire;
  logic                               first_beat;
  beat_t                              beat_index;
  patch_t                             packet_patch;
  index_t                             packet_index;
  logic                               packet_in_range;
  logic                               user_changed;
  logic                               packet_broken;
  logic                               packet_flushed;
  logic                               packet_room;
  logic                               packet_slot;
  logic                               packet_end;
  logic                               packet_good;
  verdict_e                           verdict_now;
  verdict_e                           packet_verdict;

  // packet outcome
  logic                               commit;
  logic                               drop_event;
  logic                               repeat_event;
  logic                               fault_event;
  logic                               malformed_event;
  fbp_fault_e                         fault_cause;

  logic                               write;

  // the stream is never held back
  assign syn_rsp_o.tready = rst_ni;

  // packet parser
  assign beat_fire = syn_req_i.tvalid && syn_rsp_o.tready;
  assign first_beat = !open_q;
  assign beat_index = first_beat ? '0 : beats_q;
  assign packet_patch = first_beat ? syn_req_i.tuser.patch : patch_q;
  assign packet_in_range = 32'(packet_patch) < PATCHES;
  assign packet_index = index_t'(packet_patch);
  assign packet_end = beat_fire && syn_req_i.tlast;

  assign user_changed = !first_beat && (syn_req_i.tuser.patch != patch_q ||
                                        syn_req_i.tuser.round != round_q ||
                                        syn_req_i.tuser.start != start_q ||
                                        syn_req_i.tuser.last_round != end_q);

  // a long packet fails the beat count of packet_good on its tlast
  assign packet_broken = (!first_beat && broken_q) || user_changed;

  assign packet_good = !packet_broken && syn_req_i.tlast && beat_index == LAST_BEAT;

  // The round of a first beat is compared with every patch's expected round, and the patch
  // index only selects the outcome, so that the index and the compare do not form one path.
  // The outcomes cover every index value, so that no read passes their end.
  logic [2**INDEX_W-1:0] round_equal;
  logic [2**INDEX_W-1:0] round_ahead;
  logic [2**INDEX_W-1:0] patch_closed;
  logic [2**INDEX_W-1:0] patch_running;
  logic [2**INDEX_W-1:0] patch_full;
  logic [2**INDEX_W-1:0] patch_slot;
  logic [2**INDEX_W-1:0] patch_flush;

  always_comb begin
    round_t distance;

    round_equal   = '0;
    round_ahead   = '0;
    patch_closed  = '0;
    patch_running = '0;
    patch_full    = '0;
    patch_slot    = '0;
    patch_flush   = '0;
    for (int p = 0; p < PATCHES; p++) begin
      distance = syn_req_i.tuser.round - status_q[p].expected;
      round_equal[p] = distance == '0;
      round_ahead[p] = distance <= AHEAD_LIMIT;
      patch_closed[p] = !patch_enable_i[p] || patch_halt_i[p] || status_q[p].state == STATE_FAULTED;
      patch_running[p] = status_q[p].state == STATE_RUNNING;
      patch_full[p] = share_count[p] == SHARE_FULL;
      patch_slot[p] = share_head[p] ^ share_count[p][0];
      patch_flush[p] = flush_i[p];
    end
  end

  assign packet_flushed = (!first_beat && flushed_q) ||
      (packet_in_range && patch_flush[packet_index]);

  // checks of the first beat
  always_comb begin
    logic full;

    full = patch_full[packet_index];

    if (!packet_in_range) begin
      verdict_now = VERDICT_RANGE;
    end else if (!global_enable_i || patch_closed[packet_index]) begin
      verdict_now = VERDICT_DROP;
    end else if (patch_running[packet_index]) begin
      if (syn_req_i.tuser.start) begin
        verdict_now = VERDICT_DROP;
      end else if (round_equal[packet_index]) begin
        verdict_now = full ? VERDICT_SHARE : VERDICT_ACCEPT;
      end else if (round_ahead[packet_index]) begin
        verdict_now = VERDICT_MISSING;
      end else begin
        verdict_now = VERDICT_REPEAT;
      end
    end else if (syn_req_i.tuser.start) begin
      verdict_now = full ? VERDICT_SHARE : VERDICT_ACCEPT;
    end else begin
      verdict_now = VERDICT_DROP;
    end
  end

  assign packet_verdict = first_beat ? verdict_now : verdict_q;
  assign packet_room = first_beat ? !patch_full[packet_index] : room_q;
  assign packet_slot = first_beat ? patch_slot[packet_index] : slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      beats_q   <= '0;
      patch_q   <= '0;
      round_q   <= '0;
      start_q   <= 1'b0;
      end_q     <= 1'b0;
      verdict_q <= VERDICT_DROP;
      broken_q  <= 1'b0;
      flushed_q <= 1'b0;
      room_q    <= 1'b0;
      slot_q    <= 1'b0;
    end else begin
      if (beat_fire) begin
        open_q   <= !syn_req_i.tlast;
        beats_q  <= (beat_index == PAST_LAST_BEAT) ? beat_index : beat_index + 1'b1;
        broken_q <= packet_broken;
        if (first_beat) begin
          patch_q   <= syn_req_i.tuser.patch;
          round_q   <= syn_req_i.tuser.round;
          start_q   <= syn_req_i.tuser.start;
          end_q     <= syn_req_i.tuser.last_round;
          verdict_q <= verdict_now;
          room_q    <= packet_room;
          slot_q    <= packet_slot;
        end
      end

      // a flush between beats still marks the open packet
      if (beat_fire) begin
        flushed_q <= !syn_req_i.tlast && packet_flushed;
      end else if (open_q) begin
        flushed_q <= packet_flushed;
      end
    end
  end

  // packet outcome on its last beat
  // A good packet ends past its first beat, so its outcome reads the registered verdict and
  // patch. This keeps the checks of a first beat off the path to the patch states.
  always_comb begin
    commit          = 1'b0;
    drop_event      = 1'b0;
    repeat_event    = 1'b0;
    fault_event     = 1'b0;
    malformed_event = 1'b0;
    fault_cause     = FAULT_NONE;

    if (packet_end) begin
      if (packet_verdict == VERDICT_RANGE) begin
        malformed_event = 1'b1;
      end else if (packet_flushed) begin
        // a packet that overlaps a flush of its patch leaves no trace
      end else if (!packet_good) begin
        drop_event = 1'b1;
      end else begin
        unique case (verdict_q)
          VERDICT_ACCEPT: commit = 1'b1;
          VERDICT_REPEAT: begin
            drop_event   = 1'b1;
            repeat_event = 1'b1;
          end
          VERDICT_MISSING: begin
            fault_event = 1'b1;
            fault_cause = FAULT_MISSING;
          end
          VERDICT_SHARE: begin
            fault_event = 1'b1;
            fault_cause = FAULT_SHARE;
          end
          default: drop_event = 1'b1;
        endcase
      end
    end
  end

  // share buffer and the stream to the former
  assign write = beat_fire && packet_in_range && packet_room && beat_index <= LAST_BEAT;

  fbp_syn_ingress_buffer #(
      .PATCHES(PATCHES)
  ) u_buffer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .write_i            (write),
      .write_patch_i      (packet_index),
      .write_slot_i       (packet_slot),
      .write_beat_i       (beat_index),
      .write_data_i       (syn_req_i.tdata),
      .commit_i           (commit),
      .commit_patch_i     (packet_index),
      .commit_slot_i      (slot_q),
      .commit_round_i     (round_q),
      .commit_start_i     (start_q),
      .commit_last_round_i(end_q),
      .stamp_i            (stamp_i),
      .share_count_o      (share_count),
      .share_head_o       (share_head),
      .round_valid_o      (round_valid_o),
      .round_ready_i      (round_ready_i),
      .round_beat_o       (round_beat_o)
  );

  // patch states
  for (genvar p = 0; p < PATCHES; p++) begin : g_patch
    patch_status_t status_next;
    logic [ENDS_W-1:0] ends;
    logic own_commit;
    logic own_fault;

    assign own_commit = commit && index_t'(patch_q) == index_t'(p);
    assign own_fault  = fault_event && index_t'(patch_q) == index_t'(p);

    always_comb begin
      status_next = status_q[p];
      ends = status_q[p].ends - ENDS_W'(final_done_i[p] && status_q[p].ends != '0);

      if (flush_i[p]) begin
        status_next.state    = patch_enable_i[p] ? STATE_ARMED : STATE_DISABLED;
        status_next.expected = '0;
        status_next.ends     = '0;
      end else if (own_fault) begin
        status_next.state = STATE_FAULTED;
        status_next.ends  = ends;
      end else if (own_commit) begin
        status_next.expected = round_q + 1'b1;
        if (end_q) begin
          status_next.state = STATE_ENDING;
          status_next.ends  = (ends == ENDS_MAX) ? ends : ends + 1'b1;
        end else begin
          status_next.state = STATE_RUNNING;
          status_next.ends  = ends;
        end
      end else begin
        status_next.ends = ends;
        unique case (status_q[p].state)
          STATE_DISABLED: begin
            if (patch_enable_i[p]) begin
              status_next.state = STATE_ARMED;
            end
          end
          STATE_ARMED: begin
            if (!patch_enable_i[p]) begin
              status_next.state = STATE_DISABLED;
            end
          end
          STATE_ENDING: begin
            if (ends == '0) begin
              status_next.state = STATE_ARMED;
            end
          end
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[p] <= '{state: STATE_DISABLED, expected: '0, ends: '0};
      end else begin
        status_q[p] <= status_next;
      end
    end

    assign patch_state_o[p]    = status_q[p].state;
    assign expected_round_o[p] = status_q[p].expected;
  end

  // event pulses and faults
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_round_o     <= '0;
      count_drop_o      <= '0;
      count_repeat_o    <= '0;
      count_malformed_o <= 1'b0;
      fault_o           <= '{valid: 1'b0, patch: '0, cause: FAULT_NONE};
    end else begin
      for (int p = 0; p < PATCHES; p++) begin
        count_round_o[p]  <= commit && packet_index == index_t'(p);
        count_drop_o[p]   <= drop_event && packet_index == index_t'(p);
        count_repeat_o[p] <= repeat_event && packet_index == index_t'(p);
      end
      count_malformed_o <= malformed_event;
      fault_o <= '{valid: fault_event, patch: packet_patch, cause: fault_cause};
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.patches >= 1 && CFG.patches <= MAX_PATCHES)
    else $fatal(1, "fbp_syn_ingress supports 1 to %0d patches", MAX_PATCHES);
  end

  // the stream is ready in every cycle out of reset
  tready_a :
  assert property (@(posedge clk_i) rst_ni |-> syn_rsp_o.tready);

  for (genvar p = 0; p < PATCHES; p++) begin : g_patch_check
    ends_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) status_q[p].ends != ENDS_MAX);
  end

  // the outcome and the patch states rely on this
  good_past_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_good |-> !first_beat);

  one_outcome_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {commit, drop_event && !repeat_event, repeat_event, fault_event, malformed_event}
  ));
`endif

endmodule
