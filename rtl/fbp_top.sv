module fbp_top
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   s_axis_syn_tvalid,
    output logic                   s_axis_syn_tready,
    input  logic [AXIS_DATA_W-1:0] s_axis_syn_tdata,
    input  logic [ SYN_USER_W-1:0] s_axis_syn_tuser,
    input  logic                   s_axis_syn_tlast,

    output logic                   m_axis_frm_tvalid,
    input  logic                   m_axis_frm_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_frm_tdata,
    output logic                   m_axis_frm_tlast,

    input  logic                    s_axi_prof_awvalid,
    output logic                    s_axi_prof_awready,
    input  logic [    AXI_ID_W-1:0] s_axi_prof_awid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_prof_awaddr,
    input  logic [             7:0] s_axi_prof_awlen,
    input  logic [             2:0] s_axi_prof_awsize,
    input  logic [             1:0] s_axi_prof_awburst,
    input  logic                    s_axi_prof_wvalid,
    output logic                    s_axi_prof_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_prof_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_prof_wstrb,
    input  logic                    s_axi_prof_wlast,
    output logic                    s_axi_prof_bvalid,
    input  logic                    s_axi_prof_bready,
    output logic [    AXI_ID_W-1:0] s_axi_prof_bid,
    output logic [             1:0] s_axi_prof_bresp,

    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic                    s_apb_pready,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pslverr,

    output logic irq_o
);

  localparam int unsigned P = CFG.patches;
  localparam int unsigned E = CFG.engines;
  localparam int unsigned REPLICAS = E + 2;
  localparam int unsigned FAULT_SOURCES = 2;
  localparam int unsigned PHASE_COUNT_W = PHASE_W + 1;

  // reset
  logic rst_n;

  fbp_reset_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // port structs
  fbp_syn_req_t   syn_req;
  fbp_syn_rsp_t   syn_rsp;
  fbp_frm_req_t   frm_req;
  fbp_frm_rsp_t   frm_rsp;
  fbp_axi_w_req_t axi_req;
  fbp_axi_w_rsp_t axi_rsp;
  fbp_apb_req_t   apb_req;
  fbp_apb_rsp_t   apb_rsp;

  always_comb begin
    syn_req        = '0;
    syn_req.tvalid = s_axis_syn_tvalid;
    syn_req.tdata  = s_axis_syn_tdata;
    syn_req.tuser  = fbp_syn_user_t'(s_axis_syn_tuser);
    syn_req.tlast  = s_axis_syn_tlast;
  end

  assign s_axis_syn_tready = syn_rsp.tready;

  assign m_axis_frm_tvalid = frm_req.tvalid;
  assign m_axis_frm_tdata  = frm_req.tdata;
  assign m_axis_frm_tlast  = frm_req.tlast;
  assign frm_rsp.tready    = m_axis_frm_tready;

  always_comb begin
    axi_req         = '0;
    axi_req.awvalid = s_axi_prof_awvalid;
    axi_req.awid    = s_axi_prof_awid;
    axi_req.awaddr  = s_axi_prof_awaddr;
    axi_req.awlen   = s_axi_prof_awlen;
    axi_req.awsize  = s_axi_prof_awsize;
    axi_req.awburst = s_axi_prof_awburst;
    axi_req.wvalid  = s_axi_prof_wvalid;
    axi_req.wdata   = s_axi_prof_wdata;
    axi_req.wstrb   = s_axi_prof_wstrb;
    axi_req.wlast   = s_axi_prof_wlast;
    axi_req.bready  = s_axi_prof_bready;
  end

  assign s_axi_prof_awready = axi_rsp.awready;
  assign s_axi_prof_wready  = axi_rsp.wready;
  assign s_axi_prof_bvalid  = axi_rsp.bvalid;
  assign s_axi_prof_bid     = axi_rsp.bid;
  assign s_axi_prof_bresp   = axi_rsp.bresp;

  always_comb begin
    apb_req         = '0;
    apb_req.psel    = s_apb_psel;
    apb_req.penable = s_apb_penable;
    apb_req.pwrite  = s_apb_pwrite;
    apb_req.paddr   = s_apb_paddr;
    apb_req.pwdata  = s_apb_pwdata;
    apb_req.pstrb   = s_apb_pstrb;
    apb_req.pprot   = s_apb_pprot;
  end

  assign s_apb_pready  = apb_rsp.pready;
  assign s_apb_prdata  = apb_rsp.prdata;
  assign s_apb_pslverr = apb_rsp.pslverr;

  // control and status
  stamp_t stamp;
  logic global_enable;
  iter_t guaranteed;
  iter_t maximum;
  logic [P-1:0] patch_enable;
  window_t [P-1:0] patch_window;
  window_t [P-1:0] patch_commit;
  logic [P-1:0][15:0] patch_period;
  iter_t [P-1:0] patch_weight;
  logic [P-1:0] patch_osd_enable;
  iter_t [P-1:0] patch_osd_extras;
  logic [P-1:0] patch_halt;
  logic [P-1:0] flush;
  logic [P-1:0] packet_busy;
  logic [P-1:0] holding;
  fbp_fault_event_t [FAULT_SOURCES-1:0] faults;
  fbp_fault_event_t fault_record;
  logic [P-1:0][2:0] patch_state;
  round_t [P-1:0] expected_round;
  logic sel_write_valid;
  patch_t sel_write_patch;
  profile_t sel_write_profile;
  phase_t sel_write_phase;
  round_t sel_write_round;
  logic sel_write_done;
  logic sel_write_ok;
  logic [P-1:0] pending_valid;
  profile_t [P-1:0] pending_profile;
  phase_t [P-1:0] pending_phase;
  round_t [P-1:0] pending_round;
  logic [P-1:0] select_taken;
  logic [P-1:0] active_valid;
  profile_t [P-1:0] active_profile;
  phase_t [P-1:0] active_phase;
  round_t [P-1:0] boundary_round;
  fbp_slot_state_e [PROFILES-1:0] slot_state;
  logic [3:0] store_error;
  profile_t store_error_slot;
  logic [PROFILES-1:0][PHASE_COUNT_W-1:0] slot_phases;
  logic [P-1:0] count_round;
  logic [P-1:0] count_drop;
  logic [P-1:0] count_repeat;
  logic count_malformed;
  logic [P-1:0] count_job;
  logic [P-1:0] count_commit;
  logic [P-1:0] count_failure;
  logic [P-1:0] count_late;
  logic count_stale;
  logic latency_valid;
  patch_t latency_patch;
  logic [15:0] latency;

  fbp_csr #(
      .CFG          (CFG),
      .FAULT_SOURCES(FAULT_SOURCES)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .apb_req_i          (apb_req),
      .apb_rsp_o          (apb_rsp),
      .irq_o              (irq_o),
      .stamp_o            (stamp),
      .global_enable_o    (global_enable),
      .guaranteed_o       (guaranteed),
      .maximum_o          (maximum),
      .patch_enable_o     (patch_enable),
      .patch_window_o     (patch_window),
      .patch_commit_o     (patch_commit),
      .patch_period_o     (patch_period),
      .patch_weight_o     (patch_weight),
      .patch_osd_enable_o (patch_osd_enable),
      .patch_osd_extras_o (patch_osd_extras),
      .patch_halt_o       (patch_halt),
      .flush_o            (flush),
      .packet_busy_i      (packet_busy),
      .holding_i          (holding),
      .fault_i            (faults),
      .fault_record_o     (fault_record),
      .patch_state_i      (patch_state),
      .expected_round_i   (expected_round),
      .sel_write_valid_o  (sel_write_valid),
      .sel_write_patch_o  (sel_write_patch),
      .sel_write_profile_o(sel_write_profile),
      .sel_write_phase_o  (sel_write_phase),
      .sel_write_round_o  (sel_write_round),
      .sel_write_done_i   (sel_write_done),
      .sel_write_ok_i     (sel_write_ok),
      .pending_valid_i    (pending_valid),
      .active_valid_i     (active_valid),
      .active_profile_i   (active_profile),
      .active_phase_i     (active_phase),
      .boundary_round_i   (boundary_round),
      .slot_state_i       (slot_state),
      .store_error_i      (store_error),
      .store_error_slot_i (store_error_slot),
      .slot_phases_i      (slot_phases),
      .count_round_i      (count_round),
      .count_drop_i       (count_drop),
      .count_repeat_i     (count_repeat),
      .count_malformed_i  (count_malformed),
      .count_job_i        (count_job),
      .count_commit_i     (count_commit),
      .count_failure_i    (count_failure),
      .count_late_i       (count_late),
      .count_stale_i      (count_stale),
      .latency_valid_i    (latency_valid),
      .latency_patch_i    (latency_patch),
      .latency_i          (latency)
  );

  // front end
  logic round_valid;
  logic round_ready;
  fbp_round_beat_t round_beat;
  logic [P-1:0] final_done;

  fbp_syn_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .syn_req_i        (syn_req),
      .syn_rsp_o        (syn_rsp),
      .stamp_i          (stamp),
      .global_enable_i  (global_enable),
      .patch_enable_i   (patch_enable),
      .patch_halt_i     (patch_halt),
      .flush_i          (flush),
      .final_done_i     (final_done),
      .round_valid_o    (round_valid),
      .round_ready_i    (round_ready),
      .round_beat_o     (round_beat),
      .fault_o          (faults[0]),
      .patch_state_o    (patch_state),
      .expected_round_o (expected_round),
      .count_round_o    (count_round),
      .count_drop_o     (count_drop),
      .count_repeat_o   (count_repeat),
      .count_malformed_o(count_malformed)
  );

  logic det_valid;
  logic det_ready;
  fbp_det_round_t det_round;
  logic former_table_valid;
  logic former_table_ready;
  fbp_table_flit_t former_table_flit;
  logic [REPLICAS-1:0] fence_ack;
  logic [PROFILES-1:0] former_slot_busy;

  fbp_det_former #(
      .CFG(CFG)
  ) u_former (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .round_valid_i    (round_valid),
      .round_ready_o    (round_ready),
      .round_beat_i     (round_beat),
      .det_valid_o      (det_valid),
      .det_ready_i      (det_ready),
      .det_round_o      (det_round),
      .table_valid_i    (former_table_valid),
      .table_ready_o    (former_table_ready),
      .table_flit_i     (former_table_flit),
      .fence_ack_o      (fence_ack[0]),
      .pending_valid_i  (pending_valid),
      .pending_profile_i(pending_profile),
      .pending_phase_i  (pending_phase),
      .pending_round_i  (pending_round),
      .select_taken_o   (select_taken),
      .flush_i          (flush),
      .active_valid_o   (active_valid),
      .active_profile_o (active_profile),
      .active_phase_o   (active_phase),
      .boundary_round_o (boundary_round),
      .profile_busy_o   (former_slot_busy)
  );

  logic store_table_valid;
  logic store_table_ready;
  fbp_table_flit_t store_table_flit;
  logic [PROFILES-1:0] window_slot_busy;

  fbp_sched_store #(
      .CFG     (CFG),
      .REPLICAS(REPLICAS)
  ) u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .axi_req_i          (axi_req),
      .axi_rsp_o          (axi_rsp),
      .table_valid_o      (store_table_valid),
      .table_ready_i      (store_table_ready),
      .table_flit_o       (store_table_flit),
      .fence_ack_i        (fence_ack),
      .sel_write_valid_i  (sel_write_valid),
      .sel_write_patch_i  (sel_write_patch),
      .sel_write_profile_i(sel_write_profile),
      .sel_write_phase_i  (sel_write_phase),
      .sel_write_round_i  (sel_write_round),
      .sel_write_ok_o     (sel_write_ok),
      .sel_write_done_o   (sel_write_done),
      .pending_valid_o    (pending_valid),
      .pending_profile_o  (pending_profile),
      .pending_phase_o    (pending_phase),
      .pending_round_o    (pending_round),
      .select_taken_i     (select_taken),
      .active_valid_i     (active_valid),
      .active_profile_i   (active_profile),
      .slot_busy_i        (window_slot_busy | former_slot_busy),
      .slot_state_o       (slot_state),
      .error_code_o       (store_error),
      .error_slot_o       (store_error_slot),
      .slot_phases_o      (slot_phases)
  );

  // windows and dispatch
  fbp_job_request_t [P-1:0] request;
  fbp_job_grant_t grant;
  logic [MAX_ENGINES-1:0] job_valid;
  logic [MAX_ENGINES-1:0] job_ready;
  fbp_job_flit_t [MAX_ENGINES-1:0] job_flit;
  logic commit_valid;
  logic commit_ready;
  fbp_result_flit_t commit_flit;
  epoch_t [P-1:0] epoch;
  logic [P-1:0] outstanding;
  logic [P-1:0] job_due;

  fbp_window_mgr #(
      .CFG(CFG)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .det_valid_i   (det_valid),
      .det_ready_o   (det_ready),
      .det_round_i   (det_round),
      .patch_window_i(patch_window),
      .patch_commit_i(patch_commit),
      .patch_halt_i  (patch_halt),
      .flush_i       (flush),
      .request_o     (request),
      .grant_i       (grant),
      .job_valid_o   (job_valid[E-1:0]),
      .job_ready_i   (job_ready[E-1:0]),
      .job_flit_o    (job_flit[E-1:0]),
      .commit_valid_i(commit_valid),
      .commit_ready_o(commit_ready),
      .commit_flit_i (commit_flit),
      .epoch_o       (epoch),
      .packet_busy_o (packet_busy),
      .final_done_o  (final_done),
      .outstanding_o (outstanding),
      .slot_busy_o   (window_slot_busy),
      .fault_o       (faults[1]),
      .count_job_o   (count_job)
  );

  logic [MAX_ENGINES-1:0] drain;
  fbp_engine_to_sched_t [E-1:0] engine_status;
  fbp_sched_to_engine_t [E-1:0] engine_control;
  logic [E-1:0][JOB_LEN_W+1:0] occupancy;

  // start and end rounds, taken from the first beat of each round leaving the ingress
  fbp_round_event_t round_event;
  logic round_first_beat;

  assign round_first_beat = round_valid && round_ready && round_beat.beat == '0;

  always_comb begin
    round_event            = '0;
    round_event.start      = round_first_beat && round_beat.start;
    round_event.last_round = round_first_beat && round_beat.last_round;
    round_event.patch      = round_beat.patch;
    round_event.stamp      = round_beat.stamp;
  end

  fbp_fair_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .stamp_i      (stamp),
      .request_i    (request),
      .grant_o      (grant),
      .drain_i      (drain[E-1:0]),
      .engine_i     (engine_status),
      .engine_o     (engine_control),
      .guaranteed_i (guaranteed),
      .maximum_i    (maximum),
      .weight_i     (patch_weight),
      .osd_enable_i (patch_osd_enable),
      .osd_extras_i (patch_osd_extras),
      .commit_i     (patch_commit),
      .window_i     (patch_window),
      .period_i     (patch_period),
      .flush_i      (flush),
      .halt_i       (patch_halt),
      .round_event_i(round_event),
      .occupancy_o  (occupancy),
      .due_o        (job_due)
  );

  // subnetworks
  logic [MAX_ENGINES-1:0] engine_job_valid;
  logic [MAX_ENGINES-1:0] engine_job_ready;
  fbp_job_flit_t [MAX_ENGINES-1:0] engine_job_flit;
  logic [MAX_ENGINES-1:0] engine_table_valid;
  logic [MAX_ENGINES-1:0] engine_table_ready;
  fbp_table_flit_t [MAX_ENGINES-1:0] engine_table_flit;
  logic commit_table_valid;
  logic commit_table_ready;
  fbp_table_flit_t commit_table_flit;
  logic [MAX_ENGINES-1:0] engine_result_valid;
  logic [MAX_ENGINES-1:0] engine_result_ready;
  fbp_result_flit_t [MAX_ENGINES-1:0] engine_result_flit;
  logic result_valid;
  logic result_ready;
  fbp_result_flit_t result_flit;

  fbp_eb_job_net #(
      .CFG(CFG)
  ) u_job_net (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_flit_i    (job_flit),
      .engine_valid_o(engine_job_valid),
      .engine_ready_i(engine_job_ready),
      .engine_flit_o (engine_job_flit),
      .drain_o       (drain)
  );

  fbp_eb_table_net #(
      .CFG(CFG)
  ) u_table_net (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .store_valid_i (store_table_valid),
      .store_ready_o (store_table_ready),
      .store_flit_i  (store_table_flit),
      .walker_valid_o(engine_table_valid),
      .walker_ready_i(engine_table_ready),
      .walker_flit_o (engine_table_flit),
      .former_valid_o(former_table_valid),
      .former_ready_i(former_table_ready),
      .former_flit_o (former_table_flit),
      .commit_valid_o(commit_table_valid),
      .commit_ready_i(commit_table_ready),
      .commit_flit_o (commit_table_flit)
  );

  fbp_eb_result_net #(
      .CFG(CFG)
  ) u_result_net (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .engine_valid_i(engine_result_valid),
      .engine_ready_o(engine_result_ready),
      .engine_flit_i (engine_result_flit),
      .commit_valid_o(result_valid),
      .commit_ready_i(result_ready),
      .commit_flit_o (result_flit)
  );

  if (E < MAX_ENGINES) begin : g_no_stream
    assign job_valid[MAX_ENGINES-1:E] = '0;
    assign job_flit[MAX_ENGINES-1:E]  = '0;
  end

  // engines
  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine
    if (engine < E) begin : g_present
      fbp_engine #(
          .CFG      (CFG),
          .ENGINE_ID(engine)
      ) u_engine (
          .clk_i         (clk_i),
          .rst_ni        (rst_n),
          .job_valid_i   (engine_job_valid[engine]),
          .job_ready_o   (engine_job_ready[engine]),
          .job_flit_i    (engine_job_flit[engine]),
          .table_valid_i (engine_table_valid[engine]),
          .table_ready_o (engine_table_ready[engine]),
          .table_flit_i  (engine_table_flit[engine]),
          .fence_ack_o   (fence_ack[engine+1]),
          .sched_i       (engine_control[engine]),
          .sched_o       (engine_status[engine]),
          .result_valid_o(engine_result_valid[engine]),
          .result_ready_i(engine_result_ready[engine]),
          .result_flit_o (engine_result_flit[engine])
      );
    end else begin : g_absent
      assign engine_job_ready[engine]    = 1'b0;
      assign engine_table_ready[engine]  = 1'b1;
      assign engine_result_valid[engine] = 1'b0;
      assign engine_result_flit[engine]  = '0;
    end
  end

  // commit
  fbp_commit #(
      .CFG(CFG)
  ) u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_flit_i   (result_flit),
      .table_valid_i   (commit_table_valid),
      .table_ready_o   (commit_table_ready),
      .table_flit_i    (commit_table_flit),
      .fence_ack_o     (fence_ack[E+1]),
      .stamp_i         (stamp),
      .epoch_i         (epoch),
      .patch_halt_i    (patch_halt),
      .flush_i         (flush),
      .fault_i         (fault_record),
      .expected_round_i(expected_round),
      .frm_req_o       (frm_req),
      .frm_rsp_i       (frm_rsp),
      .wm_valid_o      (commit_valid),
      .wm_ready_i      (commit_ready),
      .wm_flit_o       (commit_flit),
      .holding_o       (holding),
      .count_commit_o  (count_commit),
      .count_failure_o (count_failure),
      .count_late_o    (count_late),
      .count_stale_o   (count_stale),
      .latency_valid_o (latency_valid),
      .latency_patch_o (latency_patch),
      .latency_o       (latency)
  );

  // sizes and tie-offs the units take but this build does not use
  logic unused_top;

  always_comb begin
    unused_top = 1'b0;
    for (int engine = E; engine < MAX_ENGINES; engine++) begin
      unused_top ^= drain[engine] ^ engine_job_valid[engine] ^ (^engine_job_flit[engine]) ^
          job_ready[engine] ^
          engine_table_valid[engine] ^ (^engine_table_flit[engine]) ^
          engine_result_ready[engine];
    end
    for (int engine = 0; engine < E; engine++) begin
      unused_top ^= ^occupancy[engine];
    end
  end

