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

  import fbp_pkg::AXIS_DATA_W;
  import fbp_pkg::FAULT_MISSING;
  import fbp_pkg::FAULT_NONE;
  import fbp_pkg::FAULT_SHARE;
  import fbp_pkg::MAX_PATCHES;
  import fbp_pkg::ROUND_BEATS;
  import fbp_pkg::fbp_fault_e;
  import fbp_pkg::fbp_round_beat_t;
  import fbp_pkg::patch_t;
  import fbp_pkg::round_t;
  import fbp_pkg::stamp_t;

  localparam int unsigned PATCHES = CFG.patches;
  localparam int unsigned INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SHARE_WORDS = SLOTS * ROUND_BEATS;
  localparam int unsigned DEPTH = PATCHES * SHARE_WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ROUND_BEAT_W = $clog2(ROUND_BEATS);
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned ENDS_W = 6;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned FIFO_COUNT_W = 2;

  localparam logic [ROUND_BEAT_W-1:0] LAST_BEAT = ROUND_BEAT_W'(ROUND_BEATS - 1);
  localparam logic [ROUND_BEAT_W-1:0] PAST_LAST_BEAT = ROUND_BEAT_W'(ROUND_BEATS);
  localparam logic [COUNT_W-1:0] SHARE_FULL = COUNT_W'(SLOTS);
  localparam logic [ENDS_W-1:0] ENDS_MAX = '1;
  localparam round_t AHEAD_LIMIT = round_t'(32768);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [ROUND_BEAT_W-1:0] beat_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FIFO_PTR_W-1:0] fifo_ptr_t;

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

  typedef struct packed {
    round_t round;
    logic   start;
    logic   last_round;
    stamp_t stamp;
  } round_meta_t;

  typedef struct packed {
    fbp_round_beat_t beat;
    seq_t            seq;
    logic            dead;
    logic            frees;
  } out_entry_t;

  function automatic addr_t share_addr(index_t patch, logic slot, beat_t beat);
    return addr_t'(patch) * addr_t'(SHARE_WORDS) + (slot ? addr_t'(ROUND_BEATS) : '0) +
        addr_t'(beat);
  endfunction

  // per-patch state and shares
  patch_status_t                      status_q         [   PATCHES];
  count_t                             share_count_q    [   PATCHES];
  logic                               share_head_q     [   PATCHES];
  round_meta_t                        meta_q           [   PATCHES] [SLOTS];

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

  // share writes
  logic                               write;
  addr_t                              write_addr;

  // round reader
  logic                               pend_q;
  index_t                             pend_patch_q;
  index_t                             rr_q;
  seq_t                               seq_q;
  logic                               busy_q;
  index_t                             issue_patch_q;
  logic                               issue_slot_q;
  beat_t                              issue_beat_q;
  seq_t                               issue_seq_q;
  logic                               issue_orphan_q;
  round_meta_t                        issue_meta_q;

  logic            [     PATCHES-1:0] eligible;
  logic                               pick_found;
  index_t                             pick;
  logic                               credit;
  logic                               issue;
  logic                               issue_new;
  index_t                             issue_patch;
  logic                               issue_slot;
  beat_t                              issue_beat;
  seq_t                               issue_seq;
  logic                               issue_orphan;
  round_meta_t                        issue_meta;
  logic                               issue_started;
  logic                               issue_kill;
  logic                               issue_fire;
  logic                               issue_zero;
  logic                               read;
  addr_t                              read_addr;
  logic            [ AXIS_DATA_W-1:0] read_data;

  logic                               inflight_q;
  out_entry_t                         inflight_entry_q;
  logic                               inflight_zero_q;

  fbp_round_beat_t                    fifo_beat_q      [FIFO_DEPTH];
  seq_t                               fifo_seq_q       [FIFO_DEPTH];
  logic            [  FIFO_DEPTH-1:0] fifo_dead_q;
  logic            [  FIFO_DEPTH-1:0] fifo_frees_q;
  fifo_ptr_t                          fifo_read_q;
  fifo_ptr_t                          fifo_write_q;
  logic            [FIFO_COUNT_W-1:0] fifo_count_q;

  out_entry_t                         head;
  logic                               head_valid;
  logic                               pop;
  logic                               deliver;
  logic                               release_slot;
  index_t                             release_patch;
  out_entry_t                         push_entry;

  logic                               mid_q;
  seq_t                               mid_seq_q;
  logic                               started;
  seq_t                               started_seq;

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

  assign packet_flushed = (!first_beat && flushed_q) || (packet_in_range && flush_i[packet_index]);

  assign packet_good = !packet_broken && syn_req_i.tlast && beat_index == LAST_BEAT;

  // checks of the first beat
  always_comb begin
    state_e state;
    round_t distance;
    logic   full;

    state    = status_q[packet_index].state;
    full     = share_count_q[packet_index] == SHARE_FULL;
    distance = syn_req_i.tuser.round - status_q[packet_index].expected;

    if (!packet_in_range) begin
      verdict_now = VERDICT_RANGE;
    end else if (!global_enable_i || !patch_enable_i[packet_index]) begin
      verdict_now = VERDICT_DROP;
    end else if (patch_halt_i[packet_index] || state == STATE_FAULTED) begin
      verdict_now = VERDICT_DROP;
    end else if (state == STATE_RUNNING) begin
      if (syn_req_i.tuser.start) begin
        verdict_now = VERDICT_DROP;
      end else if (distance == '0) begin
        verdict_now = full ? VERDICT_SHARE : VERDICT_ACCEPT;
      end else if (distance <= AHEAD_LIMIT) begin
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
  assign packet_room = first_beat ? share_count_q[packet_index] != SHARE_FULL : room_q;
  assign packet_slot = first_beat ?
      share_head_q[packet_index] ^ share_count_q[packet_index][0] : slot_q;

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
        unique case (packet_verdict)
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

  // share buffer
  assign write = beat_fire && packet_in_range && packet_room && beat_index <= LAST_BEAT;
  assign write_addr = share_addr(packet_index, packet_slot, beat_index);

  fbp_ram_1r1w #(
      .WIDTH(AXIS_DATA_W),
      .DEPTH(DEPTH)
  ) u_share (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i(write_addr),
      .write_data_i(syn_req_i.tdata),
      .read_i      (read),
      .read_addr_i (read_addr),
      .read_data_o (read_data)
  );

  always_ff @(posedge clk_i) begin
    if (commit) begin
      meta_q[packet_index][slot_q] <= '{
          round: round_q,
          start: start_q,
          last_round: end_q,
          stamp: stamp_i
      };
    end
  end

  // patch states
  for (genvar p = 0; p < PATCHES; p++) begin : g_patch
    patch_status_t status_next;
    logic [ENDS_W-1:0] ends;
    logic own_commit;
    logic own_fault;

    assign own_commit = commit && packet_index == index_t'(p);
    assign own_fault  = fault_event && packet_index == index_t'(p);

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

    // occupancy counts a round until its last beat is taken by the former
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_count_q[p] <= '0;
        share_head_q[p]  <= 1'b0;
      end else if (flush_i[p]) begin
        share_count_q[p] <= '0;
      end else begin
        share_count_q[p] <= share_count_q[p] + count_t'(own_commit) -
            count_t'(release_slot && release_patch == index_t'(p));
        if (release_slot && release_patch == index_t'(p)) begin
          share_head_q[p] <= !share_head_q[p];
        end
      end
    end

    assign eligible[p] = share_count_q[p] > count_t'(pend_q && pend_patch_q == index_t'(p));

    assign patch_state_o[p]    = status_q[p].state;
    assign expected_round_o[p] = status_q[p].expected;
  end

  // round robin from the patch after the last one served
  always_comb begin
    logic [INDEX_W:0] candidate;

    pick_found = 1'b0;
    pick       = rr_q;
    for (int offset = 1; offset <= PATCHES; offset++) begin
      candidate = {1'b0, rr_q} + (INDEX_W + 1)'(offset);
      if (candidate >= (INDEX_W + 1)'(PATCHES)) begin
        candidate = candidate - (INDEX_W + 1)'(PATCHES);
      end
      if (!pick_found && eligible[candidate[INDEX_W-1:0]]) begin
        pick_found = 1'b1;
        pick       = candidate[INDEX_W-1:0];
      end
    end
  end

  assign head = '{
          beat: fifo_beat_q[fifo_read_q],
          seq: fifo_seq_q[fifo_read_q],
          dead: fifo_dead_q[fifo_read_q],
          frees: fifo_frees_q[fifo_read_q]
      };
  assign head_valid = fifo_count_q != '0;

  // a round has begun once its first beat is taken, at the latest in this cycle
  assign started = mid_q || deliver;
  assign started_seq = mid_q ? mid_seq_q : head.seq;

  // issue one beat per cycle while the output buffer has room
  assign credit = 32'(fifo_count_q) + 32'(inflight_q) < FIFO_DEPTH;
  assign issue_new = !busy_q && pick_found;
  assign issue = credit && (busy_q || pick_found);
  assign issue_patch = busy_q ? issue_patch_q : pick;
  assign issue_slot = busy_q ? issue_slot_q : share_head_q[pick] ^ (pend_q && pend_patch_q == pick);
  assign issue_beat = busy_q ? issue_beat_q : '0;
  assign issue_seq = busy_q ? issue_seq_q : seq_q;
  assign issue_orphan = busy_q && issue_orphan_q;
  assign issue_meta = busy_q ? issue_meta_q : meta_q[pick][issue_slot];

  // a flush cancels every round of the patch the former has not begun, even a
  // first beat on offer, and the rest of a begun round is sent as zeros because
  // its slot is free from the flush on
  assign issue_started = started && issue_seq == started_seq;
  assign issue_kill = flush_i[issue_patch] && !issue_started;
  assign issue_fire = issue && !issue_kill;
  assign issue_zero = issue_orphan || flush_i[issue_patch];
  assign read = issue_fire && !issue_zero;
  assign read_addr = share_addr(issue_patch, issue_slot, issue_beat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      issue_patch_q  <= '0;
      issue_slot_q   <= 1'b0;
      issue_beat_q   <= '0;
      issue_seq_q    <= '0;
      issue_orphan_q <= 1'b0;
      rr_q           <= index_t'(PATCHES - 1);
      seq_q          <= '0;
      pend_q         <= 1'b0;
      pend_patch_q   <= '0;
    end else begin
      if (issue && issue_kill) begin
        busy_q <= 1'b0;
      end else if (issue_fire) begin
        busy_q         <= issue_beat != LAST_BEAT;
        issue_patch_q  <= issue_patch;
        issue_slot_q   <= issue_slot;
        issue_beat_q   <= issue_beat + 1'b1;
        issue_seq_q    <= issue_seq;
        issue_orphan_q <= issue_zero;
        if (issue_new) begin
          rr_q  <= pick;
          seq_q <= seq_q + 1'b1;
        end
      end else if (busy_q && flush_i[issue_patch_q]) begin
        busy_q         <= issue_started;
        issue_orphan_q <= 1'b1;
      end

      if (issue_fire && issue_beat == LAST_BEAT && !issue_zero) begin
        pend_q       <= 1'b1;
        pend_patch_q <= issue_patch;
      end else if (release_slot || (pend_q && flush_i[pend_patch_q])) begin
        pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire && issue_new) begin
      issue_meta_q <= issue_meta;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= issue_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      inflight_zero_q <= issue_zero;
      inflight_entry_q <= '{
          beat: '{
              patch: patch_t'(issue_patch),
              round: issue_meta.round,
              start: issue_meta.start,
              last_round: issue_meta.last_round,
              stamp: issue_meta.stamp,
              beat: issue_beat,
              last: issue_beat == LAST_BEAT,
              data: '0
          },
          seq: issue_seq,
          dead: 1'b0,
          frees: issue_beat == LAST_BEAT && !issue_zero
      };
    end
  end

  // a flush kills every entry of the patch outside the begun round
  function automatic logic flush_kills(logic [PATCHES-1:0] flush, index_t patch, seq_t seq,
                                       logic keep, seq_t keep_seq);
    return flush[patch] && !(keep && seq == keep_seq);
  endfunction

  always_comb begin
    push_entry = inflight_entry_q;
    push_entry.beat.data = inflight_zero_q ? '0 : read_data;
    if (flush_i[index_t'(push_entry.beat.patch)]) begin
      push_entry.frees = 1'b0;
    end
    if (flush_kills(
            flush_i, index_t'(push_entry.beat.patch), push_entry.seq, started, started_seq
        )) begin
      push_entry.dead = 1'b1;
    end
  end

  // output buffer, dead entries leave without a handshake
  assign round_valid_o = head_valid && !head.dead;
  assign round_beat_o = head.beat;
  assign pop = head_valid && (head.dead || round_ready_i);
  assign deliver = round_valid_o && round_ready_i;
  assign release_slot = deliver && head.frees;
  assign release_patch = index_t'(head.beat.patch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_read_q  <= '0;
      fifo_write_q <= '0;
      fifo_count_q <= '0;
      mid_q        <= 1'b0;
      mid_seq_q    <= '0;
    end else begin
      if (pop) begin
        fifo_read_q <= (fifo_read_q == fifo_ptr_t'(FIFO_DEPTH - 1)) ? '0 : fifo_read_q + 1'b1;
      end
      if (inflight_q) begin
        fifo_write_q <= (fifo_write_q == fifo_ptr_t'(FIFO_DEPTH - 1)) ? '0 : fifo_write_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + (FIFO_COUNT_W)'(inflight_q) - (FIFO_COUNT_W)'(pop);
      if (deliver) begin
        mid_q     <= !head.beat.last;
        mid_seq_q <= head.seq;
      end
    end
  end

  // entry flags are control state, the payload needs no reset
  for (genvar e = 0; e < FIFO_DEPTH; e++) begin : g_entry
    logic push_here;

    assign push_here = inflight_q && fifo_write_q == fifo_ptr_t'(e);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fifo_dead_q[e]  <= 1'b0;
        fifo_frees_q[e] <= 1'b0;
      end else if (push_here) begin
        fifo_dead_q[e]  <= push_entry.dead;
        fifo_frees_q[e] <= push_entry.frees;
      end else begin
        if (flush_i[index_t'(fifo_beat_q[e].patch)]) begin
          fifo_frees_q[e] <= 1'b0;
        end
        if (flush_kills(
                flush_i, index_t'(fifo_beat_q[e].patch), fifo_seq_q[e], started, started_seq
            )) begin
          fifo_dead_q[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_here) begin
        fifo_beat_q[e] <= push_entry.beat;
        fifo_seq_q[e]  <= push_entry.seq;
      end
    end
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

  // handshake to the former, where only a flush withdraws a first beat on offer
  round_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_o && !round_ready_i && !(flush_i[index_t'(round_beat_o.patch)] && !mid_q) |=>
      round_valid_o && $stable(
      round_beat_o
  ));

  round_framed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deliver && !round_beat_o.last |=> round_valid_o && !head.dead &&
      round_beat_o.patch == $past(
      round_beat_o.patch
  ) && 32'(round_beat_o.beat) == 32'($past(
      round_beat_o.beat
  )) + 1);

  // occupancy of the shares and the output path
  for (genvar p = 0; p < PATCHES; p++) begin : g_share_check
    share_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) share_count_q[p] <= SHARE_FULL);

    ends_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) status_q[p].ends != ENDS_MAX);
  end

  fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(fifo_count_q) + 32'(inflight_q) <= FIFO_DEPTH);

  // a fully read round waits alone for its last beat to leave
  pend_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire && issue_beat == LAST_BEAT && !issue_zero |-> !pend_q || release_slot);

  // writes land only in a free slot, reads only in a stored round
  write_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write |-> share_count_q[packet_index] == '0 ||
      (share_count_q[packet_index] == 2'd1 && packet_slot != share_head_q[packet_index]));

  read_stored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read |-> share_count_q[issue_patch] != '0);

  one_outcome_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {commit, drop_event && !repeat_event, repeat_event, fault_event, malformed_event}
  ));
`endif

endmodule
