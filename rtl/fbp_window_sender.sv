module fbp_window_sender #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type job_flit_t = fbp_pkg::fbp_job_flit_t,
    localparam int unsigned SlotW = fbp_pkg::SLOT_W,
    localparam int unsigned HistIdxW = $clog2(fbp_pkg::HISTORY_ROUNDS),
    localparam int unsigned HistCountW = $clog2(fbp_pkg::HISTORY_ROUNDS + 1),
    localparam int unsigned DetsW = fbp_pkg::DETS_PER_ROUND,
    localparam int unsigned MechsW = fbp_pkg::MECHS_PER_ROUND
) (
    input logic clk_i,
    input logic rst_ni,

    input fbp_pkg::fbp_job_grant_t grant_i,

    input fbp_pkg::window_t       [CFG.patches-1:0]                         job_len_i,
    input fbp_pkg::window_t       [CFG.patches-1:0]                         job_commit_i,
    input logic                   [CFG.patches-1:0]                         job_final_i,
    input fbp_pkg::stamp_t        [CFG.patches-1:0]                         job_deadline_i,
    input fbp_pkg::epoch_t        [CFG.patches-1:0]                         epoch_i,
    input logic                   [CFG.patches-1:0][             SlotW-1:0] head_i,
    input fbp_pkg::fbp_slot_tag_t [CFG.patches-1:0][fbp_pkg::DET_SLOTS-1:0] tag_i,
    input logic                   [CFG.patches-1:0][          HistIdxW-1:0] hist_ptr_i,
    input logic                   [CFG.patches-1:0][        HistCountW-1:0] hist_count_i,

    output fbp_pkg::patch_t                read_patch_o,
    output logic                           det_read_o,
    output logic            [   SlotW-1:0] det_read_slot_o,
    input  fbp_pkg::round_t                det_read_round_i,
    input  logic            [   DetsW-1:0] det_read_enables_i,
    input  logic            [   DetsW-1:0] det_read_detectors_i,
    output logic                           hist_read_o,
    output logic            [HistIdxW-1:0] hist_read_index_o,
    input  logic            [  MechsW-1:0] hist_read_row_i,

    output logic      job_valid_o,
    input  logic      job_ready_i,
    output job_flit_t job_flit_o,

    output logic [CFG.patches-1:0] packet_busy_o
);

  import fbp_pkg::*;

  localparam int unsigned Patches = CFG.patches;
  localparam int unsigned Engines = CFG.engines;
  localparam int unsigned PatchIndexW = (Patches > 1) ? $clog2(Patches) : 1;
  localparam int unsigned FifoCountW = $clog2(MAX_ENGINES + 1);
  localparam int unsigned GatherW = $clog2(MAX_WINDOW + 1);
  localparam int unsigned SectionW = 4;
  localparam int unsigned SynBufW = MAX_WINDOW * DETS_PER_ROUND;
  localparam int unsigned HistBufW = HISTORY_FLITS * FLIT_W;

  typedef logic [PatchIndexW-1:0] patch_index_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [HistIdxW-1:0] hist_idx_t;
  typedef logic [HistCountW-1:0] hist_count_t;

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

  // packet state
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
  hist_idx_t                        pop_hist_ptr;
  window_t                          pop_commit;
  logic                             pop_final;
  stamp_t                           pop_deadline;
  epoch_t                           pop_epoch;
  fbp_slot_tag_t   [ DET_SLOTS-1:0] pop_slot_tags;
  fbp_slot_tag_t   [MAX_WINDOW-1:0] pop_tags;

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
  // The queue holds patches of the build only. The range test bounds the reads for synthesis.
  always_comb begin
    pop_patch      = fifo_entry_q[0].patch;
    pop_len        = '0;
    pop_head       = '0;
    pop_hist_count = '0;
    pop_hist_ptr   = '0;
    pop_commit     = '0;
    pop_final      = 1'b0;
    pop_deadline   = '0;
    pop_epoch      = '0;
    pop_slot_tags  = '0;
    if (32'(index_of(pop_patch)) < Patches) begin
      pop_len        = job_len_i[index_of(pop_patch)];
      pop_head       = head_i[index_of(pop_patch)];
      pop_hist_count = hist_count_i[index_of(pop_patch)];
      pop_hist_ptr   = hist_ptr_i[index_of(pop_patch)];
      pop_commit     = job_commit_i[index_of(pop_patch)];
      pop_final      = job_final_i[index_of(pop_patch)];
      pop_deadline   = job_deadline_i[index_of(pop_patch)];
      pop_epoch      = epoch_i[index_of(pop_patch)];
      pop_slot_tags  = tag_i[index_of(pop_patch)];
    end
    for (int k = 0; k < MAX_WINDOW; k++) begin
      pop_tags[k] = (k < int'(pop_len)) ? pop_slot_tags[pop_head+slot_t'(k)] : '0;
    end
  end

  // reads start in the pop cycle, one row of each memory per cycle
  assign gather_end = (int'(send_len_q) > HISTORY_ROUNDS) ? GatherW'(send_len_q) :
      GatherW'(HISTORY_ROUNDS);
  assign read_patch_o = fifo_pop ? pop_patch : send_patch_q;
  assign det_read_o = fifo_pop ||
      (send_state_q == SEND_FLITS && gather_index_q < GatherW'(send_len_q));
  assign det_read_slot_o = fifo_pop ? pop_head : send_head_q + slot_t'(gather_index_q);
  assign hist_read_o = fifo_pop ||
      (send_state_q == SEND_FLITS && int'(gather_index_q) < HISTORY_ROUNDS);
  assign hist_read_index_o = fifo_pop ? pop_hist_ptr : send_hist_index_q;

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
      det_capture_q <= det_read_o;
      hist_capture_q <= hist_read_o;
      capture_index_q <= fifo_pop ? '0 : gather_index_q;
      hist_zero_q     <= fifo_pop ? int'(pop_hist_count) < HISTORY_ROUNDS :
          int'(gather_index_q) + int'(send_hist_count_q) < HISTORY_ROUNDS;
      if (hist_read_o) begin
        send_hist_index_q <= hist_next(hist_read_index_o);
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
        send_commit_q     <= pop_commit;
        send_final_q      <= pop_final;
        send_deadline_q   <= pop_deadline;
        send_epoch_q      <= pop_epoch;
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
      syndrome_buf_q[int'(capture_index_q)*DETS_PER_ROUND+:DETS_PER_ROUND] <= det_read_detectors_i;
      enable_buf_q[int'(capture_index_q)*DETS_PER_ROUND+:DETS_PER_ROUND]   <= det_read_enables_i;
      if (capture_index_q == '0) begin
        window_round_q <= det_read_round_i;
      end
    end

    if (fifo_pop) begin
      history_buf_q <= '0;
    end else if (hist_capture_q) begin
      history_buf_q[int'(capture_index_q)*MECHS_PER_ROUND+:MECHS_PER_ROUND] <=
          hist_zero_q ? '0 : hist_read_row_i;
    end

    if (out_load) begin
      out_flit_q <= '{dest: send_engine_q, last: packet_end, data: out_data};
    end
  end

  assign job_valid_o = out_valid_q;
  assign job_flit_o  = out_flit_q;

  // patches with a queued or partly sent packet
  always_comb begin
    for (int p = 0; p < Patches; p++) begin
      packet_busy_o[p] = (send_state_q != SEND_IDLE && int'(send_patch_q) == p) ||
          (out_valid_q && int'(out_patch_q) == p);
      for (int e = 0; e < Engines; e++) begin
        if (fifo_valid_q[e] && int'(fifo_entry_q[e].patch) == p) begin
          packet_busy_o[p] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // grant queue
  grant_queue_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> int'(fifo_count) < Engines || fifo_pop);

  fifo_packed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_count == '0 || fifo_valid_q[int'(fifo_count)-1]);

  queue_head_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_q[0] |-> int'(fifo_entry_q[0].patch) < Patches);

  // section reads stay inside their buffers
  section_in_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_state_q == SEND_FLITS |->
      ((section_q != SECTION_SYNDROME && section_q != SECTION_ENABLES) ||
       (int'(section_index_q) + 1) * FLIT_W <= SynBufW) &&
      (section_q != SECTION_HISTORY || (int'(section_index_q) + 1) * FLIT_W <= HistBufW));

  // job stream
  job_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_flit_o
  ));
`endif

endmodule
