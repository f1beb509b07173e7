module fbp_commit
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    parameter type frm_req_t = fbp_frm_req_t,
    parameter type frm_rsp_t = fbp_frm_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             result_valid_i,
    output logic             result_ready_o,
    input  fbp_result_flit_t result_flit_i,

    input  logic            table_valid_i,
    output logic            table_ready_o,
    input  fbp_table_flit_t table_flit_i,
    output logic            fence_ack_o,

    input stamp_t                   stamp_i,
    input epoch_t [CFG.patches-1:0] epoch_i,
    input logic   [CFG.patches-1:0] patch_halt_i,
    input logic   [CFG.patches-1:0] flush_i,

    input fbp_fault_event_t                   fault_i,
    input round_t           [CFG.patches-1:0] expected_round_i,

    output frm_req_t frm_req_o,
    input  frm_rsp_t frm_rsp_i,

    output logic             wm_valid_o,
    input  logic             wm_ready_i,
    output fbp_result_flit_t wm_flit_o,

    output logic [CFG.patches-1:0] holding_o,

    output logic   [CFG.patches-1:0] count_commit_o,
    output logic   [CFG.patches-1:0] count_failure_o,
    output logic   [CFG.patches-1:0] count_late_o,
    output logic                     count_stale_o,
    output logic                     latency_valid_o,
    output patch_t                   latency_patch_o,
    output logic   [           15:0] latency_o
);

  localparam int unsigned DECISION_FLITS = MAX_RESULT_FLITS - RESULT_HEADER_FLITS;
  localparam int unsigned FLIT_INDEX_W = $clog2(MAX_RESULT_FLITS + 1);
  localparam int unsigned DECISION_BITS = DECISION_FLITS * FLIT_W;
  localparam int unsigned MASK_ROWS = PROFILES * PHASES;
  localparam int unsigned MASK_ROW_W = $clog2(MASK_ROWS);
  localparam int unsigned SLOT_INDEX_W = $clog2(MAX_WINDOW);
  localparam int unsigned PATCH_INDEX_W = (CFG.patches > 1) ? $clog2(CFG.patches) : 1;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_RECEIVE,
    STATE_DISCARD,
    STATE_PROJECT,
    STATE_EMIT
  } state_e;

  state_e state_q, state_d;

  // result buffer
  fbp_result_header_t header_q;
  logic [DECISION_FLITS-1:0][FLIT_W-1:0] decisions_q;
  logic [FLIT_INDEX_W-1:0] receive_count_q;
  logic [FLIT_INDEX_W-1:0] decision_flits_q;

  logic fault_pending_any;
  logic accept_flit;
  logic header_flit;
  logic header_good;
  fbp_result_header_t incoming_header;
  logic [PATCH_INDEX_W-1:0] incoming_patch;

  // the source field only steers the result network
  logic unused_source;

  assign unused_source = ^result_flit_i.source;
  assign incoming_header = fbp_result_header_t'(result_flit_i.data);
  assign incoming_patch = incoming_header.patch[PATCH_INDEX_W-1:0];
  assign result_ready_o = (state_q == STATE_RECEIVE) || (state_q == STATE_DISCARD) ||
      ((state_q == STATE_IDLE) && !fault_pending_any);
  assign accept_flit = result_valid_i && result_ready_o;
  assign header_flit = accept_flit && (state_q == STATE_IDLE);
  // The index is tested apart from the patch, so that synthesis sees every read in range.
  always_comb begin
    header_good = 1'b0;
    if (32'(incoming_patch) < CFG.patches) begin
      header_good = (32'(incoming_header.patch) < CFG.patches) && !patch_halt_i[incoming_patch] &&
          (incoming_header.epoch == epoch_i[incoming_patch]) && !flush_i[incoming_patch];
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_flit) begin
      header_q <= incoming_header;
    end
    if (accept_flit && (state_q == STATE_RECEIVE)) begin
      decisions_q[receive_count_q-1] <= result_flit_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      receive_count_q  <= '0;
      decision_flits_q <= '0;
    end else if (header_flit) begin
      receive_count_q  <= FLIT_INDEX_W'(1);
      decision_flits_q <= FLIT_INDEX_W'(result_flits(32'(incoming_header.commit_rounds)) - 1);
    end else if (accept_flit) begin
      receive_count_q <= receive_count_q + 1'b1;
    end
  end

  // observable masks, one RAM per mask word so a whole slot row is read at once
  logic mask_write;
  logic [MASK_ROW_W-1:0] mask_write_row;
  logic mask_read;
  logic [MASK_ROW_W-1:0] mask_read_row;
  logic [MASK_WORDS-1:0][AXI_DATA_W-1:0] mask_row_data;

  // the mask RAMs have their own write port, so table words are taken in any cycle
  logic table_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_ready_q <= 1'b0;
    end else begin
      table_ready_q <= 1'b1;
    end
  end

  assign table_ready_o = table_ready_q;
  assign mask_write = table_valid_i && table_ready_o && (table_flit_i.kind == TABLE_OBSERVABLES) &&
      (32'(table_flit_i.index) < MASK_WORDS) && (32'(table_flit_i.phase) < PHASES);
  assign mask_write_row = MASK_ROW_W'(32'(table_flit_i.profile) * PHASES + 32'(table_flit_i.phase));

  for (genvar word = 0; word < MASK_WORDS; word++) begin : g_mask_word
    fbp_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(MASK_ROWS)
    ) u_mask_ram (
        .clk_i       (clk_i),
        .write_i     (mask_write && (32'(table_flit_i.index) == word)),
        .write_addr_i(mask_write_row),
        .write_data_i(table_flit_i.data),
        .read_i      (mask_read),
        .read_addr_i (mask_read_row),
        .read_data_o (mask_row_data[word])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_ack_o <= 1'b0;
    end else begin
      fence_ack_o <= table_valid_i && table_ready_o && (table_flit_i.kind == TABLE_FENCE);
    end
  end

  // projection, one committed slot per cycle
  logic [       SLOT_INDEX_W:0] project_issue_q;
  logic                         project_data_valid_q;
  logic [     SLOT_INDEX_W-1:0] project_slot_q;
  logic [      OBSERVABLES-1:0] observables_q;
  logic                         project_issue;
  logic                         project_done;
  logic [PROFILE_W+PHASE_W-1:0] issue_tag;
  logic [  MECHS_PER_ROUND-1:0] slot_decisions;
  logic [      OBSERVABLES-1:0] slot_parity;
  logic [    DECISION_BITS-1:0] decision_vector;

  assign project_issue = (state_q == STATE_PROJECT) &&
      (32'(project_issue_q) < 32'(header_q.commit_rounds));
  assign issue_tag = header_q.profile_phase[project_issue_q[SLOT_INDEX_W-1:0]];
  assign mask_read = project_issue;
  assign mask_read_row = MASK_ROW_W'(32'(issue_tag[PROFILE_W+PHASE_W-1:PHASE_W]) * PHASES +
                                     32'(issue_tag[PHASE_W-1:0]));
  assign decision_vector = decisions_q;
  assign slot_decisions = decision_vector[32'(project_slot_q)*MECHS_PER_ROUND+:MECHS_PER_ROUND];

  always_comb begin
    slot_parity = '0;
    for (int unsigned mech = 0; mech < MECHS_PER_ROUND; mech++) begin
      for (int unsigned obs = 0; obs < OBSERVABLES; obs++) begin
        slot_parity[obs] ^= slot_decisions[mech] &
            mask_row_data[mech/MASKS_PER_WORD][OBSERVABLES*(mech%MASKS_PER_WORD)+obs];
      end
    end
  end

  assign project_done = (state_q == STATE_PROJECT) && !project_issue && !project_data_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      project_issue_q      <= '0;
      project_data_valid_q <= 1'b0;
      project_slot_q       <= '0;
      observables_q        <= '0;
    end else if (state_q != STATE_PROJECT) begin
      project_issue_q      <= '0;
      project_data_valid_q <= 1'b0;
      observables_q        <= '0;
    end else begin
      project_data_valid_q <= project_issue;
      if (project_issue) begin
        project_issue_q <= project_issue_q + 1'b1;
        project_slot_q  <= project_issue_q[SLOT_INDEX_W-1:0];
      end
      if (project_data_valid_q) begin
        observables_q <= observables_q ^ slot_parity;
      end
    end
  end

  // record and decisions out
  fbp_frame_record_t record;
  logic [15:0] record_latency;
  logic record_load;
  logic fault_load;
  logic record_valid_q;
  fbp_frame_record_t record_q;
  logic record_free;
  logic record_sent_q;
  logic wm_sent_q;
  logic [FLIT_INDEX_W-1:0] wm_count_q;
  logic wm_last;

  assign record_latency = 16'(stamp_i + 1'b1 - (header_q.deadline - stamp_t'(DEADLINE_CYCLES)));
  assign record_free = !record_valid_q || frm_rsp_i.tready;
  assign record_load = project_done && record_free;

  always_comb begin
    record             = '0;
    record.patch       = header_q.patch;
    record.first_round = header_q.window_start;
    record.rounds      = header_q.commit_rounds;
    record.observables = observables_q;
    record.failed      = !header_q.converged;
    record.late        = record_latency > 16'(DEADLINE_CYCLES);
    record.final_job   = header_q.final_job;
    record.iterations  = header_q.iterations;
    record.latency     = record_latency;
  end

  // fault records wait for a gap between results
  logic [CFG.patches-1:0] fault_pending_q;
  fbp_fault_e [CFG.patches-1:0] fault_cause_q;
  round_t [CFG.patches-1:0] fault_round_q;
  logic [PATCH_INDEX_W-1:0] fault_patch;
  fbp_frame_record_t fault_record;

  assign fault_pending_any = |fault_pending_q;

  always_comb begin
    fault_patch = '0;
    for (int patch = CFG.patches - 1; patch >= 0; patch--) begin
      if (fault_pending_q[patch]) begin
        fault_patch = PATCH_INDEX_W'(patch);
      end
    end
  end

  always_comb begin
    fault_record       = '0;
    fault_record.patch = patch_t'(fault_patch);
    fault_record.fault = 1'b1;
    if (32'(fault_patch) < CFG.patches) begin
      fault_record.first_round = fault_round_q[fault_patch];
      fault_record.fault_cause = fault_cause_q[fault_patch];
    end
  end

  assign fault_load = (state_q == STATE_IDLE) && fault_pending_any && record_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pending_q <= '0;
      fault_cause_q   <= '{default: FAULT_NONE};
      fault_round_q   <= '0;
    end else begin
      for (int patch = 0; patch < CFG.patches; patch++) begin
        if (fault_i.valid && (32'(fault_i.patch) == patch) && !fault_pending_q[patch]) begin
          fault_pending_q[patch] <= 1'b1;
          fault_cause_q[patch]   <= fault_i.cause;
          fault_round_q[patch]   <= expected_round_i[patch];
        end else if (fault_load && (32'(fault_patch) == patch)) begin
          fault_pending_q[patch] <= 1'b0;
        end else if (flush_i[patch]) begin
          fault_pending_q[patch] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else if (record_load) begin
      record_valid_q <= 1'b1;
      record_q       <= record;
    end else if (fault_load) begin
      record_valid_q <= 1'b1;
      record_q       <= fault_record;
    end else if (frm_rsp_i.tready) begin
      record_valid_q <= 1'b0;
    end
  end

  always_comb begin
    frm_req_o        = '0;
    frm_req_o.tvalid = record_valid_q;
    frm_req_o.tdata  = record_q;
    frm_req_o.tlast  = 1'b1;
  end

  assign wm_last = (wm_count_q == decision_flits_q);

  always_comb begin
    wm_flit_o        = '0;
    wm_flit_o.source = header_q.engine;
    wm_flit_o.last   = wm_last;
    wm_flit_o.data   = (wm_count_q == '0) ? FLIT_W'(header_q) : decisions_q[wm_count_q-1];
  end

  assign wm_valid_o = (state_q == STATE_EMIT) && !wm_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_sent_q <= 1'b0;
      wm_sent_q     <= 1'b0;
      wm_count_q    <= '0;
    end else if (state_q != STATE_EMIT) begin
      record_sent_q <= 1'b0;
      wm_sent_q     <= 1'b0;
      wm_count_q    <= '0;
    end else begin
      if (record_valid_q && frm_rsp_i.tready) begin
        record_sent_q <= 1'b1;
      end
      if (wm_valid_o && wm_ready_i) begin
        wm_count_q <= wm_count_q + 1'b1;
        if (wm_last) begin
          wm_sent_q <= 1'b1;
        end
      end
    end
  end

  // control
  logic emit_done;

  assign emit_done = (state_q == STATE_EMIT) && wm_sent_q &&
      (record_sent_q || (record_valid_q && frm_rsp_i.tready));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      STATE_IDLE: begin
        if (header_flit) begin
          if (result_flit_i.last) begin
            state_d = header_good ? STATE_PROJECT : STATE_IDLE;
          end else begin
            state_d = header_good ? STATE_RECEIVE : STATE_DISCARD;
          end
        end
      end
      STATE_RECEIVE: begin
        if (accept_flit && result_flit_i.last) begin
          state_d = STATE_PROJECT;
        end
      end
      STATE_DISCARD: begin
        if (accept_flit && result_flit_i.last) begin
          state_d = STATE_IDLE;
        end
      end
      STATE_PROJECT: begin
        if (record_load) begin
          state_d = STATE_EMIT;
        end
      end
      STATE_EMIT: begin
        if (emit_done) begin
          state_d = STATE_IDLE;
        end
      end
      default: state_d = STATE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // a result past its checks holds the patch's flush
  always_comb begin
    holding_o = '0;
    if ((state_q == STATE_RECEIVE) || (state_q == STATE_PROJECT) || (state_q == STATE_EMIT)) begin
      holding_o[header_q.patch[PATCH_INDEX_W-1:0]] = 1'b1;
    end
  end

  // event pulses
  always_comb begin
    count_commit_o  = '0;
    count_failure_o = '0;
    count_late_o    = '0;
    if (record_load) begin
      count_commit_o[header_q.patch[PATCH_INDEX_W-1:0]]  = 1'b1;
      count_failure_o[header_q.patch[PATCH_INDEX_W-1:0]] = record.failed;
      count_late_o[header_q.patch[PATCH_INDEX_W-1:0]]    = record.late;
    end
  end

  assign count_stale_o   = header_flit && !header_good;
  assign latency_valid_o = record_load;
  assign latency_patch_o = header_q.patch;
  assign latency_o       = record_latency;

`ifndef SYNTHESIS
  // per-patch round order of decision records
  round_t [CFG.patches-1:0] next_round_q;
  logic   [CFG.patches-1:0] next_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_known_q <= '0;
      next_round_q <= '0;
    end else begin
      for (int patch = 0; patch < CFG.patches; patch++) begin
        if (flush_i[patch]) begin
          next_known_q[patch] <= 1'b0;
        end else if (record_load && (32'(header_q.patch) == patch)) begin
          next_known_q[patch] <= !header_q.final_job;
          next_round_q[patch] <= header_q.window_start + round_t'(header_q.commit_rounds);
        end
      end
    end
  end

  round_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_load && next_known_q[header_q.patch[PATCH_INDEX_W-1:0]] |->
      header_q.window_start == next_round_q[header_q.patch[PATCH_INDEX_W-1:0]]);

  record_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frm_req_o.tvalid && !frm_rsp_i.tready |=> frm_req_o.tvalid && $stable(
      frm_req_o.tdata
  ));

  wm_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wm_valid_o && !wm_ready_i |=> wm_valid_o && $stable(
      wm_flit_o
  ));

  packet_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_flit && (state_q == STATE_RECEIVE) |->
      (result_flit_i.last == (receive_count_q == decision_flits_q)));

  commit_rounds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_flit |-> (incoming_header.commit_rounds != '0) &&
      (32'(incoming_header.commit_rounds) <= MAX_WINDOW));

  // the offered decision flit lies inside the stored packet
  wm_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wm_valid_o |-> 32'(wm_count_q) <= DECISION_FLITS);

  fbp_reset_check u_no_tvalid_in_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .quiet_i(!frm_req_o.tvalid)
  );
`endif

`ifndef SYNTHESIS
  // The mask rows are shared by every patch and divided by profile slot and phase, so the
  // row read must be the one of the slot and phase that the projected round was formed with.
  // A phase past the table would otherwise read a row of the next slot.
  mask_read_own_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_read |-> 32'(mask_read_row) < MASK_ROWS &&
      32'(mask_read_row) / PHASES == 32'(issue_tag[PROFILE_W+PHASE_W-1:PHASE_W]) &&
      32'(mask_read_row) % PHASES == 32'(issue_tag[PHASE_W-1:0]));

  mask_write_own_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_write |-> 32'(mask_write_row) < MASK_ROWS &&
      32'(mask_write_row) / PHASES == 32'(table_flit_i.profile) &&
      32'(mask_write_row) % PHASES == 32'(table_flit_i.phase));
`endif

endmodule
