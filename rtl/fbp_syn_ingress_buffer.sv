module fbp_syn_ingress_buffer #(
    parameter int unsigned PATCHES = 8,
    localparam int unsigned INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1,
    localparam int unsigned BEAT_W = $clog2(fbp_pkg::ROUND_BEATS),
    localparam int unsigned COUNT_W = 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                     [     PATCHES-1:0] flush_i,
    input  logic                                        write_i,
    input  logic                     [     INDEX_W-1:0] write_patch_i,
    input  logic                                        write_slot_i,
    input  logic                     [      BEAT_W-1:0] write_beat_i,
    input  logic                     [fbp_pkg::AXIS_DATA_W-1:0] write_data_i,
    input  logic                                        commit_i,
    input  logic                     [     INDEX_W-1:0] commit_patch_i,
    input  logic                                        commit_slot_i,
    input  fbp_pkg::round_t                             commit_round_i,
    input  logic                                        commit_start_i,
    input  logic                                        commit_last_round_i,
    input  fbp_pkg::stamp_t                             stamp_i,
    output logic                     [     PATCHES-1:0][COUNT_W-1:0] share_count_o,
    output logic                     [     PATCHES-1:0] share_head_o,
    output logic                                        round_valid_o,
    input  logic                                        round_ready_i,
    output fbp_pkg::fbp_round_beat_t                    round_beat_o
);

  import fbp_pkg::AXIS_DATA_W;
  import fbp_pkg::ROUND_BEATS;
  import fbp_pkg::fbp_round_beat_t;
  import fbp_pkg::patch_t;
  import fbp_pkg::round_t;
  import fbp_pkg::stamp_t;

  localparam int unsigned SLOTS = 2;
  localparam int unsigned INDEX_VALUES = 2 ** INDEX_W;
  localparam int unsigned SHARE_WORDS = SLOTS * ROUND_BEATS;
  localparam int unsigned DEPTH = PATCHES * SHARE_WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned FIFO_SLOTS = 1 << FIFO_PTR_W;
  localparam int unsigned FIFO_COUNT_W = 2;

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(ROUND_BEATS - 1);
  localparam logic [COUNT_W-1:0] SHARE_FULL = COUNT_W'(SLOTS);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FIFO_PTR_W-1:0] fifo_ptr_t;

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

  // shares
  count_t                             share_count_q    [   PATCHES];
  logic                               share_head_q     [   PATCHES];
  round_meta_t                        meta_q           [   PATCHES] [SLOTS];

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

  logic            [INDEX_VALUES-1:0] eligible;
  logic            [INDEX_VALUES-1:0] patch_flush;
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

  // output buffer, four slots of which at most three hold beats
  fbp_round_beat_t                    fifo_beat_q      [FIFO_SLOTS];
  seq_t                               fifo_seq_q       [FIFO_SLOTS];
  logic            [  FIFO_SLOTS-1:0] fifo_dead_q;
  logic            [  FIFO_SLOTS-1:0] fifo_frees_q;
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

  // share memory
  fbp_ram_1r1w #(
      .WIDTH(AXIS_DATA_W),
      .DEPTH(DEPTH)
  ) u_share (
      .clk_i       (clk_i),
      .write_i     (write_i),
      .write_addr_i(share_addr(write_patch_i, write_slot_i, write_beat_i)),
      .write_data_i(write_data_i),
      .read_i      (read),
      .read_addr_i (read_addr),
      .read_data_o (read_data)
  );

  always_ff @(posedge clk_i) begin
    if (commit_i) begin
      meta_q[commit_patch_i][commit_slot_i] <= '{
          round: commit_round_i,
          start: commit_start_i,
          last_round: commit_last_round_i,
          stamp: stamp_i
      };
    end
  end

  // occupancy counts a round until its last beat is taken by the former
  for (genvar p = 0; p < PATCHES; p++) begin : g_share
    logic own_commit;
    logic own_release;

    assign own_commit  = commit_i && commit_patch_i == index_t'(p);
    assign own_release = release_slot && release_patch == index_t'(p);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_count_q[p] <= '0;
        share_head_q[p]  <= 1'b0;
      end else if (flush_i[p]) begin
        share_count_q[p] <= '0;
      end else begin
        share_count_q[p] <= share_count_q[p] + count_t'(own_commit) - count_t'(own_release);
        if (own_release) begin
          share_head_q[p] <= !share_head_q[p];
        end
      end
    end

    assign eligible[p] = share_count_q[p] > count_t'(pend_q && pend_patch_q == index_t'(p));

    assign share_count_o[p] = share_count_q[p];
    assign share_head_o[p]  = share_head_q[p];
  end

  // per-patch flags cover every index value, so that no read passes their end
  if (INDEX_VALUES > PATCHES) begin : g_index_pad
    assign eligible[INDEX_VALUES-1:PATCHES] = '0;
  end
  assign patch_flush = INDEX_VALUES'(flush_i);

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
  // pick is always a patch of the build, and its range test bounds the reads for synthesis
  assign issue_slot = busy_q ? issue_slot_q :
      ((32'(pick) < PATCHES) && share_head_q[pick]) ^ (pend_q && pend_patch_q == pick);
  assign issue_beat = busy_q ? issue_beat_q : '0;
  assign issue_seq = busy_q ? issue_seq_q : seq_q;
  assign issue_orphan = busy_q && issue_orphan_q;
  assign issue_meta = busy_q ? issue_meta_q : (32'(pick) < PATCHES) ? meta_q[pick][issue_slot] : '0;

  // a flush cancels every round of the patch the former has not begun, even a
  // first beat on offer, and the rest of a begun round is sent as zeros because
  // its slot is free from the flush on
  assign issue_started = started && issue_seq == started_seq;
  assign issue_kill = patch_flush[issue_patch] && !issue_started;
  assign issue_fire = issue && !issue_kill;
  assign issue_zero = issue_orphan || patch_flush[issue_patch];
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
      end else if (busy_q && patch_flush[issue_patch_q]) begin
        busy_q         <= issue_started;
        issue_orphan_q <= 1'b1;
      end

      if (issue_fire && issue_beat == LAST_BEAT && !issue_zero) begin
        pend_q       <= 1'b1;
        pend_patch_q <= issue_patch;
      end else if (release_slot || (pend_q && patch_flush[pend_patch_q])) begin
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
  function automatic logic flush_kills(logic [INDEX_VALUES-1:0] flush, index_t patch, seq_t seq,
                                       logic keep, seq_t keep_seq);
    return flush[patch] && !(keep && seq == keep_seq);
  endfunction

  always_comb begin
    push_entry = inflight_entry_q;
    push_entry.beat.data = inflight_zero_q ? '0 : read_data;
    if (patch_flush[index_t'(push_entry.beat.patch)]) begin
      push_entry.frees = 1'b0;
    end
    if (flush_kills(
            patch_flush, index_t'(push_entry.beat.patch), push_entry.seq, started, started_seq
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
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      if (inflight_q) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + (FIFO_COUNT_W)'(inflight_q) - (FIFO_COUNT_W)'(pop);
      if (deliver) begin
        mid_q     <= !head.beat.last;
        mid_seq_q <= head.seq;
      end
    end
  end

  // entry flags are control state, the payload needs no reset
  for (genvar e = 0; e < FIFO_SLOTS; e++) begin : g_entry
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
        if (patch_flush[index_t'(fifo_beat_q[e].patch)]) begin
          fifo_frees_q[e] <= 1'b0;
        end
        if (flush_kills(
                patch_flush, index_t'(fifo_beat_q[e].patch), fifo_seq_q[e], started, started_seq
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

`ifndef SYNTHESIS
  // handshake to the former, where only a flush withdraws a first beat on offer
  round_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_o && !round_ready_i && !(patch_flush[index_t'(round_beat_o.patch)] && !mid_q) |=>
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
  end

  fifo_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(fifo_count_q) + 32'(inflight_q) <= FIFO_DEPTH);

  fifo_pointers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_write_q == fifo_ptr_t'(fifo_read_q + fifo_ptr_t'(fifo_count_q)));

  // a fully read round waits alone for its last beat to leave
  pend_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire && issue_beat == LAST_BEAT && !issue_zero |-> !pend_q || release_slot);

  // writes land only in a free slot, reads only in a stored round
  write_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i |-> share_count_q[write_patch_i] == '0 ||
      (share_count_q[write_patch_i] == 2'd1 && write_slot_i != share_head_q[write_patch_i]));

  read_stored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read |-> share_count_q[issue_patch] != '0);
`endif

`ifndef SYNTHESIS
  // Every share word written or read lies in the region of the patch served, taken at the
  // memory's own ports because the write address is formed in the port list.
  share_write_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_share.write_i |-> 32'(write_patch_i) < PATCHES &&
      32'(u_share.write_addr_i) >= 32'(write_patch_i) * SHARE_WORDS &&
      32'(u_share.write_addr_i) < (32'(write_patch_i) + 1) * SHARE_WORDS);

  share_read_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_share.read_i |-> 32'(issue_patch) < PATCHES &&
      32'(u_share.read_addr_i) >= 32'(issue_patch) * SHARE_WORDS &&
      32'(u_share.read_addr_i) < (32'(issue_patch) + 1) * SHARE_WORDS);
`endif

endmodule
