module fbp_window_once_proof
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

    // job network, and decisions from the commit side
    input logic   [ENGINES-1:0] job_ready_i,
    input logic         send_i,
    input patch_t       send_patch_i,
    input logic         flit_go_i,
    input logic   [7:0] noise_i
);

  localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned ENGINE_INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;
  typedef logic [ENGINE_INDEX_W-1:0] engine_index_t;

  // settings, register unit, round source, grants and the window manager
  logic [PATCHES-1:0] halt;
  logic [PATCHES-1:0] flush;
  logic [PATCHES-1:0] transfer_busy;
  epoch_t [PATCHES-1:0] epoch;
  logic [ENGINES-1:0] delivered;
  fbp_job_header_t [ENGINES-1:0] load_header;
  logic commit_valid;
  logic commit_ready;
  fbp_result_flit_t commit_flit;

  fbp_once_harness #(
      .PATCHES      (PATCHES),
      .ENGINES      (ENGINES),
      .STALL_LIMIT  (STALL_LIMIT),
      .CHECK_RECORDS(1'b0),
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
      .flush_block_i     (transfer_busy),
      .halt_o            (halt),
      .flush_o           (flush),
      .epoch_o           (epoch),
      .fault_o           (),
      .grant_valid_i     (grant_valid_i),
      .grant_patch_i     (grant_patch_i),
      .grant_engine_i    (grant_engine_i),
      .engine_busy_i     ('0),
      .job_ready_i       (job_ready_i),
      .delivered_o       (delivered),
      .load_header_o     (load_header),
      .commit_valid_i    (commit_valid),
      .commit_ready_o    (commit_ready),
      .commit_flit_i     (commit_flit),
      .frm_req_i         ('0),
      .frm_rsp_i         ('0)
  );

  // commit side: one decision transfer owed per delivered job, sent whole, dropped by a flush
  logic [PATCHES-1:0] owed_q;
  fbp_job_header_t [PATCHES-1:0] owed_header_q;
  logic sending;
  logic send_start;
  logic send_done;
  patch_index_t send_pick;
  patch_index_t send_pick_q;
  fbp_result_header_t send_header;
  logic [PATCHES-1:0] delivered_patch;
  fbp_job_header_t [PATCHES-1:0] delivered_header;

  // two engines never deliver jobs of one patch together
  always_comb begin
    delivered_patch  = '0;
    delivered_header = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (delivered[e]) begin
        delivered_patch[load_header[e].patch[PATCH_INDEX_W-1:0]] = 1'b1;
        delivered_header[load_header[e].patch[PATCH_INDEX_W-1:0]] = load_header[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= '0;
      owed_header_q <= '0;
    end else begin
      for (int p = 0; p < PATCHES; p++) begin
        if (flush[p]) begin
          owed_q[p] <= 1'b0;
        end else if (delivered_patch[p]) begin
          owed_q[p]        <= 1'b1;
          owed_header_q[p] <= delivered_header[p];
        end else if (send_done && (send_pick_q == patch_index_t'(p))) begin
          owed_q[p] <= 1'b0;
        end
      end
    end
  end

  assign send_pick = send_patch_i[PATCH_INDEX_W-1:0];
  assign send_start = !sending && send_i && (32'(send_patch_i) < PATCHES) && owed_q[send_pick] &&
      !halt[send_pick] && !flush[send_pick];

  always_comb begin
    fbp_job_header_t job;
    job                       = owed_header_q[send_pick];
    send_header               = fbp_result_header_t'({FLIT_W / 8{noise_i}});
    send_header.patch         = job.patch;
    send_header.epoch         = job.epoch;
    send_header.window_start  = job.window_start;
    send_header.commit_rounds = job.commit_rounds;
    send_header.final_job     = job.final_job;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_pick_q <= '0;
    end else if (send_start) begin
      send_pick_q <= send_pick;
    end
  end

  always_comb begin
    for (int p = 0; p < PATCHES; p++) begin
      transfer_busy[p] = sending && (send_pick_q == patch_index_t'(p));
    end
  end

  fbp_proof_result_source u_source (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (send_start),
      .header_i (send_header),
      .source_i ('0),
      .flit_go_i(flit_go_i),
      .noise_i  (noise_i),
      .busy_o   (sending),
      .valid_o  (commit_valid),
      .ready_i  (commit_ready),
      .flit_o   (commit_flit),
      .done_o   (send_done)
  );

  // job lemmas on the commit side; the harness holds those of the window manager
  fbp_result_header_t transfer_header;

  assign transfer_header = u_source.header_q;

  if (LEMMAS) begin : g_job_lemma
    for (genvar p = 0; p < PATCHES; p++) begin : g_patch
      stage_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(u_harness.window_stages[p]) + 32'(owed_q[p]) ==
          32'(u_harness.u_window.outstanding_q[p]));

      open_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_harness.u_check.job_open_q[p] == (u_harness.window_open[p] || owed_q[p]));

      owed_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !owed_q[p] || (owed_header_q[p].patch == patch_t'(p) &&
          owed_header_q[p].epoch == epoch[p] &&
          owed_header_q[p].window_start == u_harness.expected_start[p] &&
          owed_header_q[p].commit_rounds == u_harness.expected_commit[p] &&
          owed_header_q[p].final_job == u_harness.expected_final[p]));
    end

    // decision transfer in flight
    transfer_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !sending || (owed_q[send_pick_q] && transfer_header.patch == patch_t'(send_pick_q) &&
        transfer_header.epoch == owed_header_q[send_pick_q].epoch &&
        transfer_header.window_start == owed_header_q[send_pick_q].window_start &&
        transfer_header.commit_rounds == owed_header_q[send_pick_q].commit_rounds &&
        transfer_header.final_job == owed_header_q[send_pick_q].final_job &&
        32'(u_source.length_q) == result_flits(
        32'(transfer_header.commit_rounds)
    ) && u_source.flit_q < u_source.length_q));

    transfer_packet_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_source.held_q &&
        u_harness.u_check.commit_in_packet_q == (sending && u_source.flit_q != '0) &&
        u_harness.u_window.commit_header_q == !u_harness.u_check.commit_in_packet_q);

    transfer_fields_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_harness.u_check.commit_in_packet_q || (
        u_harness.u_check.commit_patch_q == send_pick_q &&
        u_harness.u_check.commit_rounds_q == transfer_header.commit_rounds &&
        u_harness.u_window.commit_patch_q == patch_t'(send_pick_q) &&
        u_harness.u_window.commit_rounds_q == transfer_header.commit_rounds &&
        u_harness.u_window.commit_final_q == transfer_header.final_job));
  end

endmodule
