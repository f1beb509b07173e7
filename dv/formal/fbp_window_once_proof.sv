module fbp_window_once_proof
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter int unsigned ENGINES = 2,
    parameter int unsigned STALL_LIMIT = 2,
    parameter bit LEMMAS = 1'b1,
    parameter logic [8:0] COVERS = '1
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
    input logic         job_ready_i,
    input logic         send_i,
    input patch_t       send_patch_i,
    input logic         flit_go_i,
    input logic   [7:0] noise_i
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

  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;
  typedef logic [ENGINE_INDEX_W-1:0] engine_index_t;

  // window length and commit depth are taken in reset and held
  window_t [PATCHES-1:0] window_q;
  window_t [PATCHES-1:0] commit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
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

  // register unit, with the window manager's overflow fault as one more halt
  logic [PATCHES-1:0] halt;
  logic [PATCHES-1:0] flush;
  logic [PATCHES-1:0] packet_busy;
  logic [PATCHES-1:0] transfer_busy;
  logic [PATCHES-1:0] window_halt;
  fbp_fault_event_t window_fault;

  always_comb begin
    for (int p = 0; p < PATCHES; p++) begin
      window_halt[p] = window_fault.valid && (32'(window_fault.patch) == p);
    end
  end

  fbp_proof_control #(
      .PATCHES(PATCHES),
      .CAUSE  (FAULT_SOFTWARE)
  ) u_control (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fault_i        (fault_i),
      .flush_request_i(flush_request_i),
      .halt_request_i (window_halt),
      .flush_go_i     (flush_go_i),
      .flush_block_i  (packet_busy | transfer_busy),
      .halt_o         (halt),
      .flush_o        (flush),
      .epoch_o        (),
      .fault_o        ()
  );

  // round source
  fbp_det_round_t det_round;
  logic det_ready;

  fbp_proof_rounds #(
      .PATCHES(PATCHES)
  ) u_rounds (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .det_valid_i      (det_valid_i),
      .det_patch_i      (det_patch_i),
      .det_last_i       (det_last_i),
      .det_start_round_i(det_start_round_i),
      .det_stamp_i      (det_stamp_i),
      .det_ready_i      (det_ready),
      .halt_i           (halt),
      .flush_i          (flush),
      .held_i           (u_check.held_rounds),
      .det_round_o      (det_round)
  );

  // scheduler: any waiting request on any engine that is not taking a packet
  fbp_job_request_t [PATCHES-1:0] request;
  fbp_job_grant_t grant;
  logic [ENGINES-1:0] pending_q;
  patch_index_t grant_patch;
  engine_index_t grant_engine;

  assign grant_patch  = grant_patch_i[PATCH_INDEX_W-1:0];
  assign grant_engine = grant_engine_i[ENGINE_INDEX_W-1:0];

  always_comb begin
    grant = '0;
    grant.valid  = grant_valid_i && (32'(grant_patch_i) < PATCHES) &&
        (32'(grant_engine_i) < ENGINES) && request[grant_patch].valid && !pending_q[grant_engine];
    grant.patch = grant_patch_i;
    grant.engine = grant_engine_i;
  end

  // engines: each takes the packet addressed to it and hands the job's fields to the commit side
  logic job_valid;
  fbp_job_flit_t job_flit;
  logic job_fire;
  logic job_in_packet_q;
  fbp_job_header_t job_header;
  engine_index_t job_dest;
  fbp_job_header_t [ENGINES-1:0] load_header_q;

  assign job_fire   = job_valid && job_ready_i;
  assign job_header = fbp_job_header_t'(job_flit.data);
  assign job_dest   = job_flit.dest[ENGINE_INDEX_W-1:0];

  // commit side: one decision transfer owed per delivered job, sent whole, dropped by a flush
  logic [PATCHES-1:0] owed_q;
  fbp_job_header_t [PATCHES-1:0] owed_header_q;
  logic sending;
  logic send_start;
  logic send_done;
  patch_index_t send_pick;
  patch_index_t send_pick_q;
  fbp_result_header_t send_header;
  logic commit_valid;
  logic commit_ready;
  fbp_result_flit_t commit_flit;
  fbp_job_header_t delivered;
  patch_index_t delivered_patch;

  assign delivered = load_header_q[job_dest];
  assign delivered_patch = delivered.patch[PATCH_INDEX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_in_packet_q <= 1'b0;
      pending_q       <= '0;
      load_header_q   <= '0;
      owed_q          <= '0;
      owed_header_q   <= '0;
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
          end
        end
      end
      for (int p = 0; p < PATCHES; p++) begin
        if (flush[p]) begin
          owed_q[p] <= 1'b0;
        end else if (job_fire && job_in_packet_q && job_flit.last &&
                     (delivered_patch == patch_index_t'(p))) begin
          owed_q[p]        <= 1'b1;
          owed_header_q[p] <= delivered;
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

  // the job network stalls for fewer than STALL_LIMIT cycles in a row
  fbp_proof_stall #(
      .PORTS(1),
      .LIMIT(STALL_LIMIT)
  ) u_stall (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_i(job_ready_i)
  );

  // the unit under proof
  epoch_t [PATCHES-1:0] epoch;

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
      .patch_halt_i  (halt),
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

  fbp_commit_once_check #(
      .CFG           (CFG),
      .CHECK_RECORDS (1'b0),
      .CHECK_RESPONSE(1'b0)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .det_valid_i   (det_valid_i),
      .det_ready_i   (det_ready),
      .det_round_i   (det_round),
      .patch_window_i(window_q),
      .patch_commit_i(commit_q),
      .patch_halt_i  (halt),
      .flush_i       (flush),
      .epoch_i       (epoch),
      .job_valid_i   (job_valid),
      .job_ready_i   (job_ready_i),
      .job_flit_i    (job_flit),
      .commit_valid_i(commit_valid),
      .commit_ready_i(commit_ready),
      .commit_flit_i (commit_flit),
      .frm_req_i     ('0),
      .frm_rsp_i     ('0)
  );

  `include "fbp_commit_once_reach.svh"

endmodule
