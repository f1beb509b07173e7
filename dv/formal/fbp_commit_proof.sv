module fbp_commit_proof
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter int unsigned COMMIT_LIMIT = 2,
    parameter int unsigned STALL_LIMIT = 2,
    parameter bit WM_STALLS = 1'b1,
    parameter bit FOCUS = 1'b0,
    parameter int unsigned RESPONSE_BOUND = 24
) (
    input logic clk_i,
    input logic rst_ni,

    // window manager and engines
    input logic    [PATCHES-1:0] issue_i,
    input round_t  [PATCHES-1:0] start_round_i,
    input window_t [PATCHES-1:0] rounds_i,
    input logic    [PATCHES-1:0] final_i,
    input logic                  send_i,
    input logic                  send_stray_i,
    input patch_t                send_patch_i,
    input epoch_t                stray_epoch_i,
    input round_t                stray_round_i,
    input window_t               stray_rounds_i,
    input logic                  stray_final_i,
    input logic    [        7:0] noise_i,
    input logic                  flit_go_i,

    // register unit
    input logic [PATCHES-1:0] fault_i,
    input logic [PATCHES-1:0] flush_request_i,
    input logic [PATCHES-1:0] flush_go_i,
    input round_t [PATCHES-1:0] expected_round_i,
    input stamp_t stamp_i,

    // consumers
    input logic frm_ready_i,
    input logic wm_ready_i
);

  localparam fbp_cfg_t CFG = '{
      patches: PATCHES,
      window_rounds: 2,
      engines: 2,
      msg_width: 6,
      job_stages: 1,
      table_stages: 1,
      result_stages: 1
  };
  localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;

  // register unit
  logic [PATCHES-1:0] halt_q;
  logic [PATCHES-1:0] flush;
  logic [PATCHES-1:0] holding;
  epoch_t [PATCHES-1:0] epoch_q;
  fbp_fault_event_t fault_event;

  fbp_proof_control #(
      .PATCHES(PATCHES),
      .CAUSE  (FAULT_MISSING)
  ) u_control (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fault_i        (fault_i),
      .flush_request_i(flush_request_i),
      .halt_request_i ('0),
      .flush_go_i     (flush_go_i),
      .flush_block_i  (holding),
      .halt_o         (halt_q),
      .flush_o        (flush),
      .epoch_o        (epoch_q),
      .fault_o        (fault_event)
  );

  // window manager: one job outstanding per patch, the next window after the committed rounds
  logic [PATCHES-1:0] outstanding_q;
  logic [PATCHES-1:0] in_flight_q;
  logic [PATCHES-1:0] fresh_q;
  round_t [PATCHES-1:0] next_round_q;
  round_t [PATCHES-1:0] job_first_q;
  window_t [PATCHES-1:0] job_rounds_q;
  logic [PATCHES-1:0] job_final_q;
  epoch_t [PATCHES-1:0] job_epoch_q;
  logic [PATCHES-1:0] issue;
  logic [PATCHES-1:0] transferred;

  // result network
  logic sending;
  logic send_job;
  logic send_stray;
  logic result_valid;
  logic result_ready;
  fbp_result_flit_t result_flit;
  fbp_result_header_t send_header;
  logic [PATCH_INDEX_W-1:0] pick;

  assign pick = send_patch_i[PATCH_INDEX_W-1:0];
  assign send_job = !sending && send_i && (32'(send_patch_i) < PATCHES) && in_flight_q[pick];
  assign send_stray = !sending && !send_job && send_stray_i;

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_issue
    assign issue[patch] = issue_i[patch] && !outstanding_q[patch] && !in_flight_q[patch] &&
        !halt_q[patch];
    assign transferred[patch] = u_check.wm_tail_fire &&
        (u_check.tail_patch == PATCH_INDEX_W'(patch));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      in_flight_q   <= '0;
      fresh_q       <= '1;
      next_round_q  <= '0;
      job_first_q   <= '0;
      job_rounds_q  <= '0;
      job_final_q   <= '0;
      job_epoch_q   <= '0;
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        if (issue[patch]) begin
          round_t first;
          first = fresh_q[patch] ? start_round_i[patch] : next_round_q[patch];
          outstanding_q[patch] <= 1'b1;
          in_flight_q[patch]   <= 1'b1;
          job_first_q[patch]   <= first;
          job_rounds_q[patch]  <= rounds_i[patch];
          job_final_q[patch]   <= final_i[patch];
          job_epoch_q[patch]   <= epoch_q[patch];
          next_round_q[patch]  <= first + round_t'(rounds_i[patch]);
          fresh_q[patch]       <= final_i[patch];
        end else begin
          if (flush[patch]) begin
            outstanding_q[patch] <= 1'b0;
            fresh_q[patch]       <= 1'b1;
          end else if (transferred[patch]) begin
            outstanding_q[patch] <= 1'b0;
          end
          if (send_job && (pick == PATCH_INDEX_W'(patch))) begin
            in_flight_q[patch] <= 1'b0;
          end
        end
      end
    end
  end

  // with FOCUS only patch 0 gets jobs, and the other patches see stray results alone
  if (FOCUS) begin : g_focus
    focus_m :
    assume property (@(posedge clk_i) issue_i[PATCHES-1:1] == '0);
  end

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_job
    rounds_m :
    assume property (@(posedge clk_i)
        rounds_i[patch] >= window_t'(1) && rounds_i[patch] <= window_t'(COMMIT_LIMIT));
  end

  always_comb begin
    send_header = fbp_result_header_t'({FLIT_W / 8{noise_i}});
    if (send_job) begin
      send_header.patch         = patch_t'(pick);
      send_header.epoch         = job_epoch_q[pick];
      send_header.window_start  = job_first_q[pick];
      send_header.commit_rounds = job_rounds_q[pick];
      send_header.final_job     = job_final_q[pick];
    end else begin
      send_header.patch         = send_patch_i;
      send_header.epoch         = stray_epoch_i;
      send_header.window_start  = stray_round_i;
      send_header.commit_rounds = stray_rounds_i;
      send_header.final_job     = stray_final_i;
    end
  end

  fbp_proof_result_source u_source (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (send_job || send_stray),
      .header_i (send_header),
      .source_i ('0),
      .flit_go_i(flit_go_i),
      .noise_i  (noise_i),
      .busy_o   (sending),
      .valid_o  (result_valid),
      .ready_i  (result_ready),
      .flit_o   (result_flit),
      .done_o   ()
  );

  // a stray result carries an epoch from before the patch's last flushes, or no patch
  stray_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !send_stray || 32'(send_patch_i) >= PATCHES ||
      ((epoch_q[pick] - stray_epoch_i) >= epoch_t'(1) &&
       (epoch_q[pick] - stray_epoch_i) <= epoch_t'(100)));

  stray_rounds_m :
  assume property (@(posedge clk_i)
      stray_rounds_i >= window_t'(1) && stray_rounds_i <= window_t'(COMMIT_LIMIT));

  // the frame consumer and the window manager stall for fewer than STALL_LIMIT cycles in a row
  fbp_proof_stall #(
      .PORTS(2),
      .LIMIT(STALL_LIMIT)
  ) u_stall (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_i({frm_ready_i, wm_ready_i})
  );

  // without WM_STALLS the window manager is ready in every cycle, as its commit port is
  if (!WM_STALLS) begin : g_wm_ready
    wm_ready_m :
    assume property (@(posedge clk_i) wm_ready_i);
  end

  // the unit under proof
  fbp_frm_req_t frm_req;
  fbp_frm_rsp_t frm_rsp;
  logic wm_valid;
  fbp_result_flit_t wm_flit;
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
      .stamp_i         (stamp_i),
      .epoch_i         (epoch_q),
      .patch_halt_i    (halt_q),
      .flush_i         (flush),
      .fault_i         (fault_event),
      .expected_round_i(expected_round_i),
      .frm_req_o       (frm_req),
      .frm_rsp_i       (frm_rsp),
      .wm_valid_o      (wm_valid),
      .wm_ready_i      (wm_ready_i),
      .wm_flit_o       (wm_flit),
      .holding_o       (holding),
      .count_commit_o  (),
      .count_failure_o (),
      .count_late_o    (),
      .count_stale_o   (),
      .latency_valid_o (),
      .latency_patch_o (),
      .latency_o       ()
  );

  fbp_commit_check #(
      .CFG           (CFG),
      .RESPONSE_BOUND(RESPONSE_BOUND)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .result_valid_i(result_valid),
      .result_ready_i(result_ready),
      .result_flit_i (result_flit),
      .epoch_i       (epoch_q),
      .patch_halt_i  (halt_q),
      .flush_i       (flush),
      .frm_req_i     (frm_req),
      .frm_rsp_i     (frm_rsp),
      .wm_valid_i    (wm_valid),
      .wm_ready_i    (wm_ready_i),
      .wm_flit_i     (wm_flit)
  );

  // reach: a second decision record of patch 0
  fbp_frame_record_t record_out;
  logic [1:0] first_records_q;

  assign record_out = fbp_frame_record_t'(frm_req.tdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_records_q <= '0;
    end else if (frm_req.tvalid && frm_rsp.tready && !record_out.fault &&
                 record_out.patch == '0 && first_records_q != 2'd3) begin
      first_records_q <= first_records_q + 1'b1;
    end
  end

  // The cover names rst_ni itself, because with disable iff it was reported reached at a step
  // that was held in reset.
  second_record_c :
  cover property (@(posedge clk_i) rst_ni && first_records_q == 2'd2);

  // every live job's decisions are transferred before the next job of its patch, while its
  // record may still wait for the frame port
  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_model
    issued_after_transfer_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        outstanding_q[patch] || !u_check.owe_transfer_q[patch]);
  end

endmodule
