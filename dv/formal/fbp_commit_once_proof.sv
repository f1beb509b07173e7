module fbp_commit_once_proof
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter int unsigned ENGINES = 2,
    parameter int unsigned ROUND_COUNT_W = 5,
    parameter int unsigned STALL_LIMIT = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // round source
    input logic                     det_valid_i,
    input patch_t                   det_patch_i,
    input logic                     det_last_i,
    input logic [ROUND_COUNT_W-1:0] det_start_round_i,
    input stamp_t                   det_stamp_i,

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
    input logic                        job_ready_i,
    input logic    [ENGINES-1:0]       run_i,
    input logic                        send_i,
    input engine_t                     send_engine_i,
    input logic    [ENGINES-1:0]       drop_i,
    input logic                        flit_go_i,
    input logic    [            7:0]   noise_i,

    // record consumer
    input logic frm_ready_i,

    // data read from the memories other than the round field
    input logic [MECHS_PER_ROUND-1:0] ram_noise_i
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
  localparam int unsigned FLIT_COUNT_W = $clog2(MAX_RESULT_FLITS + 1);
  localparam int unsigned STALL_W = $clog2(STALL_LIMIT + 1) + 1;

  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;
  typedef logic [ENGINE_INDEX_W-1:0] engine_index_t;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // window length and commit depth are taken in the first cycle and held
  window_t [PATCHES-1:0] window_q;
  window_t [PATCHES-1:0] commit_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      window_q <= window_i;
      commit_q <= commit_i;
    end
  end

  for (genvar p = 0; p < PATCHES; p++) begin : g_setting
    setting_m :
    assume property (@(posedge clk_i)
        window_q[p] >= window_t'(2) && window_q[p] <= window_t'(3) &&
        commit_q[p] >= window_t'(1) && commit_q[p] < window_q[p]);
  end

  // register unit: a fault or a flush request halts the patch until its flush
  logic [PATCHES-1:0] halt_q;
  logic [PATCHES-1:0] flush;
  logic [PATCHES-1:0] packet_busy;
  logic [PATCHES-1:0] holding;
  fbp_fault_event_t window_fault;
  fbp_fault_event_t fault_event;
  patch_index_t fault_patch;

  assign flush = halt_q & flush_go_i & ~packet_busy & ~holding;

  always_comb begin
    fault_patch = '0;
    for (int p = PATCHES - 1; p >= 0; p--) begin
      if (fault_i[p]) begin
        fault_patch = patch_index_t'(p);
      end
    end
    fault_event       = '0;
    fault_event.valid = |fault_i;
    fault_event.patch = patch_t'(fault_patch);
    fault_event.cause = FAULT_SOFTWARE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= '0;
    end else begin
      for (int p = 0; p < PATCHES; p++) begin
        if (flush[p]) begin
          halt_q[p] <= 1'b0;
        end else if (flush_request_i[p] || fault_i[p] ||
                     (window_fault.valid && (32'(window_fault.patch) == p))) begin
          halt_q[p] <= 1'b1;
        end
      end
    end
  end

  one_fault_m :
  assume property (@(posedge clk_i) (fault_i & (fault_i - 1'b1)) == '0);

  // round source: rounds of an experiment count up from a free start, and a start follows an end
  logic [PATCHES-1:0][ROUND_COUNT_W-1:0] next_round_q;
  logic [PATCHES-1:0] armed_q;
  patch_index_t det_patch;
  fbp_det_round_t det_round;
  logic det_ready;

  assign det_patch = det_patch_i[PATCH_INDEX_W-1:0];

  always_comb begin
    det_round            = '0;
    det_round.patch      = det_patch_i;
    det_round.start      = armed_q[det_patch];
    det_round.last_round = det_last_i;
    det_round.stamp      = det_stamp_i;
    det_round.round      = round_t'(armed_q[det_patch] ? det_start_round_i : next_round_q[det_patch]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_round_q <= '0;
      armed_q      <= '1;
    end else begin
      for (int p = 0; p < PATCHES; p++) begin
        if (flush[p]) begin
          armed_q[p] <= 1'b1;
        end else if (det_valid_i && det_ready && (det_patch == patch_index_t'(p))) begin
          next_round_q[p] <= ROUND_COUNT_W'(det_round.round) + 1'b1;
          armed_q[p]      <= det_last_i;
        end
      end
    end
  end

  // the ingress passes rounds only of running patches, and never more than the window memory holds
  source_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !det_valid_i || (32'(det_patch_i) < PATCHES && !halt_q[det_patch] &&
      32'(DET_SLOTS'(u_check.tail_q[det_patch] - u_check.released_q[det_patch])) < DET_SLOTS));

  // scheduler: any waiting request on any engine that holds no job
  fbp_job_request_t [PATCHES-1:0] request;
  fbp_job_grant_t grant;
  logic [ENGINES-1:0] engine_free;
  patch_index_t grant_patch;
  engine_index_t grant_engine;

  assign grant_patch  = grant_patch_i[PATCH_INDEX_W-1:0];
  assign grant_engine = grant_engine_i[ENGINE_INDEX_W-1:0];

  always_comb begin
    grant        = '0;
    grant.valid  = grant_valid_i && (32'(grant_patch_i) < PATCHES) &&
        (32'(grant_engine_i) < ENGINES) && request[grant_patch].valid && engine_free[grant_engine];
    grant.patch  = grant_patch_i;
    grant.engine = grant_engine_i;
  end

  // result network state, the engines' epochs
  logic sending_q;
  engine_index_t send_pick_q;
  logic send_done;
  epoch_t [PATCHES-1:0] epoch;

  // engines: a job slot that takes the packet and a result slot that returns it
  logic job_valid;
  fbp_job_flit_t job_flit;
  logic job_fire;
  logic job_in_packet_q;
  fbp_job_header_t job_header;
  engine_index_t job_dest;

  logic [ENGINES-1:0] pending_q;
  logic [ENGINES-1:0] loaded_q;
  logic [ENGINES-1:0] result_q;
  fbp_job_header_t [ENGINES-1:0] load_header_q;
  fbp_job_header_t [ENGINES-1:0] result_header_q;
  logic [ENGINES-1:0] stale;
  logic [ENGINES-1:0] dropped;

  assign job_fire   = job_valid && job_ready_i;
  assign job_header = fbp_job_header_t'(job_flit.data);
  assign job_dest   = job_flit.dest[ENGINE_INDEX_W-1:0];

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      engine_free[e] = !pending_q[e] && !loaded_q[e];
      stale[e] = result_header_q[e].epoch !=
          epoch[result_header_q[e].patch[PATCH_INDEX_W-1:0]];
      dropped[e] = result_q[e] && drop_i[e] && stale[e] && !(sending_q && send_pick_q == e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_in_packet_q <= 1'b0;
      pending_q       <= '0;
      loaded_q        <= '0;
      result_q        <= '0;
      load_header_q   <= '0;
      result_header_q <= '0;
    end else begin
      if (job_fire) begin
        job_in_packet_q <= !job_flit.last;
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (grant.valid && (grant_engine == engine_index_t'(e))) begin
          pending_q[e] <= 1'b1;
        end
        if (job_fire && (job_dest == engine_index_t'(e))) begin
          if (!job_in_packet_q) begin
            load_header_q[e] <= job_header;
          end
          if (job_flit.last) begin
            pending_q[e] <= 1'b0;
            loaded_q[e]  <= 1'b1;
          end
        end
        if (loaded_q[e] && !result_q[e] && run_i[e]) begin
          loaded_q[e]        <= 1'b0;
          result_q[e]        <= 1'b1;
          result_header_q[e] <= load_header_q[e];
        end
        if (dropped[e] || (send_done && (send_pick_q == engine_index_t'(e)))) begin
          result_q[e] <= 1'b0;
        end
      end
    end
  end

  // result network: one whole packet at a time, with gaps, held while stalled
  function automatic logic [FLIT_COUNT_W-1:0] packet_length(window_t rounds);
    logic [FLIT_COUNT_W-1:0] length;
    length = '0;
    for (int k = 1; k <= MAX_WINDOW; k++) begin
      if (int'(rounds) == k) begin
        length = FLIT_COUNT_W'(result_flits(k));
      end
    end
    return length;
  endfunction

  fbp_result_header_t send_header_q;
  logic [FLIT_COUNT_W-1:0] flit_q;
  logic [FLIT_COUNT_W-1:0] length_q;
  logic held_q;
  logic send_start;
  engine_index_t send_pick;
  logic result_valid;
  logic result_ready;
  logic result_last;
  fbp_result_flit_t result_flit;

  assign send_pick = send_engine_i[ENGINE_INDEX_W-1:0];
  assign send_start = !sending_q && send_i && (32'(send_engine_i) < ENGINES) &&
      result_q[send_pick] && !dropped[send_pick];
  assign result_valid = sending_q && (flit_go_i || held_q);
  assign result_last = (flit_q + 1'b1) == length_q;
  assign send_done = result_valid && result_ready && result_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q     <= 1'b0;
      send_pick_q   <= '0;
      send_header_q <= '0;
      flit_q        <= '0;
      length_q      <= '0;
      held_q        <= 1'b0;
    end else begin
      held_q <= result_valid && !result_ready;
      if (send_start) begin
        fbp_result_header_t header;
        fbp_job_header_t job;
        job                  = result_header_q[send_pick];
        header               = fbp_result_header_t'({FLIT_W / 8{noise_i}});
        header.patch         = job.patch;
        header.epoch         = job.epoch;
        header.window_start  = job.window_start;
        header.commit_rounds = job.commit_rounds;
        header.final_job     = job.final_job;
        header.engine        = engine_t'(send_pick);
        sending_q     <= 1'b1;
        send_pick_q   <= send_pick;
        send_header_q <= header;
        flit_q        <= '0;
        length_q      <= packet_length(job.commit_rounds);
      end else if (result_valid && result_ready) begin
        flit_q <= flit_q + 1'b1;
        if (result_last) begin
          sending_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    result_flit        = '0;
    result_flit.source = engine_t'(send_pick_q);
    result_flit.last   = result_last;
    result_flit.data   = (flit_q == '0) ? FLIT_W'(send_header_q) : {FLIT_W / 8{noise_i}};
  end

  // the record consumer stalls for at most STALL_LIMIT cycles in a row, and the job network too
  logic [STALL_W-1:0] frm_stall_q;
  logic [STALL_W-1:0] job_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frm_stall_q <= '0;
      job_stall_q <= '0;
    end else begin
      frm_stall_q <= frm_ready_i ? '0 : frm_stall_q + 1'b1;
      job_stall_q <= job_ready_i ? '0 : job_stall_q + 1'b1;
    end
  end

  stall_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      32'(frm_stall_q) < STALL_LIMIT && 32'(job_stall_q) < STALL_LIMIT);

  // the units under proof
  logic commit_valid;
  logic commit_ready;
  fbp_result_flit_t commit_flit;
  fbp_frm_req_t frm_req;
  fbp_frm_rsp_t frm_rsp;
  fbp_table_flit_t table_flit;

  assign frm_rsp.tready = frm_ready_i;
  assign table_flit = '0;

  fbp_window_mgr #(
      .CFG(CFG)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .det_valid_i   (det_valid_i),
      .det_ready_o   (det_ready),
      .det_round_i   (det_round),
      .patch_window_i(window_q),
      .patch_commit_i(commit_q),
      .patch_halt_i  (halt_q),
      .flush_i       (flush),
      .request_o     (request),
      .grant_i       (grant),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready_i),
      .job_flit_o    (job_flit),
      .commit_valid_i(commit_valid),
      .commit_ready_o(commit_ready),
      .commit_flit_i (commit_flit),
      .epoch_o       (epoch),
      .packet_busy_o (packet_busy),
      .final_done_o  (),
      .outstanding_o (),
      .slot_busy_o   (),
      .fault_o       (window_fault),
      .count_job_o   ()
  );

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
      .patch_halt_i    (halt_q),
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

  fbp_commit_once_check #(
      .CFG           (CFG),
      .CHECK_RECORDS (1'b1),
      .CHECK_RESPONSE(1'b0)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .det_valid_i   (det_valid_i),
      .det_ready_i   (det_ready),
      .det_round_i   (det_round),
      .patch_window_i(window_q),
      .patch_commit_i(commit_q),
      .patch_halt_i  (halt_q),
      .flush_i       (flush),
      .epoch_i       (epoch),
      .job_valid_i   (job_valid),
      .job_ready_i   (job_ready_i),
      .job_flit_i    (job_flit),
      .commit_valid_i(commit_valid),
      .commit_ready_i(commit_ready),
      .commit_flit_i (commit_flit),
      .frm_req_i     (frm_req),
      .frm_rsp_i     (frm_rsp)
  );

endmodule
