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

    output logic      job_valid_o,
    input  logic      job_ready_i,
    output job_flit_t job_flit_o,

    input  logic         commit_valid_i,
    output logic         commit_ready_o,
    // the source engine of a result is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  result_flit_t commit_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output fbp_pkg::epoch_t [CFG.patches-1:0] epoch_o,
    output logic [CFG.patches-1:0] packet_busy_o,
    output logic [CFG.patches-1:0] final_done_o,
    output logic [fbp_pkg::PROFILES-1:0] slot_busy_o,
    output fbp_pkg::fbp_fault_event_t fault_o,
    output logic [CFG.patches-1:0] count_job_o
);

  import fbp_pkg::*;

  localparam int unsigned Patches = CFG.patches;
  localparam int unsigned Engines = CFG.engines;
  localparam int unsigned PatchIndexW = (Patches > 1) ? $clog2(Patches) : 1;
  localparam int unsigned DetAddrW = $clog2(Patches * DET_SLOTS);
  localparam int unsigned HistAddrW = (Patches * HISTORY_ROUNDS > 1) ? $clog2(
      Patches * HISTORY_ROUNDS
  ) : 1;
  localparam int unsigned CountW = $clog2(DET_SLOTS + 1);
  localparam int unsigned HistIdxW = $clog2(HISTORY_ROUNDS);
  localparam int unsigned HistCountW = $clog2(HISTORY_ROUNDS + 1);
  localparam int unsigned FifoCountW = $clog2(MAX_ENGINES + 1);
  localparam int unsigned GatherW = $clog2(MAX_WINDOW + 1);
  localparam int unsigned SectionW = 4;
  localparam int unsigned UnitW = 32;
  localparam int unsigned UnitCountW = 4;
  localparam int unsigned FlitUnits = FLIT_W / UnitW;
  localparam int unsigned RowUnits = MECHS_PER_ROUND / UnitW;
  localparam int unsigned RowAccW = (RowUnits - 1 + FlitUnits) * UnitW;
  localparam int unsigned SynBufW = MAX_WINDOW * DETS_PER_ROUND;
  localparam int unsigned HistBufW = HISTORY_FLITS * FLIT_W;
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

  typedef struct packed {
    patch_t  patch;
    engine_t engine;
  } grant_entry_t;

  typedef enum logic {
    SEND_IDLE,
    SEND_FLITS
  } send_state_e;

  typedef enum logic [2:0] {
    SECTION_HEADER,
    SECTION_TAGS,
    SECTION_SYNDROME,
    SECTION_ENABLES,
    SECTION_HISTORY
  } section_e;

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

  // flits per syndrome or enable section, ceil(96 len / 128)
  function automatic logic [SectionW-1:0] section_flits(window_t len);
    logic [SectionW-1:0] flits;
    flits = '0;
    for (int k = 1; k <= MAX_WINDOW; k++) begin
      if (int'(len) == k) begin
        flits = SectionW'((k * DETS_PER_ROUND + FLIT_W - 1) / FLIT_W);
      end
    end
    return flits;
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
  slot_t                         head_q         [Patches];
  count_t                        stored_q       [Patches];
  logic          [DET_SLOTS-1:0] end_q          [Patches];
  stamp_t                        deadline_q     [Patches] [DET_SLOTS];
  fbp_slot_tag_t                 tag_q          [Patches] [DET_SLOTS];
  logic                          outstanding_q  [Patches];
  epoch_t                        epoch_q        [Patches];
  hist_idx_t                     hist_ptr_q     [Patches];
  hist_count_t                   hist_count_q   [Patches];

  logic                          req_valid_q    [Patches];
  logic                          req_final_q    [Patches];
  window_t                       req_len_q      [Patches];
  window_t                       req_commit_q   [Patches];
  stamp_t                        req_deadline_q [Patches];

  window_t                       job_len_q      [Patches];
  window_t                       job_commit_q   [Patches];
  logic                          job_final_q    [Patches];
  stamp_t                        job_deadline_q [Patches];

  logic                          final_done_q   [Patches];
  logic                          count_job_q    [Patches];

  // detector input
  logic                          det_fire;
  patch_t                        det_patch;
  logic                          det_store      [Patches];
  logic                          det_full_hit   [Patches];
  logic                          det_write;
  det_addr_t                     det_write_addr;
  det_row_t                      det_write_row;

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
  logic                                commit_done;

  assign commit_ready_o = rst_ni;
  assign commit_fire    = commit_valid_i && commit_ready_o;
  assign commit_header  = fbp_result_header_t'(commit_flit_i.data);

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
        commit_index_q   <= hist_ptr_q[index_of(commit_header.patch)];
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
  logic [PROFILES-1:0] slot_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      for (int k = 0; k < PROFILES; k++) begin
        logic busy;
        busy = 1'b0;
        for (int p = 0; p < Patches; p++) begin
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

  // grant queue
  grant_entry_t                  fifo_entry_q[Engines];
  logic                          fifo_valid_q[Engines];
  logic         [FifoCountW-1:0] fifo_count;
  logic                          fifo_pop;
  logic                          fifo_push;

  always_comb begin
    fifo_count = '0;
    for (int e = 0; e < Engines; e++) begin
      fifo_count = fifo_count + FifoCountW'(fifo_valid_q[e]);
    end
  end

  assign fifo_push = grant_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Engines; e++) begin
        fifo_valid_q[e] <= 1'b0;
        fifo_entry_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Engines; e++) begin
        logic         valid_next;
        grant_entry_t entry_next;
        valid_next = fifo_valid_q[e];
        entry_next = fifo_entry_q[e];
        if (fifo_pop) begin
          if (e + 1 < Engines) begin
            valid_next = fifo_valid_q[(e+1)%Engines];
            entry_next = fifo_entry_q[(e+1)%Engines];
          end else begin
            valid_next = 1'b0;
          end
        end
        if (fifo_push && int'(fifo_count) - int'(fifo_pop) == e) begin
          valid_next = 1'b1;
          entry_next = '{patch: grant_i.patch, engine: grant_i.engine};
        end
        fifo_valid_q[e] <= valid_next;
        fifo_entry_q[e] <= entry_next;
      end
    end
  end

  // packet sender
  send_state_e                      send_state_q;
  section_e                         section_q;
  logic            [  SectionW-1:0] section_index_q;
  patch_t                           send_patch_q;
  engine_t                          send_engine_q;
  window_t                          send_len_q;
  window_t                          send_commit_q;
  logic                             send_final_q;
  stamp_t                           send_deadline_q;
  epoch_t                           send_epoch_q;
  slot_t                            send_head_q;
  hist_idx_t                        send_hist_index_q;
  hist_count_t                      send_hist_count_q;
  logic            [   GatherW-1:0] gather_index_q;
  logic                             det_capture_q;
  logic                             hist_capture_q;
  logic                             hist_zero_q;
  logic            [   GatherW-1:0] capture_index_q;
  logic            [   GatherW-1:0] det_rows_q;
  logic            [   GatherW-1:0] hist_rows_q;
  logic                             out_valid_q;
  job_flit_t                        out_flit_q;
  patch_t                           out_patch_q;

  round_t                           window_round_q;
  fbp_slot_tag_t   [MAX_WINDOW-1:0] window_tags_q;
  logic            [   SynBufW-1:0] syndrome_buf_q;
  logic            [   SynBufW-1:0] enable_buf_q;
  logic            [  HistBufW-1:0] history_buf_q;

  patch_t                           pop_patch;
  window_t                          pop_len;
  slot_t                            pop_head;
  hist_count_t                      pop_hist_count;
  fbp_slot_tag_t   [MAX_WINDOW-1:0] pop_tags;

  logic                             det_read;
  det_addr_t                        det_read_addr;
  det_row_t                         det_read_row;
  logic                             hist_read;
  hist_idx_t                        hist_read_index;
  hist_addr_t                       hist_read_addr;
  hist_row_t                        hist_read_row;
  logic            [   GatherW-1:0] gather_end;
  logic                             flit_ready;
  logic                             out_load;
  logic            [  SectionW-1:0] section_size;
  logic                             section_end;
  logic                             packet_end;
  logic            [    FLIT_W-1:0] out_data;
  fbp_job_header_t                  out_header;
  fbp_job_tags_t                    out_tags;

  assign fifo_pop = send_state_q == SEND_IDLE && fifo_valid_q[0];

  // job of the queue head
  always_comb begin
    pop_patch      = fifo_entry_q[0].patch;
    pop_len        = job_len_q[index_of(pop_patch)];
    pop_head       = head_q[index_of(pop_patch)];
    pop_hist_count = hist_count_q[index_of(pop_patch)];
    for (int k = 0; k < MAX_WINDOW; k++) begin
      pop_tags[k] = (k < int'(pop_len)) ? tag_q[index_of(pop_patch)][pop_head+slot_t'(k)] : '0;
    end
  end

  // reads start in the pop cycle, one row of each memory per cycle
  assign gather_end = (int'(send_len_q) > HISTORY_ROUNDS) ? GatherW'(send_len_q) :
      GatherW'(HISTORY_ROUNDS);
  assign det_read = fifo_pop || (send_state_q == SEND_FLITS && gather_index_q < GatherW'(send_len_q));
  assign hist_read = fifo_pop ||
      (send_state_q == SEND_FLITS && int'(gather_index_q) < HISTORY_ROUNDS);
  assign det_read_addr = fifo_pop ? det_addr(
      pop_patch, pop_head
  ) : det_addr(
      send_patch_q, send_head_q + slot_t'(gather_index_q)
  );
  assign hist_read_index = fifo_pop ? hist_ptr_q[index_of(pop_patch)] : send_hist_index_q;
  assign hist_read_addr = hist_addr(fifo_pop ? pop_patch : send_patch_q, hist_read_index);

  // a flit waits until the rows it covers have been captured
  always_comb begin
    unique case (section_q)
      SECTION_HEADER: begin
        flit_ready   = det_rows_q != '0;
        section_size = SectionW'(1);
      end
      SECTION_TAGS: begin
        flit_ready   = 1'b1;
        section_size = SectionW'(1);
      end
      SECTION_SYNDROME, SECTION_ENABLES: begin
        flit_ready = det_rows_q == GatherW'(send_len_q) ||
            int'(det_rows_q) * DETS_PER_ROUND >= (int'(section_index_q) + 1) * FLIT_W;
        section_size = section_flits(send_len_q);
      end
      default: begin
        flit_ready = int'(hist_rows_q) == HISTORY_ROUNDS ||
            int'(hist_rows_q) * MECHS_PER_ROUND >= (int'(section_index_q) + 1) * FLIT_W;
        section_size = SectionW'(HISTORY_FLITS);
      end
    endcase
  end

  assign out_load = send_state_q == SEND_FLITS && flit_ready && (!out_valid_q || job_ready_i);
  assign section_end = section_index_q == section_size - 1'b1;
  assign packet_end = section_q == SECTION_HISTORY && section_end;

  assign out_header = '{
          reserved: '0,
          deadline: send_deadline_q,
          final_job: send_final_q,
          commit_rounds: send_commit_q,
          window_rounds: send_len_q,
          window_start: window_round_q,
          epoch: send_epoch_q,
          patch: send_patch_q
      };
  assign out_tags = '{reserved: '0, tags: window_tags_q};

  always_comb begin
    unique case (section_q)
      SECTION_HEADER:   out_data = out_header;
      SECTION_TAGS:     out_data = out_tags;
      SECTION_SYNDROME: out_data = syndrome_buf_q[int'(section_index_q)*FLIT_W+:FLIT_W];
      SECTION_ENABLES:  out_data = enable_buf_q[int'(section_index_q)*FLIT_W+:FLIT_W];
      default:          out_data = history_buf_q[int'(section_index_q)*FLIT_W+:FLIT_W];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_state_q      <= SEND_IDLE;
      section_q         <= SECTION_HEADER;
      section_index_q   <= '0;
      send_patch_q      <= '0;
      send_engine_q     <= '0;
      send_len_q        <= '0;
      send_commit_q     <= '0;
      send_final_q      <= 1'b0;
      send_deadline_q   <= '0;
      send_epoch_q      <= '0;
      send_head_q       <= '0;
      send_hist_index_q <= '0;
      send_hist_count_q <= '0;
      gather_index_q    <= '0;
      det_capture_q     <= 1'b0;
      hist_capture_q    <= 1'b0;
      hist_zero_q       <= 1'b0;
      capture_index_q   <= '0;
      det_rows_q        <= '0;
      hist_rows_q       <= '0;
      out_valid_q       <= 1'b0;
      out_patch_q       <= '0;
    end else begin
      det_capture_q <= det_read;
      hist_capture_q <= hist_read;
      capture_index_q <= fifo_pop ? '0 : gather_index_q;
      hist_zero_q     <= fifo_pop ? int'(pop_hist_count) < HISTORY_ROUNDS :
          int'(gather_index_q) + int'(send_hist_count_q) < HISTORY_ROUNDS;
      if (hist_read) begin
        send_hist_index_q <= hist_next(hist_read_index);
      end

      if (fifo_pop) begin
        det_rows_q  <= '0;
        hist_rows_q <= '0;
      end else begin
        det_rows_q  <= det_rows_q + GatherW'(det_capture_q);
        hist_rows_q <= hist_rows_q + GatherW'(hist_capture_q);
      end

      if (fifo_pop) begin
        send_state_q      <= SEND_FLITS;
        section_q         <= SECTION_HEADER;
        section_index_q   <= '0;
        send_patch_q      <= pop_patch;
        send_engine_q     <= fifo_entry_q[0].engine;
        send_len_q        <= pop_len;
        send_commit_q     <= job_commit_q[index_of(pop_patch)];
        send_final_q      <= job_final_q[index_of(pop_patch)];
        send_deadline_q   <= job_deadline_q[index_of(pop_patch)];
        send_epoch_q      <= epoch_q[index_of(pop_patch)];
        send_head_q       <= pop_head;
        send_hist_count_q <= pop_hist_count;
        gather_index_q    <= GatherW'(1);
      end else if (send_state_q == SEND_FLITS) begin
        if (gather_index_q != gather_end) begin
          gather_index_q <= gather_index_q + 1'b1;
        end
        if (out_load) begin
          if (section_end) begin
            section_index_q <= '0;
            unique case (section_q)
              SECTION_HEADER:   section_q <= SECTION_TAGS;
              SECTION_TAGS:     section_q <= SECTION_SYNDROME;
              SECTION_SYNDROME: section_q <= SECTION_ENABLES;
              SECTION_ENABLES:  section_q <= SECTION_HISTORY;
              default:          send_state_q <= SEND_IDLE;
            endcase
          end else begin
            section_index_q <= section_index_q + 1'b1;
          end
        end
      end

      if (out_load) begin
        out_valid_q <= 1'b1;
        out_patch_q <= send_patch_q;
      end else if (job_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // gathered window and history
  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      syndrome_buf_q <= '0;
      enable_buf_q   <= '0;
      window_tags_q  <= pop_tags;
    end else if (det_capture_q) begin
      syndrome_buf_q[int'(capture_index_q)*DETS_PER_ROUND+:DETS_PER_ROUND] <=
          det_read_row.detectors;
      enable_buf_q[int'(capture_index_q)*DETS_PER_ROUND+:DETS_PER_ROUND] <= det_read_row.enables;
      if (capture_index_q == '0) begin
        window_round_q <= det_read_row.round;
      end
    end

    if (fifo_pop) begin
      history_buf_q <= '0;
    end else if (hist_capture_q) begin
      history_buf_q[int'(capture_index_q)*MECHS_PER_ROUND+:MECHS_PER_ROUND] <=
          hist_zero_q ? '0 : hist_read_row;
    end

    if (out_load) begin
      out_flit_q <= '{dest: send_engine_q, last: packet_end, data: out_data};
    end
  end

  assign job_valid_o = out_valid_q;
  assign job_flit_o  = out_flit_q;

  // memories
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
  always_comb begin
    for (int p = 0; p < Patches; p++) begin
      epoch_o[p] = epoch_q[p];
      final_done_o[p] = final_done_q[p];
      count_job_o[p] = count_job_q[p];
      packet_busy_o[p] = (send_state_q != SEND_IDLE && int'(send_patch_q) == p) ||
          (out_valid_q && int'(out_patch_q) == p);
      for (int e = 0; e < Engines; e++) begin
        if (fifo_valid_q[e] && int'(fifo_entry_q[e].patch) == p) begin
          packet_busy_o[p] = 1'b1;
        end
      end
    end
  end

  assign slot_busy_o = slot_busy_q;
  assign fault_o = fault_q;

`ifndef SYNTHESIS
  initial begin
    if (Patches < 1 || Patches > MAX_PATCHES) $fatal(1, "CFG.patches out of range");
    if (Engines < 1 || Engines > MAX_ENGINES) $fatal(1, "CFG.engines out of range");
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
      grant_i.valid |-> int'(grant_i.patch) < Patches && int'(grant_i.engine) < Engines);

  grant_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid |-> request_o[index_of(
      grant_i.patch
  )].valid);

  grant_queue_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> int'(fifo_count) < Engines || fifo_pop);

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

  // job stream
  job_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_flit_o
  ));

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

  // grant queue
  fifo_packed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_count == '0 || fifo_valid_q[int'(fifo_count)-1]);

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

endmodule
