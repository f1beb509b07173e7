module fbp_commit_once_proof
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter int unsigned ENGINES = 2,
    parameter int unsigned STALL_LIMIT = 2,
    parameter bit LEMMAS = 1'b1,
    parameter logic [8:0] COVERS = '1,
    parameter bit FOCUS = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // round source
    input logic   det_valid_i,
    input patch_t det_patch_i,
    input logic   det_last_i,
    input round_t det_start_round_i,
    input stamp_t det_stamp_i,

    // patch settings and the register unit
    input window_t [PATCHES-1:0] window_i,
    input window_t [PATCHES-1:0] commit_i,
    input logic    [PATCHES-1:0] flush_request_i,
    input logic    [PATCHES-1:0] fault_i,
    input logic    [PATCHES-1:0] flush_go_i,

    // scheduler
    input logic    grant_valid_i,
    input patch_t  grant_patch_i,
    input engine_t grant_engine_i,

    // engines and the result network
    input logic    [ENGINES-1:0] job_ready_i,
    input logic    [ENGINES-1:0] run_i,
    input logic                  send_i,
    input engine_t               send_engine_i,
    input logic    [ENGINES-1:0] drop_i,
    input logic                  flit_go_i,
    input logic    [        7:0] noise_i,

    // record consumer
    input logic frm_ready_i
);

  localparam fbp_cfg_t CFG = '{
      patches: PATCHES,
      window_rounds: 3,
      engines: ENGINES,
      msg_width: 6,
      job_stages: 1,
      table_stages: 1,
      result_stages: 1
  };
  localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned ENGINE_INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  typedef logic [ENGINE_INDEX_W-1:0] engine_index_t;

  // settings, register unit, round source, grants and the window manager
  logic [ENGINES-1:0] loaded_q;
  logic [PATCHES-1:0] halt;
  logic [PATCHES-1:0] flush;
  logic [PATCHES-1:0] holding;
  epoch_t [PATCHES-1:0] epoch;
  fbp_fault_event_t fault_event;
  logic [ENGINES-1:0] delivered;
  fbp_job_header_t [ENGINES-1:0] load_header;
  logic commit_valid;
  logic commit_ready;
  fbp_result_flit_t commit_flit;
  fbp_frm_req_t frm_req;
  fbp_frm_rsp_t frm_rsp;

  fbp_once_harness #(
      .PATCHES      (PATCHES),
      .ENGINES      (ENGINES),
      .STALL_LIMIT  (STALL_LIMIT),
      .CHECK_RECORDS(1'b1),
      .LEMMAS       (LEMMAS),
      .COVERS       (COVERS),
      .FOCUS        (FOCUS)
  ) u_harness (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .det_valid_i       (det_valid_i),
      .det_patch_i       (det_patch_i),
      .det_last_i        (det_last_i),
      .det_start_round_i (det_start_round_i),
      .det_stamp_i       (det_stamp_i),
      .window_i          (window_i),
      .commit_i          (commit_i),
      .flush_request_i   (flush_request_i),
      .fault_i           (fault_i),
      .flush_go_i        (flush_go_i),
      .flush_block_i     (holding),
      .halt_o            (halt),
      .flush_o           (flush),
      .epoch_o           (epoch),
      .fault_o           (fault_event),
      .grant_valid_i     (grant_valid_i),
      .grant_patch_i     (grant_patch_i),
      .grant_engine_i    (grant_engine_i),
      .engine_busy_i     (loaded_q),
      .job_ready_i       (job_ready_i),
      .delivered_o       (delivered),
      .load_header_o     (load_header),
      .commit_valid_i    (commit_valid),
      .commit_ready_o    (commit_ready),
      .commit_flit_i     (commit_flit),
      .frm_req_i         (frm_req),
      .frm_rsp_i         (frm_rsp)
  );

  // result network and the engines' view of the epochs
  logic sending;
  logic send_start;
  logic send_done;
  engine_index_t send_pick;
  engine_index_t send_pick_q;
  fbp_result_header_t send_header;
  logic result_valid;
  logic result_ready;
  fbp_result_flit_t result_flit;

  // engines: a loaded job runs after any delay and leaves a result to return
  logic [ENGINES-1:0] result_q;
  fbp_job_header_t [ENGINES-1:0] result_header_q;
  logic [ENGINES-1:0] stale;
  logic [ENGINES-1:0] dropped;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      stale[e]   = result_header_q[e].epoch != epoch[result_header_q[e].patch[PATCH_INDEX_W-1:0]];
      dropped[e] = result_q[e] && drop_i[e] && stale[e] && !(sending && send_pick_q == e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q        <= '0;
      result_q        <= '0;
      result_header_q <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (delivered[e]) begin
          loaded_q[e] <= 1'b1;
        end
        if (loaded_q[e] && !result_q[e] && run_i[e]) begin
          loaded_q[e]        <= 1'b0;
          result_q[e]        <= 1'b1;
          result_header_q[e] <= load_header[e];
        end
        if (dropped[e] || (send_done && (send_pick_q == engine_index_t'(e)))) begin
          result_q[e] <= 1'b0;
        end
      end
    end
  end

  // result network: the engine's result goes whole, and the header copies the job's fields
  assign send_pick = send_engine_i[ENGINE_INDEX_W-1:0];
  assign send_start = !sending && send_i && (32'(send_engine_i) < ENGINES) &&
      result_q[send_pick] && !dropped[send_pick];

  always_comb begin
    fbp_job_header_t job;
    job                       = result_header_q[send_pick];
    send_header               = fbp_result_header_t'({FLIT_W / 8{noise_i}});
    send_header.patch         = job.patch;
    send_header.epoch         = job.epoch;
    send_header.window_start  = job.window_start;
    send_header.commit_rounds = job.commit_rounds;
    send_header.final_job     = job.final_job;
    send_header.engine        = engine_t'(send_pick);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_pick_q <= '0;
    end else if (send_start) begin
      send_pick_q <= send_pick;
    end
  end

  fbp_proof_result_source u_source (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (send_start),
      .header_i (send_header),
      .source_i (engine_t'(send_pick)),
      .flit_go_i(flit_go_i),
      .noise_i  (noise_i),
      .busy_o   (sending),
      .valid_o  (result_valid),
      .ready_i  (result_ready),
      .flit_o   (result_flit),
      .done_o   (send_done)
  );

  // the record consumer stalls for fewer than STALL_LIMIT cycles in a row
  fbp_proof_stall #(
      .PORTS(1),
      .LIMIT(STALL_LIMIT)
  ) u_stall (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_i(frm_ready_i)
  );

  // the commit unit under proof
  fbp_table_flit_t table_flit;

  assign frm_rsp.tready = frm_ready_i;
  assign table_flit = '0;

  fbp_commit #(
      .CFG(CFG)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_flit_i   (result_flit),
      .table_valid_i   (1'b0),
      .table_ready_o   (),
      .table_flit_i    (table_flit),
      .fence_ack_o     (),
      .stamp_i         ('0),
      .epoch_i         (epoch),
      .patch_halt_i    (halt),
      .flush_i         (flush),
      .fault_i         (fault_event),
      .expected_round_i('0),
      .frm_req_o       (frm_req),
      .frm_rsp_i       (frm_rsp),
      .wm_valid_o      (commit_valid),
      .wm_ready_i      (commit_ready),
      .wm_flit_o       (commit_flit),
      .holding_o       (holding),
      .count_commit_o  (),
      .count_failure_o (),
      .count_late_o    (),
      .count_stale_o   (),
      .latency_valid_o (),
      .latency_patch_o (),
      .latency_o       ()
  );

  // a job or result stays on an engine, in the result network or in the commit unit for fewer
  // than 16 flushes of its patch, so that a stale epoch never comes round again
  localparam int unsigned AGE_LIMIT = 16;
  localparam int unsigned INDEX_W = SLOT_W + 2;

  typedef logic [INDEX_W-1:0] index_t;

  function automatic logic young(fbp_job_header_t header);
    return 32'(epoch_t'(epoch[header.patch[PATCH_INDEX_W-1:0]] - header.epoch)) < AGE_LIMIT;
  endfunction

  function automatic logic live(fbp_job_header_t header, int unsigned p);
    return header.patch == patch_t'(p) && header.epoch == epoch[p];
  endfunction

  function automatic fbp_job_header_t job_of(fbp_result_header_t header);
    fbp_job_header_t job;
    job               = '0;
    job.patch         = header.patch;
    job.epoch         = header.epoch;
    job.window_start  = header.window_start;
    job.commit_rounds = header.commit_rounds;
    job.final_job     = header.final_job;
    return job;
  endfunction

  function automatic logic same_job(fbp_job_header_t first, fbp_job_header_t second);
    return first.patch == second.patch && first.epoch == second.epoch &&
        first.window_start == second.window_start &&
        first.commit_rounds == second.commit_rounds && first.final_job == second.final_job;
  endfunction

  // where a result stands in the commit unit
  fbp_job_header_t source_job;
  fbp_job_header_t commit_job;
  logic commit_held;
  logic commit_busy;
  logic record_waiting;

  assign source_job = job_of(u_source.header_q);
  assign commit_job = job_of(u_commit.head_q);
  assign commit_held = u_commit.in_packet_q || u_commit.stage_valid_q;
  assign commit_busy = (u_commit.in_packet_q && u_commit.keep_q) || u_commit.stage_valid_q;
  assign record_waiting = u_commit.record_valid_q && !u_commit.record_q.fault;

  for (genvar e = 0; e < ENGINES; e++) begin : g_age
    age_m :
    assume property (@(posedge clk_i) disable iff (!rst_ni) (!loaded_q[e] || young(
        load_header[e]
    )) && (!result_q[e] || young(
        result_header_q[e]
    )));
  end

  age_source_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !sending || young(source_job));

  age_commit_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !commit_held || young(commit_job));

  // where each live job is on the commit side
  logic [PATCHES-1:0][2:0] stages;
  logic [PATCHES-1:0] lost;

  always_comb begin
    for (int p = 0; p < PATCHES; p++) begin
      stages[p] = '0;
      for (int e = 0; e < ENGINES; e++) begin
        if (loaded_q[e] && live(load_header[e], p)) begin
          stages[p] = stages[p] + 1'b1;
        end
        if (result_q[e] && live(result_header_q[e], p) && !(sending && send_pick_q == e)) begin
          stages[p] = stages[p] + 1'b1;
        end
      end
      if (sending && u_source.flit_q == '0 && live(source_job, p)) begin
        stages[p] = stages[p] + 1'b1;
      end
      if (commit_busy && live(commit_job, p)) begin
        stages[p] = stages[p] + 1'b1;
      end
      lost[p] = u_harness.u_check.job_open_q[p] && !u_harness.window_open[p] && stages[p] == '0;
    end
  end

  if (LEMMAS) begin : g_job_lemma
    for (genvar p = 0; p < PATCHES; p++) begin : g_patch
      logic [2:0] count;

      assign count = u_harness.window_stages[p] + stages[p] + 3'(lost[p]);

      stage_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(count) <= 32'(u_harness.u_window.outstanding_q[p]) &&
          (halt[p] || !lost[p] && 32'(count) == 32'(u_harness.u_window.outstanding_q[p])));

      open_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(u_harness.window_open[p] || stages[p] != '0) || u_harness.u_check.job_open_q[p]);

      // a record leaves with or after its transfer, so it can only lag behind
      logic lag;

      assign lag = record_waiting && u_commit.record_q.patch == patch_t'(p);

      records_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(u_harness.u_check.records_owed_q[p]) ==
          32'(u_harness.u_check.job_open_q[p]) + 32'(lag));

      heads_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_harness.u_check.recorded_q[p] + (lag ? index_t'(u_commit.record_q.rounds) : '0) ==
          u_harness.u_check.released_q[p]);

      lag_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !lag || u_harness.u_check.record_match);

      for (genvar e = 0; e < ENGINES; e++) begin : g_engine
        loaded_job_l :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !(loaded_q[e] && live(
            load_header[e], p
        )) || (load_header[e].window_start == u_harness.expected_start[p] &&
               load_header[e].commit_rounds == u_harness.expected_commit[p] &&
               load_header[e].final_job == u_harness.expected_final[p]));

        result_job_l :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !(result_q[e] && live(
            result_header_q[e], p
        )) || (result_header_q[e].window_start == u_harness.expected_start[p] &&
               result_header_q[e].commit_rounds == u_harness.expected_commit[p] &&
               result_header_q[e].final_job == u_harness.expected_final[p]));
      end

      commit_job_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_busy && live(
          commit_job, p
      )) || (commit_job.window_start == u_harness.expected_start[p] && commit_job.commit_rounds ==
             u_harness.expected_commit[p] && commit_job.final_job == u_harness.expected_final[p]));
    end

    for (genvar e = 0; e < ENGINES; e++) begin : g_engine
      engine_slot_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(loaded_q[e] && u_harness.pending_q[e]) &&
          (!loaded_q[e] || (32'(load_header[e].patch) < PATCHES &&
           load_header[e].commit_rounds != '0 && load_header[e].commit_rounds <= window_t'(3))) &&
          (!result_q[e] || (32'(result_header_q[e].patch) < PATCHES &&
           result_header_q[e].commit_rounds != '0 &&
           result_header_q[e].commit_rounds <= window_t'(3))));
    end

    // result in the network
    source_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!u_source.held_q || sending) && (!sending || (result_q[send_pick_q] &&
        same_job(
        source_job, result_header_q[send_pick_q]
    ) && u_source.source_q == engine_t'(send_pick_q) && 32'(u_source.length_q) == result_flits(
        32'(u_source.header_q.commit_rounds)
    ) && u_source.flit_q < u_source.length_q)));

    source_job_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(sending && u_source.flit_q == '0) || (!u_commit.in_packet_q && (!live(
        source_job, 32'(source_job.patch)
    ) || (source_job.window_start == u_harness.expected_start[source_job.patch[PATCH_INDEX_W-1:0]]
          && source_job.commit_rounds ==
          u_harness.expected_commit[source_job.patch[PATCH_INDEX_W-1:0]] &&
          source_job.final_job == u_harness.expected_final[source_job.patch[PATCH_INDEX_W-1:0]]))));

    // result in the commit unit
    receive_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_commit.in_packet_q == (sending && u_source.flit_q != '0) &&
        (!u_commit.in_packet_q || (commit_job == source_job &&
        u_commit.receive_count_q == u_source.flit_q &&
        u_commit.decision_flits_q == u_source.length_q - 1'b1)));

    kept_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !commit_busy || (32'(commit_job.patch) < PATCHES &&
        live(
        commit_job, 32'(commit_job.patch)
    ) && 32'(u_commit.decision_flits_q) + 1 == result_flits(
        32'(u_commit.head_q.commit_rounds)
    )));

    discard_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(u_commit.in_packet_q && !u_commit.keep_q) || 32'(commit_job.patch) >= PATCHES ||
        !live(
        commit_job, 32'(commit_job.patch)
    ) || halt[commit_job.patch[PATCH_INDEX_W-1:0]]);

    decision_stage_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_commit.stage_valid_q || (u_commit.keep_q &&
        u_commit.in_packet_q != u_commit.stage_last_q &&
        !(u_commit.stage_header_q && u_commit.stage_last_q)));

    // a waiting record has no result of its patch behind it in the unit
    record_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !record_waiting || (32'(u_commit.record_q.patch) < PATCHES &&
        u_commit.record_q.rounds != '0 && u_commit.record_q.rounds <= window_t'(3) &&
        !(commit_busy && u_commit.head_q.patch == u_commit.record_q.patch)));

    // decision transfer to the window manager
    transfer_packet_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_harness.u_check.commit_in_packet_q == (u_commit.stage_valid_q ?
        !u_commit.stage_header_q : (u_commit.in_packet_q && u_commit.keep_q)) &&
        u_harness.u_window.commit_header_q == !u_harness.u_check.commit_in_packet_q);

    transfer_fields_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_harness.u_check.commit_in_packet_q || (
        u_harness.u_check.commit_patch_q == commit_job.patch[PATCH_INDEX_W-1:0] &&
        u_harness.u_check.commit_rounds_q == commit_job.commit_rounds &&
        u_harness.u_window.commit_patch_q == commit_job.patch &&
        u_harness.u_window.commit_rounds_q == commit_job.commit_rounds &&
        u_harness.u_window.commit_final_q == commit_job.final_job));
  end

endmodule
