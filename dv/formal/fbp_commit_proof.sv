module fbp_commit_proof
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter int unsigned COMMIT_LIMIT = 2,
    parameter int unsigned STALL_LIMIT = 2,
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
  localparam int unsigned FLIT_COUNT_W = $clog2(MAX_RESULT_FLITS + 1);
  localparam int unsigned STALL_W = $clog2(STALL_LIMIT + 1) + 1;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // patch control: a fault or a flush request halts the patch until its flush pulse
  logic [PATCHES-1:0] halt_q;
  logic [PATCHES-1:0] flush;
  logic [PATCHES-1:0] holding;
  epoch_t [PATCHES-1:0] epoch_q;
  fbp_fault_event_t fault_event;
  logic [PATCH_INDEX_W-1:0] fault_patch;

  assign flush = halt_q & flush_go_i & ~holding;

  always_comb begin
    fault_patch = '0;
    for (int patch = PATCHES - 1; patch >= 0; patch--) begin
      if (fault_i[patch]) begin
        fault_patch = PATCH_INDEX_W'(patch);
      end
    end
    fault_event       = '0;
    fault_event.valid = |fault_i;
    fault_event.patch = patch_t'(fault_patch);
    fault_event.cause = FAULT_MISSING;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q  <= '0;
      epoch_q <= '0;
    end else begin
      for (int patch = 0; patch < PATCHES; patch++) begin
        if (flush[patch]) begin
          halt_q[patch]  <= 1'b0;
          epoch_q[patch] <= epoch_q[patch] + 1'b1;
        end else if (flush_request_i[patch] ||
                     (fault_event.valid && (fault_patch == PATCH_INDEX_W'(patch)))) begin
          halt_q[patch] <= 1'b1;
        end
      end
    end
  end

  // one fault event per cycle
  one_fault_m :
  assume property (@(posedge clk_i) (fault_i & (fault_i - 1'b1)) == '0);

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

  // result sender, one packet at a time as the result network's arbiter delivers them
  logic sending_q;
  logic stray_q;
  logic [PATCH_INDEX_W-1:0] send_patch_q;
  fbp_result_header_t header_q;
  logic [FLIT_COUNT_W-1:0] flit_q;
  logic [FLIT_COUNT_W-1:0] length_q;
  logic held_q;
  logic send_job;
  logic send_stray;
  logic result_valid;
  logic result_ready;
  fbp_result_flit_t result_flit;
  logic result_last;
  logic [PATCH_INDEX_W-1:0] pick;

  assign pick = send_patch_i[PATCH_INDEX_W-1:0];
  assign send_job = !sending_q && send_i && (32'(send_patch_i) < PATCHES) && in_flight_q[pick];
  assign send_stray = !sending_q && !send_job && send_stray_i;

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

  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_job
    rounds_m :
    assume property (@(posedge clk_i)
        rounds_i[patch] >= window_t'(1) && rounds_i[patch] <= window_t'(COMMIT_LIMIT));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q    <= 1'b0;
      stray_q      <= 1'b0;
      send_patch_q <= '0;
      header_q     <= '0;
      flit_q       <= '0;
      length_q     <= '0;
      held_q       <= 1'b0;
    end else begin
      held_q <= result_valid && !result_ready;
      if (send_job || send_stray) begin
        fbp_result_header_t header;
        header = fbp_result_header_t'({FLIT_W / 8{noise_i}});
        if (send_job) begin
          header.patch         = patch_t'(pick);
          header.epoch         = job_epoch_q[pick];
          header.window_start  = job_first_q[pick];
          header.commit_rounds = job_rounds_q[pick];
          header.final_job     = job_final_q[pick];
        end else begin
          header.patch         = send_patch_i;
          header.epoch         = stray_epoch_i;
          header.window_start  = stray_round_i;
          header.commit_rounds = stray_rounds_i;
          header.final_job     = stray_final_i;
        end
        sending_q    <= 1'b1;
        stray_q      <= send_stray;
        send_patch_q <= pick;
        header_q     <= header;
        flit_q       <= '0;
        length_q     <= FLIT_COUNT_W'(result_flits(32'(header.commit_rounds)));
      end else if (result_valid && result_ready) begin
        flit_q <= flit_q + 1'b1;
        if (result_last) begin
          sending_q <= 1'b0;
        end
      end
    end
  end

  assign result_valid = sending_q && (flit_go_i || held_q);
  assign result_last  = (flit_q + 1'b1) == length_q;

  always_comb begin
    result_flit        = '0;
    result_flit.source = '0;
    result_flit.last   = result_last;
    result_flit.data   = (flit_q == '0) ? FLIT_W'(header_q) : {FLIT_W / 8{noise_i}};
  end

  // a stray result carries an epoch from before the patch's last flushes, or no patch
  stray_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !send_stray || 32'(send_patch_i) >= PATCHES ||
      ((epoch_q[pick] - stray_epoch_i) >= epoch_t'(1) &&
       (epoch_q[pick] - stray_epoch_i) <= epoch_t'(100)));

  stray_rounds_m :
  assume property (@(posedge clk_i)
      stray_rounds_i >= window_t'(1) && stray_rounds_i <= window_t'(COMMIT_LIMIT));

  // consumers stall for at most STALL_LIMIT cycles in a row
  logic [STALL_W-1:0] frm_stall_q;
  logic [STALL_W-1:0] wm_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frm_stall_q <= '0;
      wm_stall_q  <= '0;
    end else begin
      frm_stall_q <= frm_ready_i ? '0 : frm_stall_q + 1'b1;
      wm_stall_q  <= wm_ready_i ? '0 : wm_stall_q + 1'b1;
    end
  end

  stall_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      32'(frm_stall_q) < STALL_LIMIT && 32'(wm_stall_q) < STALL_LIMIT);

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

  // every result of a live job is delivered before the next job of its patch
  for (genvar patch = 0; patch < PATCHES; patch++) begin : g_model
    issued_after_commit_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        outstanding_q[patch] || !u_check.owe_record_q[patch]);
  end

endmodule
