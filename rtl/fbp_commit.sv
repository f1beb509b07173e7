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

  localparam int unsigned FLIT_INDEX_W = $clog2(MAX_RESULT_FLITS + 1);
  localparam int unsigned MASK_ROWS = PROFILES * PHASES;
  localparam int unsigned MASK_ROW_W = $clog2(MASK_ROWS);
  localparam int unsigned WORDS_PER_FLIT = FLIT_W / MASKS_PER_WORD;
  localparam int unsigned WORD_INDEX_W = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;
  localparam int unsigned SLOT_INDEX_W = $clog2(MAX_WINDOW);
  localparam int unsigned PATCH_INDEX_W = (CFG.patches > 1) ? $clog2(CFG.patches) : 1;

  // A decision flit holds whole mask words of at most two slots, and its words fall in
  // different mask RAMs, so one read of every RAM serves the whole flit.
  if ((MECHS_PER_ROUND % MASKS_PER_WORD != 0) || (FLIT_W % MASKS_PER_WORD != 0) ||
      (WORDS_PER_FLIT > MASK_WORDS)) begin : g_layout_error
    $error("decision flits must cover whole mask words of at most two slots");
  end

  // header stage
  fbp_result_header_t incoming_header;
  logic [PATCH_INDEX_W-1:0] incoming_patch;
  logic header_good;
  logic in_packet_q;
  logic keep_q;
  fbp_result_header_t head_q;
  logic [PATCH_INDEX_W-1:0] head_patch;
  logic [FLIT_INDEX_W-1:0] receive_count_q;
  logic [FLIT_INDEX_W-1:0] decision_flits_q;
  logic stage_advance;
  logic header_open;
  logic accept_flit;
  logic header_flit;
  logic keep_flit;
  logic fault_pending_any;
  logic record_valid_q;

  // the source field only steers the result network
  logic unused_source;

  assign unused_source = ^result_flit_i.source;
  assign incoming_header = fbp_result_header_t'(result_flit_i.data);
  assign incoming_patch = incoming_header.patch[PATCH_INDEX_W-1:0];
  assign head_patch = head_q.patch[PATCH_INDEX_W-1:0];

  // The index is tested apart from the patch, so that synthesis sees every read in range.
  always_comb begin
    header_good = 1'b0;
    if (32'(incoming_patch) < CFG.patches) begin
      header_good = (32'(incoming_header.patch) < CFG.patches) && !patch_halt_i[incoming_patch] &&
          (incoming_header.epoch == epoch_i[incoming_patch]) && !flush_i[incoming_patch];
    end
  end

  // A header waits for an empty record register, so a patch never has two records queued and
  // a held frame port backs up into the result network.
  assign header_open = !fault_pending_any && !record_valid_q;
  assign result_ready_o = stage_advance && (in_packet_q || header_open);
  assign accept_flit = result_valid_i && result_ready_o;
  assign header_flit = accept_flit && !in_packet_q;
  assign keep_flit = in_packet_q ? keep_q : header_good;

  always_ff @(posedge clk_i) begin
    if (header_flit) begin
      head_q <= incoming_header;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q      <= 1'b0;
      keep_q           <= 1'b0;
      receive_count_q  <= '0;
      decision_flits_q <= '0;
    end else if (accept_flit) begin
      in_packet_q <= !result_flit_i.last;
      if (header_flit) begin
        keep_q           <= header_good;
        receive_count_q  <= FLIT_INDEX_W'(1);
        decision_flits_q <= FLIT_INDEX_W'(result_flits(32'(incoming_header.commit_rounds)) - 1);
      end else begin
        receive_count_q <= receive_count_q + 1'b1;
      end
    end
  end

  // observable masks, one RAM per mask word
  logic mask_write;
  logic [MASK_ROW_W-1:0] mask_write_row;
  logic mask_read;
  logic [MASK_WORDS-1:0][MASK_ROW_W-1:0] mask_read_row;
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
        .read_addr_i (mask_read_row[word]),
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

  // mask words of the next decision flit
  logic [SLOT_INDEX_W:0] word_slot_q;
  logic [WORD_INDEX_W-1:0] word_index_q;
  logic [WORD_INDEX_W:0] word_index_next;
  logic [SLOT_INDEX_W:0] later_slot;
  logic [WORDS_PER_FLIT-1:0][WORD_INDEX_W-1:0] flit_select;
  logic [WORDS_PER_FLIT-1:0] flit_use;

  assign word_index_next = (WORD_INDEX_W + 1)'(word_index_q) + (WORD_INDEX_W + 1)'(WORDS_PER_FLIT);
  assign later_slot = word_slot_q + 1'b1;
  assign mask_read = accept_flit && in_packet_q && keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_slot_q  <= '0;
      word_index_q <= '0;
    end else if (header_flit) begin
      word_slot_q  <= '0;
      word_index_q <= '0;
    end else if (mask_read) begin
      if (32'(word_index_next) >= MASK_WORDS) begin
        word_slot_q  <= later_slot;
        word_index_q <= WORD_INDEX_W'(32'(word_index_next) - MASK_WORDS);
      end else begin
        word_index_q <= WORD_INDEX_W'(word_index_next);
      end
    end
  end

  logic [PROFILE_W+PHASE_W-1:0] current_tag;
  logic [PROFILE_W+PHASE_W-1:0] later_tag;
  logic [MASK_ROW_W-1:0] current_row;
  logic [MASK_ROW_W-1:0] later_row;

  // slots past the window only come with unused padding words
  assign current_tag = (32'(word_slot_q) < MAX_WINDOW) ?
      head_q.profile_phase[word_slot_q[SLOT_INDEX_W-1:0]] : '0;
  assign later_tag = (32'(later_slot) < MAX_WINDOW) ?
      head_q.profile_phase[later_slot[SLOT_INDEX_W-1:0]] : '0;
  assign current_row = MASK_ROW_W'(32'(current_tag[PROFILE_W+PHASE_W-1:PHASE_W]) * PHASES +
                                   32'(current_tag[PHASE_W-1:0]));
  assign later_row = MASK_ROW_W'(32'(later_tag[PROFILE_W+PHASE_W-1:PHASE_W]) * PHASES +
                                 32'(later_tag[PHASE_W-1:0]));

  // the flit's words below the current index belong to the later slot
  always_comb begin
    for (int unsigned word = 0; word < MASK_WORDS; word++) begin
      mask_read_row[word] = (word >= 32'(word_index_q)) ? current_row : later_row;
    end
    for (int unsigned position = 0; position < WORDS_PER_FLIT; position++) begin
      if (32'(word_index_q) + position >= MASK_WORDS) begin
        flit_select[position] = WORD_INDEX_W'(32'(word_index_q) + position - MASK_WORDS);
        flit_use[position]    = 32'(later_slot) < 32'(head_q.commit_rounds);
      end else begin
        flit_select[position] = WORD_INDEX_W'(32'(word_index_q) + position);
        flit_use[position]    = 32'(word_slot_q) < 32'(head_q.commit_rounds);
      end
    end
  end

  // decision stage
  logic stage_valid_q;
  logic stage_header_q;
  logic stage_last_q;
  logic [FLIT_W-1:0] stage_data_q;
  logic [WORDS_PER_FLIT-1:0][WORD_INDEX_W-1:0] stage_select_q;
  logic [WORDS_PER_FLIT-1:0] stage_use_q;
  logic stage_offer;
  logic record_load;

  // The last flit is offered only into an empty record register, so that its transfer and
  // its record are taken in the same cycle and the offer never depends on tready.
  assign stage_offer   = stage_valid_q && (!stage_last_q || !record_valid_q);
  assign stage_advance = !stage_valid_q || (stage_offer && wm_ready_i);
  assign record_load   = stage_offer && stage_last_q && wm_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_header_q <= 1'b0;
      stage_last_q   <= 1'b0;
    end else if (stage_advance) begin
      stage_valid_q  <= accept_flit && keep_flit;
      stage_header_q <= !in_packet_q;
      stage_last_q   <= result_flit_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_advance && accept_flit) begin
      stage_data_q   <= result_flit_i.data;
      stage_select_q <= flit_select;
      stage_use_q    <= flit_use;
    end
  end

  // observable parity of the staged flit
  logic [WORDS_PER_FLIT-1:0][AXI_DATA_W-1:0] stage_words;
  logic [OBSERVABLES-1:0] flit_parity;
  logic [OBSERVABLES-1:0] observables_q;

  always_comb begin
    stage_words = '0;
    for (int unsigned position = 0; position < WORDS_PER_FLIT; position++) begin
      for (int unsigned word = 0; word < MASK_WORDS; word++) begin
        if (32'(stage_select_q[position]) == word) begin
          stage_words[position] = mask_row_data[word];
        end
      end
    end
  end

  always_comb begin
    flit_parity = '0;
    if (!stage_header_q) begin
      for (int unsigned position = 0; position < WORDS_PER_FLIT; position++) begin
        for (int unsigned mech = 0; mech < MASKS_PER_WORD; mech++) begin
          for (int unsigned obs = 0; obs < OBSERVABLES; obs++) begin
            flit_parity[obs] ^= stage_use_q[position] &
                stage_data_q[position*MASKS_PER_WORD+mech] &
                stage_words[position][OBSERVABLES*mech+obs];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q && stage_advance) begin
      observables_q <= stage_header_q ? '0 : observables_q ^ flit_parity;
    end
  end

  // decisions to the window manager, straight from the stage
  assign wm_valid_o = stage_offer;

  always_comb begin
    wm_flit_o        = '0;
    wm_flit_o.source = head_q.engine;
    wm_flit_o.last   = stage_last_q;
    wm_flit_o.data   = stage_header_q ? FLIT_W'(head_q) : stage_data_q;
  end

  // record
  fbp_frame_record_t record;
  fbp_frame_record_t record_q;
  logic [15:0] record_latency;
  logic fault_load;

  assign record_latency = 16'(stamp_i + 1'b1 - (head_q.deadline - stamp_t'(DEADLINE_CYCLES)));

  always_comb begin
    record             = '0;
    record.patch       = head_q.patch;
    record.first_round = head_q.window_start;
    record.rounds      = head_q.commit_rounds;
    record.observables = stage_header_q ? '0 : observables_q ^ flit_parity;
    record.failed      = !head_q.converged;
    record.late        = record_latency > 16'(DEADLINE_CYCLES);
    record.final_job   = head_q.final_job;
    record.iterations  = head_q.iterations;
    record.latency     = record_latency;
  end

  // fault records wait until no result is in the unit
  logic [CFG.patches-1:0] fault_pending_q;
  fbp_fault_e [CFG.patches-1:0] fault_cause_q;
  round_t [CFG.patches-1:0] fault_round_q;
  logic [PATCH_INDEX_W-1:0] fault_patch;
  fbp_frame_record_t fault_record;

  assign fault_pending_any = |fault_pending_q;
  assign fault_load = fault_pending_any && !in_packet_q && !stage_valid_q &&
      (!record_valid_q || frm_rsp_i.tready);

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

  // a kept result holds its patch's flush from its header until its record is taken
  always_comb begin
    holding_o = '0;
    if ((in_packet_q && keep_q) || stage_valid_q) begin
      holding_o[head_patch] = 1'b1;
    end
    if (record_valid_q && !record_q.fault) begin
      holding_o[record_q.patch[PATCH_INDEX_W-1:0]] = 1'b1;
    end
  end

  // event pulses
  always_comb begin
    count_commit_o  = '0;
    count_failure_o = '0;
    count_late_o    = '0;
    if (record_load) begin
      count_commit_o[head_patch]  = 1'b1;
      count_failure_o[head_patch] = record.failed;
      count_late_o[head_patch]    = record.late;
    end
  end

  assign count_stale_o   = header_flit && !header_good;
  assign latency_valid_o = record_load;
  assign latency_patch_o = head_q.patch;
  assign latency_o       = record_latency;

`ifndef SYNTHESIS
  // per-patch round order, judged at each kept header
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
        end else if (header_flit && header_good && (32'(incoming_patch) == patch)) begin
          next_known_q[patch] <= !incoming_header.final_job;
          next_round_q[patch] <= incoming_header.window_start +
              round_t'(incoming_header.commit_rounds);
        end
      end
    end
  end

  round_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_flit && header_good && next_known_q[incoming_patch] |->
      incoming_header.window_start == next_round_q[incoming_patch]);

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
      accept_flit && in_packet_q |->
      (result_flit_i.last == (receive_count_q == decision_flits_q)));

  commit_rounds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_flit |-> (incoming_header.commit_rounds != '0) &&
      (32'(incoming_header.commit_rounds) <= MAX_WINDOW));

  // the staged flit belongs to the packet of the stored header
  stage_in_packet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> keep_q && (in_packet_q != stage_last_q));

  // the words used lie inside the committed slots
  mask_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_read |-> 32'(word_slot_q) < 32'(head_q.commit_rounds));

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
  for (genvar word = 0; word < MASK_WORDS; word++) begin : g_mask_check
    logic [SLOT_INDEX_W:0] read_slot;
    logic [PROFILE_W+PHASE_W-1:0] read_tag;

    assign read_slot = (word >= 32'(word_index_q)) ? word_slot_q : later_slot;
    assign read_tag = (32'(read_slot) < MAX_WINDOW) ?
        head_q.profile_phase[read_slot[SLOT_INDEX_W-1:0]] : '0;

    mask_read_own_row_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mask_read && 32'(read_slot) < 32'(head_q.commit_rounds) |->
        32'(mask_read_row[word]) < MASK_ROWS &&
        32'(mask_read_row[word]) / PHASES == 32'(read_tag[PROFILE_W+PHASE_W-1:PHASE_W]) &&
        32'(mask_read_row[word]) % PHASES == 32'(read_tag[PHASE_W-1:0]));
  end

  mask_write_own_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_write |-> 32'(mask_write_row) < MASK_ROWS &&
      32'(mask_write_row) / PHASES == 32'(table_flit_i.profile) &&
      32'(mask_write_row) % PHASES == 32'(table_flit_i.phase));
`endif

endmodule
