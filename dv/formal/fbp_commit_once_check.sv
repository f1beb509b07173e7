module fbp_commit_once_check
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    parameter bit CHECK_RECORDS = 1'b1,
    parameter bit CHECK_RESPONSE = 1'b1,
    parameter int unsigned RESPONSE_BOUND = 8192
) (
    // a checker reads only the fields it judges
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic           det_valid_i,
    input logic           det_ready_i,
    input fbp_det_round_t det_round_i,

    input window_t [CFG.patches-1:0] patch_window_i,
    input window_t [CFG.patches-1:0] patch_commit_i,
    input logic    [CFG.patches-1:0] patch_halt_i,
    input logic    [CFG.patches-1:0] flush_i,
    input epoch_t  [CFG.patches-1:0] epoch_i,

    input logic          [CFG.engines-1:0] job_valid_i,
    input logic          [CFG.engines-1:0] job_ready_i,
    input fbp_job_flit_t [CFG.engines-1:0] job_flit_i,

    input logic             commit_valid_i,
    input logic             commit_ready_i,
    input fbp_result_flit_t commit_flit_i,

    input fbp_frm_req_t frm_req_i,
    input fbp_frm_rsp_t frm_rsp_i
);

  localparam int unsigned P = CFG.patches;
  localparam int unsigned E = CFG.engines;
  localparam int unsigned PATCH_INDEX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned RING_W = SLOT_W + 1;
  localparam int unsigned RING_SLOTS = 2 * DET_SLOTS;
  localparam int unsigned INDEX_W = RING_W + 1;
  localparam int unsigned AGE_W = $clog2(RESPONSE_BOUND + 1) + 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;

  // rounds accepted by the window manager, in arrival order, per patch
  // the ring is twice the window memory, because a record may leave after its transfer has freed
  // the rounds and new rounds have taken their slots in the memory
  round_t [P-1:0][RING_SLOTS-1:0] ring_round_q;
  logic [P-1:0][RING_SLOTS-1:0] ring_end_q;
  index_t [P-1:0] tail_q;
  index_t [P-1:0] released_q;
  index_t [P-1:0] recorded_q;
  logic [P-1:0] overflow_q;

  function automatic logic [RING_W-1:0] slot_of(index_t index);
    return index[RING_W-1:0];
  endfunction

  // a run of n rounds from index first is a legal commit of patch p
  function automatic logic run_legal(int unsigned p, index_t first, window_t rounds, logic final_job);
    logic legal;
    index_t held;
    held  = tail_q[p] - first;
    legal = (rounds != '0) && (32'(rounds) <= 32'(held));
    for (int unsigned k = 0; k < MAX_WINDOW; k++) begin
      if (k + 1 < 32'(rounds) && ring_end_q[p][slot_of(first+index_t'(k))]) begin
        legal = 1'b0;
      end
    end
    if (final_job) begin
      legal = legal && (rounds <= patch_window_i[p]) &&
          ring_end_q[p][slot_of(first+index_t'(rounds)-index_t'(1))];
    end else begin
      legal = legal && (rounds == patch_commit_i[p]) &&
          !ring_end_q[p][slot_of(first+index_t'(rounds)-index_t'(1))];
    end
    return legal;
  endfunction

  // rounds in
  logic det_accept;
  patch_index_t det_patch;
  logic [P-1:0] held_full;
  index_t [P-1:0] held_rounds;

  assign det_patch = det_round_i.patch[PATCH_INDEX_W-1:0];
  assign det_accept = det_valid_i && det_ready_i && (32'(det_round_i.patch) < P) &&
      !patch_halt_i[det_patch] && !flush_i[det_patch];

  always_comb begin
    for (int p = 0; p < P; p++) begin
      held_rounds[p] = tail_q[p] - released_q[p];
      held_full[p] = 32'(held_rounds[p]) >= DET_SLOTS;
    end
  end

  // job packets out, one stream per engine
  logic            [E-1:0] job_fire;
  logic            [E-1:0] job_in_packet_q;
  logic            [E-1:0] job_header_fire;
  fbp_job_header_t [E-1:0] job_header;
  patch_index_t    [E-1:0] job_patch;
  logic            [E-1:0] job_match;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      index_t first;
      index_t held;
      logic end_found;
      window_t expected_window;
      window_t expected_commit;
      job_fire[e] = job_valid_i[e] && job_ready_i[e];
      job_header_fire[e] = job_fire[e] && !job_in_packet_q[e];
      job_header[e] = fbp_job_header_t'(job_flit_i[e].data);
      job_patch[e] = job_header[e].patch[PATCH_INDEX_W-1:0];
      first = released_q[job_patch[e]];
      held = tail_q[job_patch[e]] - first;
      end_found = 1'b0;
      expected_window = patch_window_i[job_patch[e]];
      expected_commit = patch_commit_i[job_patch[e]];
      for (int k = MAX_WINDOW - 1; k >= 0; k--) begin
        if (k < int'(patch_window_i[job_patch[e]]) && k < int'(held) &&
            ring_end_q[job_patch[e]][slot_of(first+index_t'(k))]) begin
          end_found = 1'b1;
          expected_window = window_t'(k + 1);
          expected_commit = window_t'(k + 1);
        end
      end
      job_match[e] = (32'(job_header[e].patch) < P) &&
          (32'(job_header[e].window_rounds) <= 32'(held)) &&
          (job_header[e].window_start == ring_round_q[job_patch[e]][slot_of(first)]) &&
          (job_header[e].window_rounds == expected_window) &&
          (job_header[e].commit_rounds == expected_commit) &&
          (job_header[e].final_job == end_found) &&
          (job_header[e].epoch == epoch_i[job_patch[e]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_in_packet_q <= '0;
    end else begin
      for (int e = 0; e < E; e++) begin
        if (job_fire[e]) begin
          job_in_packet_q[e] <= !job_flit_i[e].last;
        end
      end
    end
  end

  // decisions back to the window manager
  logic commit_fire;
  logic commit_in_packet_q;
  logic commit_header_fire;
  fbp_result_header_t commit_header;
  patch_index_t commit_patch;
  patch_index_t commit_patch_q;
  window_t commit_rounds_q;
  logic commit_tail;
  logic commit_match;

  assign commit_fire = commit_valid_i && commit_ready_i;
  assign commit_header_fire = commit_fire && !commit_in_packet_q;
  assign commit_header = fbp_result_header_t'(commit_flit_i.data);
  assign commit_patch = commit_header.patch[PATCH_INDEX_W-1:0];
  assign commit_tail = commit_fire && commit_in_packet_q && commit_flit_i.last;
  assign commit_match = (32'(commit_header.patch) < P) &&
      (commit_header.epoch == epoch_i[commit_patch]) &&
      (commit_header.window_start == ring_round_q[commit_patch][slot_of(released_q[commit_patch])]) &&
      run_legal(int'(commit_patch), released_q[commit_patch], commit_header.commit_rounds,
                commit_header.final_job);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_in_packet_q <= 1'b0;
      commit_patch_q     <= '0;
      commit_rounds_q    <= '0;
    end else if (commit_fire) begin
      commit_in_packet_q <= !commit_flit_i.last;
      if (commit_header_fire) begin
        commit_patch_q  <= commit_patch;
        commit_rounds_q <= commit_header.commit_rounds;
      end
    end
  end

  // decision records out
  logic record_fire;
  fbp_frame_record_t record;
  patch_index_t record_patch;
  logic record_decision;
  logic record_match;

  assign record_fire = frm_req_i.tvalid && frm_rsp_i.tready;
  assign record = fbp_frame_record_t'(frm_req_i.tdata);
  assign record_patch = record.patch[PATCH_INDEX_W-1:0];
  assign record_decision = CHECK_RECORDS && record_fire && !record.fault;
  assign record_match = (32'(record.patch) < P) &&
      (record.first_round == ring_round_q[record_patch][slot_of(recorded_q[record_patch])]) &&
      run_legal(int'(record_patch), recorded_q[record_patch], record.rounds, record.final_job);

  // ring and the three heads, which a flush clears, because the rounds stored before it are dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_end_q <= '0;
      tail_q     <= '0;
      released_q <= '0;
      recorded_q <= '0;
      overflow_q <= '0;
    end else begin
      for (int p = 0; p < P; p++) begin
        if (flush_i[p]) begin
          tail_q[p]     <= '0;
          released_q[p] <= '0;
          recorded_q[p] <= '0;
          overflow_q[p] <= 1'b0;
        end else begin
          if (det_accept && (32'(det_patch) == p)) begin
            if (held_full[p]) begin
              overflow_q[p] <= 1'b1;
            end else begin
              ring_end_q[p][slot_of(tail_q[p])] <= det_round_i.last_round;
              tail_q[p] <= tail_q[p] + 1'b1;
            end
          end
          if (commit_tail && (32'(commit_patch_q) == p)) begin
            released_q[p] <= released_q[p] + index_t'(commit_rounds_q);
          end
          if (record_decision && (32'(record_patch) == p)) begin
            recorded_q[p] <= recorded_q[p] + index_t'(record.rounds);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < P; p++) begin
      if (det_accept && (32'(det_patch) == p) && !flush_i[p] && !held_full[p]) begin
        ring_round_q[p][slot_of(tail_q[p])] <= det_round_i.round;
      end
    end
  end

  // a job is owed while the oldest rounds fill a window or hold an end round
  logic [P-1:0] job_owed;
  logic [P-1:0] owed;
  logic [P-1:0] progress;
  logic [AGE_W-1:0] age_q[P];

  always_comb begin
    for (int p = 0; p < P; p++) begin
      index_t held;
      held = tail_q[p] - released_q[p];
      job_owed[p] = 32'(held) >= 32'(patch_window_i[p]);
      for (int k = 0; k < MAX_WINDOW; k++) begin
        if (k < int'(held) && ring_end_q[p][slot_of(released_q[p]+index_t'(k))]) begin
          job_owed[p] = 1'b1;
        end
      end
      owed[p] = !patch_halt_i[p] && !overflow_q[p] &&
          (job_owed[p] || (CHECK_RECORDS && (recorded_q[p] != released_q[p])));
      progress[p] = (commit_tail && (32'(commit_patch_q) == p)) ||
          (record_decision && (32'(record_patch) == p)) || flush_i[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < P; p++) begin
        age_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        if (!owed[p] || progress[p]) begin
          age_q[p] <= '0;
        end else if (32'(age_q[p]) <= RESPONSE_BOUND) begin
          age_q[p] <= age_q[p] + 1'b1;
        end
      end
    end
  end

  // checks are suspended for a patch whose window memory overflowed, until its flush
  logic [E-1:0] job_checked;
  logic commit_checked;
  logic record_checked;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      job_checked[e] = job_header_fire[e] && !overflow_q[job_patch[e]];
    end
  end
  assign commit_checked = commit_header_fire && !overflow_q[commit_patch];
  assign record_checked = record_decision && !overflow_q[record_patch];

  // one job open per patch from its header to its transfer, and a record owed for each job
  logic [P-1:0] job_open_q;
  logic [1:0] records_owed_q[P];
  logic [E-1:0] job_single;
  logic transfer_single;
  logic record_single;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= '0;
      for (int p = 0; p < P; p++) begin
        records_owed_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        logic job_here;
        logic record_here;
        job_here = 1'b0;
        for (int e = 0; e < E; e++) begin
          job_here = job_here || (job_header_fire[e] && (32'(job_patch[e]) == p));
        end
        record_here = record_decision && (32'(record_patch) == p);
        if (flush_i[p]) begin
          job_open_q[p]     <= 1'b0;
          records_owed_q[p] <= '0;
        end else begin
          if (job_here) begin
            job_open_q[p] <= 1'b1;
          end else if (commit_tail && (32'(commit_patch_q) == p)) begin
            job_open_q[p] <= 1'b0;
          end
          if (job_here && !record_here && records_owed_q[p] != 2'd3) begin
            records_owed_q[p] <= records_owed_q[p] + 1'b1;
          end else if (record_here && !job_here && records_owed_q[p] != '0) begin
            records_owed_q[p] <= records_owed_q[p] - 1'b1;
          end
        end
      end
    end
  end

  // two headers of one patch in the same cycle are two jobs open at once
  always_comb begin
    for (int e = 0; e < E; e++) begin
      job_single[e] = !job_open_q[job_patch[e]];
      for (int f = 0; f < e; f++) begin
        if (job_header_fire[f] && job_patch[f] == job_patch[e]) begin
          job_single[e] = 1'b0;
        end
      end
    end
  end
  assign transfer_single = job_open_q[commit_patch];
  assign record_single = records_owed_q[record_patch] != '0;

  // proof form, one expression each
  for (genvar e = 0; e < E; e++) begin : g_job
    job_window_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !job_checked[e] || job_match[e]);

    job_single_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !job_checked[e] || job_single[e]);
  end

  transfer_rounds_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_checked || commit_match);

  if (CHECK_RECORDS) begin : g_record
    record_rounds_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !record_checked || record_match);
  end

  transfer_single_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_checked || transfer_single);

  if (CHECK_RECORDS) begin : g_record_single
    record_single_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !record_checked || record_single);
  end

  if (CHECK_RESPONSE) begin : g_response
    for (genvar p = 0; p < P; p++) begin : g_patch
      response_p :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(age_q[p]) < RESPONSE_BOUND);
    end
  end

`ifndef FORMAL
  // simulation form
  for (genvar e = 0; e < E; e++) begin : g_job_sim
    job_window_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) job_checked[e] |-> job_match[e]);

    job_single_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) job_checked[e] |-> job_single[e]);
  end

  transfer_rounds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_checked |-> commit_match);

  if (CHECK_RECORDS) begin : g_record_sim
    record_rounds_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) record_checked |-> record_match);
  end

  transfer_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_checked |-> transfer_single);

  if (CHECK_RECORDS) begin : g_record_single_sim
    record_single_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) record_checked |-> record_single);
  end

  if (CHECK_RESPONSE) begin : g_response_sim
    for (genvar p = 0; p < P; p++) begin : g_patch
      response_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          owed[p] && !progress[p] |-> ##[1:RESPONSE_BOUND] (!owed[p] || progress[p]));
    end
  end
`endif

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
