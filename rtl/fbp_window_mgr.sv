module fbp_window_mgr #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type det_round_t = fbp_pkg::fbp_det_round_t,
    parameter type job_flit_t = fbp_pkg::fbp_job_flit_t,
    parameter type result_flit_t = fbp_pkg::fbp_result_flit_t
) (
    input logic clk_i,
    // the two ready outputs follow the synchronised reset, so a transfer offered in the first
    // cycle after reset is taken at once
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic       det_valid_i,
    output logic       det_ready_o,
    input  det_round_t det_round_i,

    input fbp_pkg::window_t [CFG.patches-1:0] patch_window_i,
    input fbp_pkg::window_t [CFG.patches-1:0] patch_commit_i,
    input logic             [CFG.patches-1:0] patch_halt_i,
    input logic             [CFG.patches-1:0] flush_i,

    output fbp_pkg::fbp_job_request_t [CFG.patches-1:0] request_o,
    input fbp_pkg::fbp_job_grant_t grant_i,

    output logic      [CFG.engines-1:0] job_valid_o,
    input  logic      [CFG.engines-1:0] job_ready_i,
    output job_flit_t [CFG.engines-1:0] job_flit_o,

    input  logic         commit_valid_i,
    output logic         commit_ready_o,
    // the source engine of a result is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  result_flit_t commit_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output fbp_pkg::epoch_t [CFG.patches-1:0] epoch_o,
    output logic [CFG.patches-1:0] packet_busy_o,
    output logic [CFG.patches-1:0] final_done_o,
    output logic [CFG.patches-1:0] outstanding_o,
    output logic [fbp_pkg::PROFILES-1:0] slot_busy_o,
    output fbp_pkg::fbp_fault_event_t fault_o,
    output logic [CFG.patches-1:0] count_job_o
);

  import fbp_pkg::*;

  localparam int unsigned Patches = CFG.patches;
  localparam int unsigned PatchIndexW = (Patches > 1) ? $clog2(Patches) : 1;
  localparam int unsigned DetAddrW = $clog2(Patches * DET_SLOTS);
  localparam int unsigned HistAddrW = (Patches * HISTORY_ROUNDS > 1) ? $clog2(
      Patches * HISTORY_ROUNDS
  ) : 1;
  localparam int unsigned CountW = $clog2(DET_SLOTS + 1);
  localparam int unsigned HistIdxW = $clog2(HISTORY_ROUNDS);
  localparam int unsigned HistCountW = $clog2(HISTORY_ROUNDS + 1);
  localparam int unsigned UnitW = 32;
  localparam int unsigned UnitCountW = 4;
  localparam int unsigned FlitUnits = FLIT_W / UnitW;
  localparam int unsigned RowUnits = MECHS_PER_ROUND / UnitW;
  localparam int unsigned RowAccW = (RowUnits - 1 + FlitUnits) * UnitW;
  localparam int unsigned Deadline = DEADLINE_CYCLES;

  typedef logic [PatchIndexW-1:0] patch_index_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [HistIdxW-1:0] hist_idx_t;
  typedef logic [HistCountW-1:0] hist_count_t;
  typedef logic [DetAddrW-1:0] det_addr_t;
  typedef logic [HistAddrW-1:0] hist_addr_t;
  typedef logic [MECHS_PER_ROUND-1:0] hist_row_t;

  typedef struct packed {
    round_t                    round;
    logic [DETS_PER_ROUND-1:0] enables;
    logic [DETS_PER_ROUND-1:0] detectors;
  } det_row_t;

  // callers have checked the patch against CFG.patches
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic patch_index_t index_of(patch_t patch);
    return patch_index_t'(patch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic det_addr_t det_addr(patch_t patch, slot_t slot);
    return det_addr_t'(int'(patch) * DET_SLOTS + int'(slot));
  endfunction

  function automatic hist_addr_t hist_addr(patch_t patch, hist_idx_t index);
    return hist_addr_t'(int'(patch) * HISTORY_ROUNDS + int'(index));
  endfunction

  function automatic hist_idx_t hist_next(hist_idx_t index);
    return (int'(index) == HISTORY_ROUNDS - 1) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [JOB_LEN_W-1:0] packet_flits(window_t len);
    logic [JOB_LEN_W-1:0] flits;
    flits = '0;
    for (int k = 1; k <= MAX_WINDOW; k++) begin
      if (int'(len) == k) begin
        flits = JOB_LEN_W'(job_flits(k));
      end
    end
    return flits;
  endfunction

  // per-patch state
  count_t                                       stored_q       [Patches];
  logic          [DET_SLOTS-1:0]                end_q          [Patches];
  stamp_t                                       deadline_q     [Patches] [DET_SLOTS];
  logic                                         outstanding_q  [Patches];

  logic                                         req_valid_q    [Patches];
  logic                                         req_final_q    [Patches];
  window_t                                      req_len_q      [Patches];
  window_t                                      req_commit_q   [Patches];
  stamp_t                                       req_deadline_q [Patches];

  // per-patch state the sender reads
  slot_t         [  Patches-1:0]                head_q;
  fbp_slot_tag_t [  Patches-1:0][DET_SLOTS-1:0] tag_q;
  epoch_t        [  Patches-1:0]                epoch_q;
  hist_idx_t     [  Patches-1:0]                hist_ptr_q;
  hist_count_t   [  Patches-1:0]                hist_count_q;
  window_t       [  Patches-1:0]                job_len_q;
  window_t       [  Patches-1:0]                job_commit_q;
  logic          [  Patches-1:0]                job_final_q;
  stamp_t        [  Patches-1:0]                job_deadline_q;

  logic          [  Patches-1:0]                final_done_q;
  logic          [  Patches-1:0]                count_job_q;

  // detector input
  logic                                         det_fire;
  patch_t                                       det_patch;
  logic                                         det_store      [Patches];
  logic                                         det_full_hit   [Patches];
  logic                                         det_write;
  det_addr_t                                    det_write_addr;
  det_row_t                                     det_write_row;

  assign det_ready_o = rst_ni;
  assign det_fire    = det_valid_i && det_ready_o;
  assign det_patch   = det_round_i.patch;

  always_comb begin
    det_write      = 1'b0;
    det_write_addr = '0;
    for (int p = 0; p < Patches; p++) begin
      det_store[p]    = 1'b0;
      det_full_hit[p] = 1'b0;
      if (det_fire && int'(det_patch) == p && !patch_halt_i[p] && !flush_i[p]) begin
        if (int'(stored_q[p]) == DET_SLOTS) begin
          det_full_hit[p] = 1'b1;
        end else begin
          det_store[p]   = 1'b1;
          det_write      = 1'b1;
          det_write_addr = det_addr(det_patch, head_q[p] + slot_t'(stored_q[p]));
        end
      end
    end
  end

  assign det_write_row = '{
          round: det_round_i.round,
          enables: det_round_i.enables,
          detectors: det_round_i.detectors
      };

  // commit input
  logic                                commit_fire;
  logic                                commit_header_q;
  patch_t                              commit_patch_q;
  window_t                             commit_rounds_q;
  logic                                commit_final_q;
  window_t                             commit_written_q;
  hist_idx_t                           commit_index_q;
  logic               [UnitCountW-1:0] row_units_q;
  logic               [   RowAccW-1:0] row_acc_q;
  // only the patch, epoch, round count and final flag of a result header are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fbp_result_header_t                  commit_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [   RowAccW-1:0] row_merged;
  logic                                row_complete;
  logic                                hist_write;
  hist_addr_t                          hist_write_addr;
  hist_idx_t                           commit_index_next;
  patch_index_t                        commit_patch;
  hist_idx_t                           commit_hist_ptr;
  logic                                commit_done;

  assign commit_ready_o = rst_ni;
  assign commit_fire    = commit_valid_i && commit_ready_o;
  assign commit_header  = fbp_result_header_t'(commit_flit_i.data);

  // results name patches of the build only, and the range test bounds the read for synthesis
  assign commit_patch = index_of(commit_header.patch);
  assign commit_hist_ptr = (32'(commit_patch) < Patches) ? hist_ptr_q[commit_patch] : '0;

  always_comb begin
    row_merged = row_acc_q | (RowAccW'(commit_flit_i.data) << (int'(row_units_q) * UnitW));
    row_complete = (int'(row_units_q) + FlitUnits) >= RowUnits;
    hist_write = commit_fire && !commit_header_q && row_complete &&
        (commit_written_q < commit_rounds_q);
    hist_write_addr = hist_addr(commit_patch_q, commit_index_q);
    commit_index_next = hist_write ? hist_next(commit_index_q) : commit_index_q;
    commit_done = commit_fire && !commit_header_q && commit_flit_i.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_header_q  <= 1'b1;
      commit_patch_q   <= '0;
      commit_rounds_q  <= '0;
      commit_final_q   <= 1'b0;
      commit_written_q <= '0;
      commit_index_q   <= '0;
      row_units_q      <= '0;
    end else if (commit_fire) begin
      if (commit_header_q) begin
        commit_header_q  <= commit_flit_i.last;
        commit_patch_q   <= commit_header.patch;
        commit_rounds_q  <= commit_header.commit_rounds;
        commit_final_q   <= commit_header.final_job;
        commit_written_q <= '0;
        commit_index_q   <= commit_hist_ptr;
        row_units_q      <= '0;
      end else begin
        commit_header_q <= commit_flit_i.last;
        commit_index_q  <= commit_index_next;
        if (hist_write) begin
          commit_written_q <= commit_written_q + 1'b1;
        end
        if (commit_flit_i.last) begin
          row_units_q <= '0;
        end else if (row_complete) begin
          row_units_q <= row_units_q + UnitCountW'(FlitUnits) - UnitCountW'(RowUnits);
        end else begin
          row_units_q <= row_units_q + UnitCountW'(FlitUnits);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_fire) begin
      if (commit_header_q || commit_flit_i.last) begin
        row_acc_q <= '0;
      end else if (row_complete) begin
        row_acc_q <= row_merged >> MECHS_PER_ROUND;
      end else begin
        row_acc_q <= row_merged;
      end
    end
  end

  // job requests
  logic    req_valid_d   [Patches];
  logic    req_final_d   [Patches];
  window_t req_len_d     [Patches];
  window_t req_commit_d  [Patches];
  stamp_t  req_deadline_d[Patches];

  always_comb begin
    for (int p = 0; p < Patches; p++) begin
      logic  end_found;
      logic  enough;
      slot_t slot;
      req_final_d[p]  = 1'b0;
      req_len_d[p]    = patch_window_i[p];
      req_commit_d[p] = patch_commit_i[p];
      end_found       = 1'b0;
      for (int k = MAX_WINDOW - 1; k >= 0; k--) begin
        slot = head_q[p] + slot_t'(k);
        if (k < int'(patch_window_i[p]) && k < int'(stored_q[p]) && end_q[p][slot]) begin
          end_found       = 1'b1;
          req_len_d[p]    = window_t'(k + 1);
          req_commit_d[p] = window_t'(k + 1);
        end
      end
      req_final_d[p] = end_found;
      enough = int'(stored_q[p]) >= int'(patch_window_i[p]);
      req_valid_d[p] = (end_found || enough) && !outstanding_q[p] && !patch_halt_i[p] &&
          !flush_i[p] && !(grant_i.valid && int'(grant_i.patch) == p);
      slot = head_q[p] + slot_t'(req_len_d[p]) - 1'b1;
      req_deadline_d[p] = deadline_q[p][slot];
    end
  end

  always_comb begin
    for (int p = 0; p < Patches; p++) begin
      request_o[p] = '{
          valid: req_valid_q[p] && !patch_halt_i[p],
          deadline: req_deadline_q[p],
          final_job: req_final_q[p],
          window: req_len_q[p],
          flits: packet_flits(req_len_q[p])
      };
    end
  end

  // per-patch state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < Patches; p++) begin
        head_q[p]         <= '0;
        stored_q[p]       <= '0;
        end_q[p]          <= '0;
        outstanding_q[p]  <= 1'b0;
        epoch_q[p]        <= '0;
        hist_ptr_q[p]     <= '0;
        hist_count_q[p]   <= '0;
        req_valid_q[p]    <= 1'b0;
        req_final_q[p]    <= 1'b0;
        req_len_q[p]      <= '0;
        req_commit_q[p]   <= '0;
        req_deadline_q[p] <= '0;
        job_len_q[p]      <= '0;
        job_commit_q[p]   <= '0;
        job_final_q[p]    <= 1'b0;
        job_deadline_q[p] <= '0;
        final_done_q[p]   <= 1'b0;
        count_job_q[p]    <= 1'b0;
      end
    end else begin
      for (int p = 0; p < Patches; p++) begin
        logic committing;
        committing = commit_done && int'(commit_patch_q) == p;

        req_valid_q[p]    <= req_valid_d[p];
        req_final_q[p]    <= req_final_d[p];
        req_len_q[p]      <= req_len_d[p];
        req_commit_q[p]   <= req_commit_d[p];
        req_deadline_q[p] <= req_deadline_d[p];
        final_done_q[p]   <= committing && commit_final_q;
        count_job_q[p]    <= 1'b0;

        // new round at the tail
        if (det_store[p]) begin
          end_q[p][head_q[p]+slot_t'(stored_q[p])] <= det_round_i.last_round;
        end

        // grant
        if (grant_i.valid && int'(grant_i.patch) == p) begin
          outstanding_q[p]  <= 1'b1;
          job_len_q[p]      <= req_len_q[p];
          job_commit_q[p]   <= req_commit_q[p];
          job_final_q[p]    <= req_final_q[p];
          job_deadline_q[p] <= req_deadline_q[p];
          count_job_q[p]    <= 1'b1;
        end

        // committed result frees its rounds
        if (committing) begin
          outstanding_q[p] <= 1'b0;
          head_q[p]        <= head_q[p] + slot_t'(commit_rounds_q);
          hist_ptr_q[p]    <= commit_index_next;
          if (commit_final_q) begin
            hist_count_q[p] <= '0;
          end else if (int'(hist_count_q[p]) + int'(commit_rounds_q) >= HISTORY_ROUNDS) begin
            hist_count_q[p] <= hist_count_t'(HISTORY_ROUNDS);
          end else begin
            hist_count_q[p] <= hist_count_q[p] + hist_count_t'(commit_rounds_q);
          end
        end
        stored_q[p] <= stored_q[p] + count_t'(det_store[p]) -
            (committing ? count_t'(commit_rounds_q) : '0);

        if (flush_i[p]) begin
          head_q[p]        <= '0;
          stored_q[p]      <= '0;
          end_q[p]         <= '0;
          outstanding_q[p] <= 1'b0;
          hist_ptr_q[p]    <= '0;
          hist_count_q[p]  <= '0;
          epoch_q[p]       <= epoch_q[p] + 1'b1;
          final_done_q[p]  <= 1'b0;
        end
      end
    end
  end

  // per-slot data, masked by the stored count
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Patches; p++) begin
      if (det_store[p]) begin
        deadline_q[p][head_q[p]+slot_t'(stored_q[p])] <= det_round_i.stamp + stamp_t'(Deadline);
        tag_q[p][head_q[p]+slot_t'(stored_q[p])] <= '{
            profile: det_round_i.profile,
            phase: det_round_i.phase,
            since_start: det_round_i.since_start,
            since_swap: det_round_i.since_swap
        };
      end
    end
  end

  // profile slots in use
  // A round counts from the cycle it is stored, because the former no longer reports it then
  // and the stored rounds below reach the register a cycle later.
  logic [PROFILES-1:0] slot_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      for (int k = 0; k < PROFILES; k++) begin
        logic busy;
        busy = 1'b0;
        for (int p = 0; p < Patches; p++) begin
          if (det_store[p] && int'(det_round_i.profile) == k) begin
            busy = 1'b1;
          end
          for (int s = 0; s < DET_SLOTS; s++) begin
            slot_t offset;
            offset = slot_t'(s) - head_q[p];
            if (int'(offset) < int'(stored_q[p]) && int'(tag_q[p][s].profile) == k) begin
              busy = 1'b1;
            end
          end
        end
        slot_busy_q[k] <= busy;
      end
    end
  end

  // fault report
  fbp_fault_event_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '{valid: 1'b0, patch: '0, cause: FAULT_NONE};
    end else begin
      fault_q <= '{valid: 1'b0, patch: det_patch, cause: FAULT_DET_FULL};
      for (int p = 0; p < Patches; p++) begin
        if (det_full_hit[p]) begin
          fault_q.valid <= 1'b1;
        end
      end
    end
  end

  // packet sender
  patch_t     read_patch;
  logic       det_read;
  slot_t      det_read_slot;
  det_addr_t  det_read_addr;
  det_row_t   det_read_row;
  logic       hist_read;
  hist_idx_t  hist_read_index;
  hist_addr_t hist_read_addr;
  hist_row_t  hist_read_row;

  fbp_window_sender #(
      .CFG       (CFG),
      .job_flit_t(job_flit_t)
  ) u_sender (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .grant_i             (grant_i),
      .job_len_i           (job_len_q),
      .job_commit_i        (job_commit_q),
      .job_final_i         (job_final_q),
      .job_deadline_i      (job_deadline_q),
      .epoch_i             (epoch_q),
      .head_i              (head_q),
      .tag_i               (tag_q),
      .hist_ptr_i          (hist_ptr_q),
      .hist_count_i        (hist_count_q),
      .read_patch_o        (read_patch),
      .det_read_o          (det_read),
      .det_read_slot_o     (det_read_slot),
      .det_read_round_i    (det_read_row.round),
      .det_read_enables_i  (det_read_row.enables),
      .det_read_detectors_i(det_read_row.detectors),
      .hist_read_o         (hist_read),
      .hist_read_index_o   (hist_read_index),
      .hist_read_row_i     (hist_read_row),
      .job_valid_o         (job_valid_o),
      .job_ready_i         (job_ready_i),
      .job_flit_o          (job_flit_o),
      .packet_busy_o       (packet_busy_o)
  );

  // memories
  assign det_read_addr  = det_addr(read_patch, det_read_slot);
  assign hist_read_addr = hist_addr(read_patch, hist_read_index);

  fbp_ram_1r1w #(
      .WIDTH($bits(det_row_t)),
      .DEPTH(Patches * DET_SLOTS)
  ) u_det_ram (
      .clk_i       (clk_i),
      .write_i     (det_write),
      .write_addr_i(det_write_addr),
      .write_data_i(det_write_row),
      .read_i      (det_read),
      .read_addr_i (det_read_addr),
      .read_data_o (det_read_row)
  );

  fbp_ram_1r1w #(
      .WIDTH(MECHS_PER_ROUND),
      .DEPTH(Patches * HISTORY_ROUNDS)
  ) u_history_ram (
      .clk_i       (clk_i),
      .write_i     (hist_write),
      .write_addr_i(hist_write_addr),
      .write_data_i(row_merged[MECHS_PER_ROUND-1:0]),
      .read_i      (hist_read),
      .read_addr_i (hist_read_addr),
      .read_data_o (hist_read_row)
  );

  // outputs
  assign epoch_o      = epoch_q;
  assign final_done_o = final_done_q;

  always_comb begin
    for (int p = 0; p < Patches; p++) begin
      outstanding_o[p] = outstanding_q[p];
    end
  end
  assign count_job_o = count_job_q;
  assign slot_busy_o = slot_busy_q;
  assign fault_o     = fault_q;

`ifndef SYNTHESIS
  initial begin
    if (Patches < 1 || Patches > MAX_PATCHES) $fatal(1, "CFG.patches out of range");
    if (CFG.engines < 1 || CFG.engines > MAX_ENGINES) $fatal(1, "CFG.engines out of range");
    if (CFG.window_rounds < 2 || CFG.window_rounds > MAX_WINDOW) begin
      $fatal(1, "CFG.window_rounds out of range");
    end
  end

  // inputs in range
  det_patch_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_valid_i |-> int'(det_round_i.patch) < Patches);

  grant_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> int'(grant_i.patch) < Patches && int'(grant_i.engine) < CFG.engines);

  grant_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid |-> request_o[index_of(
      grant_i.patch
  )].valid);

  // an experiment starts in an empty memory or right behind an end round
  start_after_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_fire && det_round_i.start && int'(det_patch) < Patches && det_store[index_of(
      det_patch
  )] |-> stored_q[index_of(
      det_patch
  )] == '0 || end_q[index_of(
      det_patch
  )][head_q[index_of(
      det_patch
  )]+slot_t'(stored_q[index_of(
      det_patch
  )])-1'b1]);

  // result stream
  commit_header_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_fire && commit_header_q |->
      int'(commit_header.patch) < Patches && outstanding_q[index_of(
      commit_header.patch
  )] && !packet_busy_o[index_of(
      commit_header.patch
  )]);

  commit_epoch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_fire && commit_header_q |-> commit_header.epoch == epoch_q[index_of(
      commit_header.patch
  )]);

  commit_matches_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_fire && commit_header_q |->
      commit_header.commit_rounds == job_commit_q[index_of(
      commit_header.patch
  )] && commit_header.final_job == job_final_q[index_of(
      commit_header.patch
  )] && !commit_flit_i.last);

  commit_rows_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_done |-> commit_written_q + window_t'(hist_write) == commit_rounds_q);

  for (genvar p = 0; p < Patches; p++) begin : g_patch_checks
    flush_idle_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i[p] |-> !packet_busy_o[p] && !(!commit_header_q && int'(commit_patch_q) == p));

    stored_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(stored_q[p]) <= DET_SLOTS);

    commit_within_stored_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_done && int'(commit_patch_q) == p |-> int'(commit_rounds_q) <= int'(stored_q[p]));

    one_job_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_o[p].valid |-> !outstanding_q[p]);
  end
`endif

`ifndef SYNTHESIS
  // Every row of both memories lies in the region of the patch served, judged from the
  // address map. A read also needs a granted job of the patch and its packet under way.
  patch_index_t read_index;
  patch_index_t commit_index;

  assign read_index   = index_of(read_patch);
  assign commit_index = index_of(commit_patch_q);

  det_write_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_write |-> int'(det_write_addr) / DET_SLOTS == int'(det_round_i.patch));

  det_read_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_read |-> int'(read_patch) < Patches && int'(det_read_addr) / DET_SLOTS == int'(read_patch)
      && outstanding_q[read_index] && packet_busy_o[read_index]);

  history_write_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_write |-> int'(commit_patch_q) < Patches &&
      int'(hist_write_addr) >= int'(commit_patch_q) * HISTORY_ROUNDS &&
      int'(hist_write_addr) < (int'(commit_patch_q) + 1) * HISTORY_ROUNDS &&
      outstanding_q[commit_index]);

  history_read_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_read |-> int'(read_patch) < Patches &&
      int'(hist_read_addr) >= int'(read_patch) * HISTORY_ROUNDS &&
      int'(hist_read_addr) < (int'(read_patch) + 1) * HISTORY_ROUNDS &&
      outstanding_q[read_index] && packet_busy_o[read_index]);
`endif

endmodule
