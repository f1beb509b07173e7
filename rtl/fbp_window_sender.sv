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

    output logic      [CFG.engines-1:0] job_valid_o,
    input  logic      [CFG.engines-1:0] job_ready_i,
    output job_flit_t [CFG.engines-1:0] job_flit_o,

    output logic [CFG.patches-1:0] packet_busy_o
);

  import fbp_pkg::*;

  localparam int unsigned Patches = CFG.patches;
  localparam int unsigned Engines = CFG.engines;
  localparam int unsigned PatchIndexW = (Patches > 1) ? $clog2(Patches) : 1;
  localparam int unsigned EngineIndexW = (Engines > 1) ? $clog2(Engines) : 1;
  localparam int unsigned FifoCountW = $clog2(MAX_ENGINES + 1);
  localparam int unsigned GatherW = $clog2(MAX_WINDOW + 1);
  localparam int unsigned SectionW = 4;
  localparam int unsigned SynBufW = MAX_WINDOW * DETS_PER_ROUND;
  localparam int unsigned HistBufW = HISTORY_FLITS * FLIT_W;

  typedef logic [PatchIndexW-1:0] patch_index_t;
  typedef logic [EngineIndexW-1:0] engine_index_t;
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

  // callers have checked the engine against CFG.engines
  function automatic engine_index_t engine_index_of(engine_t engine);
    return engine_index_t'(engine);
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

  // a grant for an engine outside the build is dropped, so it cannot stall the queue
  assign fifo_push = grant_i.valid && 32'(grant_i.engine) < Engines;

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

  // streams, one per engine
  send_state_e                                    send_state_q        [Engines];
  section_e                                       section_q           [Engines];
  logic          [  SectionW-1:0]                 section_index_q     [Engines];
  patch_t                                         send_patch_q        [Engines];
  window_t                                        send_len_q          [Engines];
  window_t                                        send_commit_q       [Engines];
  logic                                           send_final_q        [Engines];
  stamp_t                                         send_deadline_q     [Engines];
  epoch_t                                         send_epoch_q        [Engines];
  logic          [   GatherW-1:0]                 det_rows_q          [Engines];
  logic          [   GatherW-1:0]                 hist_rows_q         [Engines];
  logic                                           out_valid_q         [Engines];
  patch_t                                         out_patch_q         [Engines];

  // packed, so that the proofs can name these stream registers and cut the buffers
  job_flit_t     [   Engines-1:0]                 out_flit_q;
  round_t        [   Engines-1:0]                 window_round_q;
  fbp_slot_tag_t [   Engines-1:0][MAX_WINDOW-1:0] window_tags_q;
  logic          [   Engines-1:0][   SynBufW-1:0] syndrome_buf_q;
  logic          [   Engines-1:0][   SynBufW-1:0] enable_buf_q;
  logic          [   Engines-1:0][  HistBufW-1:0] history_buf_q;

  logic                                           flit_ready          [Engines];
  logic                                           out_load            [Engines];
  logic          [  SectionW-1:0]                 section_size        [Engines];
  logic                                           section_end         [Engines];
  logic                                           packet_end          [Engines];
  logic          [    FLIT_W-1:0]                 out_data            [Engines];

  // shared reader of both memories
  logic                                           gather_active_q;
  engine_index_t                                  gather_engine_q;
  window_t                                        gather_len_q;
  slot_t                                          gather_head_q;
  hist_idx_t                                      gather_hist_index_q;
  hist_count_t                                    gather_hist_count_q;
  patch_t                                         gather_patch_q;
  logic          [   GatherW-1:0]                 gather_index_q;
  logic          [   GatherW-1:0]                 gather_end;
  logic                                           det_capture_q;
  logic                                           hist_capture_q;
  logic                                           hist_zero_q;
  logic          [   GatherW-1:0]                 capture_index_q;
  engine_index_t                                  capture_engine_q;

  patch_t                                         pop_patch;
  engine_index_t                                  pop_engine;
  window_t                                        pop_len;
  slot_t                                          pop_head;
  hist_count_t                                    pop_hist_count;
  hist_idx_t                                      pop_hist_ptr;
  window_t                                        pop_commit;
  logic                                           pop_final;
  stamp_t                                         pop_deadline;
  epoch_t                                         pop_epoch;
  fbp_slot_tag_t [ DET_SLOTS-1:0]                 pop_slot_tags;
  fbp_slot_tag_t [MAX_WINDOW-1:0]                 pop_tags;
  logic                                           pop_stream_idle;

  // job of the queue head
  // The queue holds patches and engines of the build only. The range tests bound the reads for
  // synthesis.
  always_comb begin
    pop_patch       = fifo_entry_q[0].patch;
    pop_engine      = engine_index_of(fifo_entry_q[0].engine);
    pop_len         = '0;
    pop_head        = '0;
    pop_hist_count  = '0;
    pop_hist_ptr    = '0;
    pop_commit      = '0;
    pop_final       = 1'b0;
    pop_deadline    = '0;
    pop_epoch       = '0;
    pop_slot_tags   = '0;
    pop_stream_idle = 1'b0;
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
    if (32'(pop_engine) < Engines) begin
      pop_stream_idle = send_state_q[pop_engine] == SEND_IDLE;
    end
    for (int k = 0; k < MAX_WINDOW; k++) begin
      pop_tags[k] = (k < int'(pop_len)) ? pop_slot_tags[pop_head+slot_t'(k)] : '0;
    end
  end

  // The reader starts the next job in the cycle after the last read of the one before. A job
  // waits in the queue while its engine's stream still holds a packet.
  assign fifo_pop = fifo_valid_q[0] && !gather_active_q && pop_stream_idle;

  // reads start in the pop cycle, one row of each memory per cycle
  assign gather_end = (int'(gather_len_q) > HISTORY_ROUNDS) ? GatherW'(gather_len_q) :
      GatherW'(HISTORY_ROUNDS);
  assign read_patch_o = fifo_pop ? pop_patch : gather_patch_q;
  assign det_read_o = fifo_pop || (gather_active_q && gather_index_q < GatherW'(gather_len_q));
  assign det_read_slot_o = fifo_pop ? pop_head : gather_head_q + slot_t'(gather_index_q);
  assign hist_read_o = fifo_pop || (gather_active_q && int'(gather_index_q) < HISTORY_ROUNDS);
  assign hist_read_index_o = fifo_pop ? pop_hist_ptr : gather_hist_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_active_q     <= 1'b0;
      gather_engine_q     <= '0;
      gather_len_q        <= '0;
      gather_head_q       <= '0;
      gather_hist_index_q <= '0;
      gather_hist_count_q <= '0;
      gather_patch_q      <= '0;
      gather_index_q      <= '0;
      det_capture_q       <= 1'b0;
      hist_capture_q      <= 1'b0;
      hist_zero_q         <= 1'b0;
      capture_index_q     <= '0;
      capture_engine_q    <= '0;
    end else begin
      det_capture_q <= det_read_o;
      hist_capture_q <= hist_read_o;
      capture_index_q <= fifo_pop ? '0 : gather_index_q;
      capture_engine_q <= fifo_pop ? pop_engine : gather_engine_q;
      hist_zero_q      <= fifo_pop ? int'(pop_hist_count) < HISTORY_ROUNDS :
          int'(gather_index_q) + int'(gather_hist_count_q) < HISTORY_ROUNDS;
      if (hist_read_o) begin
        gather_hist_index_q <= hist_next(hist_read_index_o);
      end

      if (fifo_pop) begin
        gather_active_q     <= 1'b1;
        gather_engine_q     <= pop_engine;
        gather_len_q        <= pop_len;
        gather_head_q       <= pop_head;
        gather_hist_count_q <= pop_hist_count;
        gather_patch_q      <= pop_patch;
        gather_index_q      <= GatherW'(1);
      end else if (gather_active_q) begin
        gather_index_q <= gather_index_q + 1'b1;
        if (gather_index_q + 1'b1 == gather_end) begin
          gather_active_q <= 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < Engines; e++) begin : g_stream
    logic start;
    logic det_capture;
    logic hist_capture;
    fbp_job_header_t out_header;
    fbp_job_tags_t out_tags;

    assign start = fifo_pop && pop_engine == engine_index_t'(e);
    assign det_capture = det_capture_q && capture_engine_q == engine_index_t'(e);
    assign hist_capture = hist_capture_q && capture_engine_q == engine_index_t'(e);

    // a flit waits until the rows it covers have been captured
    always_comb begin
      unique case (section_q[e])
        SECTION_HEADER: begin
          flit_ready[e]   = det_rows_q[e] != '0;
          section_size[e] = SectionW'(1);
        end
        SECTION_TAGS: begin
          flit_ready[e]   = 1'b1;
          section_size[e] = SectionW'(1);
        end
        SECTION_SYNDROME, SECTION_ENABLES: begin
          flit_ready[e] = det_rows_q[e] == GatherW'(send_len_q[e]) ||
              int'(det_rows_q[e]) * DETS_PER_ROUND >= (int'(section_index_q[e]) + 1) * FLIT_W;
          section_size[e] = section_flits(send_len_q[e]);
        end
        default: begin
          flit_ready[e] = int'(hist_rows_q[e]) == HISTORY_ROUNDS ||
              int'(hist_rows_q[e]) * MECHS_PER_ROUND >= (int'(section_index_q[e]) + 1) * FLIT_W;
          section_size[e] = SectionW'(HISTORY_FLITS);
        end
      endcase
    end

    assign out_load[e] = send_state_q[e] == SEND_FLITS && flit_ready[e] &&
        (!out_valid_q[e] || job_ready_i[e]);
    assign section_end[e] = section_index_q[e] == section_size[e] - 1'b1;
    assign packet_end[e] = section_q[e] == SECTION_HISTORY && section_end[e];

    assign out_header = '{
            reserved: '0,
            deadline: send_deadline_q[e],
            final_job: send_final_q[e],
            commit_rounds: send_commit_q[e],
            window_rounds: send_len_q[e],
            window_start: window_round_q[e],
            epoch: send_epoch_q[e],
            patch: send_patch_q[e]
        };
    assign out_tags = '{reserved: '0, tags: window_tags_q[e]};

    always_comb begin
      unique case (section_q[e])
        SECTION_HEADER: out_data[e] = out_header;
        SECTION_TAGS: out_data[e] = out_tags;
        SECTION_SYNDROME: out_data[e] = syndrome_buf_q[e][int'(section_index_q[e])*FLIT_W+:FLIT_W];
        SECTION_ENABLES: out_data[e] = enable_buf_q[e][int'(section_index_q[e])*FLIT_W+:FLIT_W];
        default: out_data[e] = history_buf_q[e][int'(section_index_q[e])*FLIT_W+:FLIT_W];
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        send_state_q[e]    <= SEND_IDLE;
        section_q[e]       <= SECTION_HEADER;
        section_index_q[e] <= '0;
        send_patch_q[e]    <= '0;
        send_len_q[e]      <= '0;
        send_commit_q[e]   <= '0;
        send_final_q[e]    <= 1'b0;
        send_deadline_q[e] <= '0;
        send_epoch_q[e]    <= '0;
        det_rows_q[e]      <= '0;
        hist_rows_q[e]     <= '0;
        out_valid_q[e]     <= 1'b0;
        out_patch_q[e]     <= '0;
      end else begin
        if (start) begin
          det_rows_q[e]  <= '0;
          hist_rows_q[e] <= '0;
        end else begin
          det_rows_q[e]  <= det_rows_q[e] + GatherW'(det_capture);
          hist_rows_q[e] <= hist_rows_q[e] + GatherW'(hist_capture);
        end

        if (start) begin
          send_state_q[e]    <= SEND_FLITS;
          section_q[e]       <= SECTION_HEADER;
          section_index_q[e] <= '0;
          send_patch_q[e]    <= pop_patch;
          send_len_q[e]      <= pop_len;
          send_commit_q[e]   <= pop_commit;
          send_final_q[e]    <= pop_final;
          send_deadline_q[e] <= pop_deadline;
          send_epoch_q[e]    <= pop_epoch;
        end else if (out_load[e]) begin
          if (section_end[e]) begin
            section_index_q[e] <= '0;
            unique case (section_q[e])
              SECTION_HEADER:   section_q[e] <= SECTION_TAGS;
              SECTION_TAGS:     section_q[e] <= SECTION_SYNDROME;
              SECTION_SYNDROME: section_q[e] <= SECTION_ENABLES;
              SECTION_ENABLES:  section_q[e] <= SECTION_HISTORY;
              default:          send_state_q[e] <= SEND_IDLE;
            endcase
          end else begin
            section_index_q[e] <= section_index_q[e] + 1'b1;
          end
        end

        if (out_load[e]) begin
          out_valid_q[e] <= 1'b1;
          out_patch_q[e] <= send_patch_q[e];
        end else if (job_ready_i[e]) begin
          out_valid_q[e] <= 1'b0;
        end
      end
    end

    // gathered window and history
    always_ff @(posedge clk_i) begin
      if (start) begin
        syndrome_buf_q[e] <= '0;
        enable_buf_q[e]   <= '0;
        window_tags_q[e]  <= pop_tags;
      end else if (det_capture) begin
        syndrome_buf_q[e][int'(capture_index_q)*DETS_PER_ROUND+:DETS_PER_ROUND] <=
            det_read_detectors_i;
        enable_buf_q[e][int'(capture_index_q)*DETS_PER_ROUND+:DETS_PER_ROUND] <= det_read_enables_i;
        if (capture_index_q == '0) begin
          window_round_q[e] <= det_read_round_i;
        end
      end

      if (start) begin
        history_buf_q[e] <= '0;
      end else if (hist_capture) begin
        history_buf_q[e][int'(capture_index_q)*MECHS_PER_ROUND+:MECHS_PER_ROUND] <=
            hist_zero_q ? '0 : hist_read_row_i;
      end

      if (out_load[e]) begin
        out_flit_q[e] <= '{dest: engine_t'(e), last: packet_end[e], data: out_data[e]};
      end
    end

    assign job_valid_o[e] = out_valid_q[e];
    assign job_flit_o[e]  = out_flit_q[e];
  end

  // patches with a queued or partly sent packet
  always_comb begin
    for (int p = 0; p < Patches; p++) begin
      packet_busy_o[p] = 1'b0;
      for (int e = 0; e < Engines; e++) begin
        if ((send_state_q[e] != SEND_IDLE && int'(send_patch_q[e]) == p) ||
            (out_valid_q[e] && int'(out_patch_q[e]) == p) ||
            (fifo_valid_q[e] && int'(fifo_entry_q[e].patch) == p)) begin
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

  grant_engine_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> 32'(grant_i.engine) < Engines);

  fifo_packed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_count == '0 || fifo_valid_q[int'(fifo_count)-1]);

  queue_head_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid_q[0] |-> int'(fifo_entry_q[0].patch) < Patches &&
      32'(fifo_entry_q[0].engine) < Engines);

  // reads of one job never overlap another's
  gather_in_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gather_active_q |-> gather_index_q != '0 && gather_index_q < gather_end);

  for (genvar e = 0; e < Engines; e++) begin : g_check
    // a stream holds one packet, and its rows come while it sends
    stream_free_at_start_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_stream[e].start |-> send_state_q[e] == SEND_IDLE);

    capture_while_sending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_stream[e].det_capture || g_stream[e].hist_capture |-> send_state_q[e] == SEND_FLITS);

    // section reads stay inside their buffers
    section_in_buffer_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_state_q[e] == SEND_FLITS |->
        ((section_q[e] != SECTION_SYNDROME && section_q[e] != SECTION_ENABLES) ||
         (int'(section_index_q[e]) + 1) * FLIT_W <= SynBufW) &&
        (section_q[e] != SECTION_HISTORY ||
         (int'(section_index_q[e]) + 1) * FLIT_W <= HistBufW));

    // job stream
    job_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_o[e] && !job_ready_i[e] |=> job_valid_o[e] && $stable(
        job_flit_o[e]
    ));
  end
`endif

endmodule
