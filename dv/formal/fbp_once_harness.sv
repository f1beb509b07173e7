module fbp_once_harness
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter int unsigned ENGINES = 2,
    parameter int unsigned STALL_LIMIT = 2,
    parameter bit CHECK_RECORDS = 1'b0,
    parameter bit LEMMAS = 1'b1,
    parameter logic [8:0] COVERS = '1,
    parameter bit FOCUS = 1'b0,
    localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1,
    localparam int unsigned ENGINE_INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1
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
    input  window_t          [PATCHES-1:0] window_i,
    input  window_t          [PATCHES-1:0] commit_i,
    input  logic             [PATCHES-1:0] flush_request_i,
    input  logic             [PATCHES-1:0] fault_i,
    input  logic             [PATCHES-1:0] flush_go_i,
    input  logic             [PATCHES-1:0] flush_block_i,
    output logic             [PATCHES-1:0] halt_o,
    output logic             [PATCHES-1:0] flush_o,
    output epoch_t           [PATCHES-1:0] epoch_o,
    output fbp_fault_event_t               fault_o,

    // scheduler
    input logic                  grant_valid_i,
    input patch_t                grant_patch_i,
    input engine_t               grant_engine_i,
    input logic    [ENGINES-1:0] engine_busy_i,

    // job network and the engines' job slots
    input  logic            [ENGINES-1:0] job_ready_i,
    output logic            [ENGINES-1:0] delivered_o,
    output fbp_job_header_t [ENGINES-1:0] load_header_o,

    // decisions back from the commit side
    input  logic             commit_valid_i,
    output logic             commit_ready_o,
    input  fbp_result_flit_t commit_flit_i,

    // decision records, checked when CHECK_RECORDS is set
    input fbp_frm_req_t frm_req_i,
    input fbp_frm_rsp_t frm_rsp_i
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

  // cover runs may keep every patch but patch 0 idle and use engine 0 alone, because a trace
  // found under these extra assumptions is also a trace of the proof
  if (FOCUS) begin : g_focus
    focus_m :
    assume property (@(posedge clk_i)
        (!det_valid_i || det_patch_i == '0) && (fault_i >> 1) == '0 &&
        (flush_request_i >> 1) == '0 && (!grant_valid_i || grant_engine_i == '0));
  end

  // register unit, with the window manager's overflow fault as one more halt
  logic [PATCHES-1:0] halt;
  logic [PATCHES-1:0] flush;
  logic [PATCHES-1:0] packet_busy;
  logic [PATCHES-1:0] window_halt;
  fbp_fault_event_t window_fault;

  always_comb begin
    for (int p = 0; p < PATCHES; p++) begin
      window_halt[p] = window_fault.valid && (32'(window_fault.patch) == p);
    end
  end

  fbp_proof_control #(
      .PATCHES(PATCHES),
      .CAUSE  (FAULT_MISSING)
  ) u_control (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fault_i        (fault_i),
      .flush_request_i(flush_request_i),
      .halt_request_i (window_halt),
      .flush_go_i     (flush_go_i),
      .flush_block_i  (packet_busy | flush_block_i),
      .halt_o         (halt),
      .flush_o        (flush),
      .epoch_o        (),
      .fault_o        (fault_o)
  );

  assign halt_o  = halt;
  assign flush_o = flush;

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

  // scheduler: any waiting request on any engine that holds no job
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
        (32'(grant_engine_i) < ENGINES) && request[grant_patch].valid &&
        !pending_q[grant_engine] && !engine_busy_i[grant_engine];
    grant.patch = grant_patch_i;
    grant.engine = grant_engine_i;
  end

  // engines: each takes the packet of its own stream and keeps its header
  logic [ENGINES-1:0] job_valid;
  fbp_job_flit_t [ENGINES-1:0] job_flit;
  logic [ENGINES-1:0] job_fire;
  fbp_job_header_t [ENGINES-1:0] load_header_q;

  assign job_fire = job_valid & job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      load_header_q <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (grant.valid && (grant_engine == engine_index_t'(e))) begin
          pending_q[e] <= 1'b1;
        end
        if (job_fire[e]) begin
          if (!u_check.job_in_packet_q[e]) begin
            load_header_q[e] <= fbp_job_header_t'(job_flit[e].data);
          end
          if (job_flit[e].last) begin
            pending_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      delivered_o[e] = job_fire[e] && job_flit[e].last && u_check.job_in_packet_q[e];
    end
  end

  assign load_header_o = load_header_q;

  // the job network stalls for fewer than STALL_LIMIT cycles in a row
  fbp_proof_stall #(
      .PORTS(ENGINES),
      .LIMIT(STALL_LIMIT)
  ) u_stall (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_i(job_ready_i)
  );

  // the unit under proof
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
      .commit_valid_i(commit_valid_i),
      .commit_ready_o(commit_ready_o),
      .commit_flit_i (commit_flit_i),
      .epoch_o       (epoch_o),
      .packet_busy_o (packet_busy),
      .final_done_o  (),
      .outstanding_o (),
      .slot_busy_o   (),
      .fault_o       (window_fault),
      .count_job_o   ()
  );

  fbp_commit_once_check #(
      .CFG           (CFG),
      .CHECK_RECORDS (CHECK_RECORDS),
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
      .epoch_i       (epoch_o),
      .job_valid_i   (job_valid),
      .job_ready_i   (job_ready_i),
      .job_flit_i    (job_flit),
      .commit_valid_i(commit_valid_i),
      .commit_ready_i(commit_ready_o),
      .commit_flit_i (commit_flit_i),
      .frm_req_i     (frm_req_i),
      .frm_rsp_i     (frm_rsp_i)
  );

  `include "fbp_commit_once_reach.svh"
  `include "fbp_once_job_lemmas.svh"

endmodule