`ifndef SYNTHESIS
  // occupancy equals the flits granted and not yet sent, in the channel, and in the drain pipe
  for (genvar engine = 0; engine < E; engine++) begin : g_occupancy
    int granted_total;
    int sent_total;
    int drained_total;
    int applied_total;
    logic [CFG.job_stages-1:0] pipe_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        granted_total <= 0;
        sent_total    <= 0;
        drained_total <= 0;
        applied_total <= 0;
        pipe_q        <= '0;
      end else begin
        if (grant.valid && (32'(grant.engine) == engine)) begin
          granted_total <= granted_total + int'(request[grant.patch].flits);
        end
        if (job_valid[engine] && job_ready[engine]) begin
          sent_total <= sent_total + 1;
        end
        if (drain[engine]) begin
          drained_total <= drained_total + 1;
        end
        pipe_q <= (CFG.job_stages > 1) ?
            CFG.job_stages'({pipe_q, drain[engine]}) : CFG.job_stages'(drain[engine]);
        if (pipe_q[CFG.job_stages-1]) begin
          applied_total <= applied_total + 1;
        end
      end
    end

    occupancy_matches_flits_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        int'(occupancy[engine]) == granted_total - applied_total);

    channel_holds_what_was_sent_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        (drained_total <= sent_total) && (sent_total - drained_total <= 2 * CFG.job_stages + 2));

    sent_not_ahead_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) sent_total <= granted_total);
  end

  // A round is formed within FORM - 2 cycles of its stamp while no round of its own patch and at
  // most one round of each other patch reaches the window manager between its stamp and its own
  // arrival there.
  localparam int unsigned FormBound = FORM_ALLOWANCE - 2;

  longint cycle_count;
  longint arrival_last[P];
  longint arrival_before[P];
  longint stamp_cycle;
  logic round_arrives;
  logic round_spaced;
  logic round_late;

  assign round_arrives = det_valid && det_ready && (32'(det_round.patch) < P);
  assign stamp_cycle = cycle_count - longint'(16'(stamp - det_round.stamp));
  assign round_late = round_arrives && (16'(stamp - det_round.stamp) > 16'(FormBound));

  always_comb begin
    round_spaced = 1'b1;
    for (int patch = 0; patch < P; patch++) begin
      if (32'(det_round.patch) == patch) begin
        if (arrival_last[patch] >= stamp_cycle) round_spaced = 1'b0;
      end else if (arrival_before[patch] >= stamp_cycle) begin
        round_spaced = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      for (int patch = 0; patch < P; patch++) begin
        arrival_last[patch]   <= -1;
        arrival_before[patch] <= -1;
      end
    end else begin
      cycle_count <= cycle_count + 1;
      for (int patch = 0; patch < P; patch++) begin
        if (round_arrives && (32'(det_round.patch) == patch)) begin
          arrival_last[patch]   <= cycle_count;
          arrival_before[patch] <= arrival_last[patch];
        end
      end
    end
  end

  round_within_forming_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      round_arrives && round_spaced |-> !round_late);

  // A held record delays at most the job stored behind each engine's held result. That result
  // unloads within CHARGE_UNLOAD + WIND_DOWN of the hold's end, and the stored job then commits
  // within the longest charge less its load, and WIND_DOWN.
  localparam int unsigned LongestCharge =
      charge(CFG.window_rounds, MAX_EXTRA - (RESTART_LEGS - 1), RESTART_LEGS - 1, 1);
  localparam int unsigned CalmCycles =
      CHARGE_UNLOAD + WIND_DOWN + LongestCharge - CHARGE_LOAD + WIND_DOWN;
  int unsigned frame_calm_count;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_calm_count <= CalmCycles;
    end else if (frm_req.tvalid && !frm_rsp.tready) begin
      frame_calm_count <= 0;
    end else if (frame_calm_count < CalmCycles) begin
      frame_calm_count <= frame_calm_count + 1;
    end
  end

  for (genvar patch = 0; patch < P; patch++) begin : g_timetable
    commit_by_job_end_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        job_due[patch] && !patch_halt[patch] && (frame_calm_count >= CalmCycles) |->
        !outstanding[patch]);
  end

  fbp_reset_check u_no_transfer_in_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .quiet_i(!s_axis_syn_tready && !m_axis_frm_tvalid && !s_axi_prof_awready &&
               !s_axi_prof_wready && !s_axi_prof_bvalid && !s_apb_pready)
  );
`endif

endmodule
