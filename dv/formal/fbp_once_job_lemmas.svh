  // job lemmas, request to transfer
  // these copy the sender's state and section encodings, and must follow a change of its enums
  localparam logic SENDING_FLITS = 1'b1;
  localparam logic [2:0] HEADER_SECTION = 3'd0;
  localparam logic [2:0] TAGS_SECTION = 3'd1;
  localparam int unsigned INDEX_W = SLOT_W + 2;

  typedef logic [INDEX_W-1:0] index_t;

  logic flits_state;
  logic header_waiting;
  logic header_out;
  logic last_out;
  logic [ENGINE_INDEX_W-1:0] packet_engine;
  patch_index_t packet_patch;
  patch_index_t sender_patch;
  patch_index_t out_patch;
  fbp_job_header_t packet_header;

  assign flits_state = u_window.u_sender.send_state_q == SENDING_FLITS;
  assign header_waiting = flits_state && u_window.u_sender.section_q == HEADER_SECTION;
  assign header_out = flits_state && u_window.u_sender.section_q == TAGS_SECTION;
  assign last_out = u_window.u_sender.out_valid_q &&
      u_window.u_sender.out_flit_q.last;
  assign sender_patch = u_window.u_sender.send_patch_q[PATCH_INDEX_W-1:0];
  assign out_patch = u_window.u_sender.out_patch_q[PATCH_INDEX_W-1:0];
  assign packet_engine = u_window.u_sender.out_valid_q ?
      u_window.u_sender.out_flit_q.dest[ENGINE_INDEX_W-1:0] :
      u_window.u_sender.send_engine_q[ENGINE_INDEX_W-1:0];
  assign packet_patch = u_window.u_sender.out_valid_q ? out_patch : sender_patch;
  assign packet_header = load_header_q[packet_engine];

  // the window that the checker expects for each patch, from its ring
  logic [PATCHES-1:0] ready;
  window_t [PATCHES-1:0] expected_window;
  window_t [PATCHES-1:0] expected_commit;
  logic [PATCHES-1:0] expected_final;
  round_t [PATCHES-1:0] expected_start;

  always_comb begin
    for (int p = 0; p < PATCHES; p++) begin
      index_t  first;
      index_t  held;
      window_t window;
      first = u_check.released_q[p];
      held = u_check.tail_q[p] - first;
      window = window_q[p];
      expected_final[p] = 1'b0;
      expected_window[p] = window;
      expected_commit[p] = commit_q[p];
      for (int k = MAX_WINDOW - 1; k >= 0; k--) begin
        if (k < int'(window) && k < int'(held) &&
            u_check.ring_end_q[p][(SLOT_W+1)'(first+index_t'(k))]) begin
          expected_final[p]  = 1'b1;
          expected_window[p] = window_t'(k + 1);
          expected_commit[p] = window_t'(k + 1);
        end
      end
      ready[p] = expected_final[p] || 32'(held) >= 32'(window);
      expected_start[p] = u_check.ring_round_q[p][(SLOT_W+1)'(first)];
    end
  end

  // where each patch's job is in the window manager, and which engine each packet holds
  logic [PATCHES-1:0][2:0] window_stages;
  logic [PATCHES-1:0] window_open;
  logic [ENGINES-1:0][2:0] engine_stages;

  always_comb begin
    for (int p = 0; p < PATCHES; p++) begin
      window_stages[p] = '0;
      if (flits_state && sender_patch == patch_index_t'(p)) begin
        window_stages[p] = window_stages[p] + 1'b1;
      end
      if (last_out && out_patch == patch_index_t'(p)) begin
        window_stages[p] = window_stages[p] + 1'b1;
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (u_window.u_sender.fifo_valid_q[e] &&
            u_window.u_sender.fifo_entry_q[e].patch == patch_t'(p)) begin
          window_stages[p] = window_stages[p] + 1'b1;
        end
      end
      window_open[p] = (last_out && out_patch == patch_index_t'(p)) ||
          (flits_state && sender_patch == patch_index_t'(p) && !header_waiting &&
           !(header_out && u_window.u_sender.out_valid_q));
    end
    for (int e = 0; e < ENGINES; e++) begin
      engine_stages[e] = '0;
      if (flits_state && u_window.u_sender.send_engine_q == engine_t'(e)) begin
        engine_stages[e] = engine_stages[e] + 1'b1;
      end
      if (last_out && u_window.u_sender.out_flit_q.dest == engine_t'(e)) begin
        engine_stages[e] = engine_stages[e] + 1'b1;
      end
      for (int k = 0; k < ENGINES; k++) begin
        if (u_window.u_sender.fifo_valid_q[k] &&
            u_window.u_sender.fifo_entry_q[k].engine == engine_t'(e)) begin
          engine_stages[e] = engine_stages[e] + 1'b1;
        end
      end
    end
  end

  if (LEMMAS) begin : g_job_lemma
    for (genvar p = 0; p < PATCHES; p++) begin : g_patch
      request_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !u_window.req_valid_q[p] || (!u_window.outstanding_q[p] &&
          ready[p] && u_window.req_len_q[p] == expected_window[p] &&
          u_window.req_commit_q[p] == expected_commit[p] &&
          u_window.req_final_q[p] == expected_final[p]));

      job_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !u_window.outstanding_q[p] || (ready[p] &&
          u_window.job_len_q[p] == expected_window[p] &&
          u_window.job_commit_q[p] == expected_commit[p] &&
          u_window.job_final_q[p] == expected_final[p]));

      stored_bound_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(u_check.held_rounds[p]) <= DET_SLOTS);

    end

    for (genvar e = 0; e < ENGINES; e++) begin : g_engine
      engine_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(engine_stages[e]) == 32'(pending_q[e]));

      queue_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !u_window.u_sender.fifo_valid_q[e] ||
          (32'(u_window.u_sender.fifo_entry_q[e].patch) < PATCHES &&
           32'(u_window.u_sender.fifo_entry_q[e].engine) < ENGINES &&
           (e == 0 || u_window.u_sender.fifo_valid_q[e == 0 ? 0 : e-1])));
    end

    // packet in the sender
    sender_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !flits_state || (32'(u_window.u_sender.send_patch_q) < PATCHES &&
        32'(u_window.u_sender.send_engine_q) < ENGINES &&
        u_window.u_sender.section_q <= 3'd4 &&
        u_window.u_sender.section_index_q < u_window.u_sender.section_size &&
        u_window.u_sender.send_len_q == u_window.job_len_q[sender_patch] &&
        u_window.u_sender.gather_index_q != '0 &&
        u_window.u_sender.gather_index_q <= u_window.u_sender.gather_end &&
        32'(u_window.u_sender.det_rows_q) + 32'(u_window.u_sender.det_capture_q) ==
        ((32'(u_window.u_sender.gather_index_q) < 32'(u_window.u_sender.send_len_q)) ?
         32'(u_window.u_sender.gather_index_q) : 32'(u_window.u_sender.send_len_q)) &&
        (!u_window.u_sender.det_capture_q ||
         u_window.u_sender.capture_index_q == u_window.u_sender.det_rows_q)));

    header_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !header_waiting || (
        u_window.u_sender.send_len_q == expected_window[sender_patch] &&
        u_window.u_sender.send_commit_q == expected_commit[sender_patch] &&
        u_window.u_sender.send_final_q == expected_final[sender_patch] &&
        u_window.u_sender.send_epoch_q == epoch_o[sender_patch] &&
        u_window.u_sender.send_head_q == u_window.head_q[sender_patch] &&
        ((u_window.u_sender.det_capture_q &&
          u_window.u_sender.capture_index_q == '0) ?
         (u_window.u_sender.det_rows_q == '0 &&
          u_window.u_det_ram.g_keep.kept_q == expected_start[sender_patch]) :
         (u_window.u_sender.det_rows_q != '0 &&
          u_window.u_sender.window_round_q == expected_start[sender_patch]))));

    header_out_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !header_out || (u_window.u_sender.out_valid_q && u_check.job_match &&
        u_check.job_header.patch == u_window.u_sender.send_patch_q &&
        u_window.u_sender.out_patch_q == u_window.u_sender.send_patch_q &&
        u_window.u_sender.out_flit_q.dest == u_window.u_sender.send_engine_q));

    out_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_window.u_sender.out_valid_q || (
        u_window.u_sender.out_flit_q.last == (!flits_state || header_waiting) &&
        32'(u_window.u_sender.out_patch_q) < PATCHES &&
        32'(u_window.u_sender.out_flit_q.dest) < ENGINES &&
        (u_window.u_sender.out_flit_q.last || (
         u_window.u_sender.out_patch_q == u_window.u_sender.send_patch_q &&
         u_window.u_sender.out_flit_q.dest == u_window.u_sender.send_engine_q))));

    in_packet_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_check.job_in_packet_q == (u_window.u_sender.out_valid_q ?
        !header_out : (flits_state && !header_waiting)));

    loaded_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_check.job_in_packet_q || (packet_header.patch == patch_t'(packet_patch) &&
        packet_header.epoch == epoch_o[packet_patch] &&
        packet_header.window_start == expected_start[packet_patch] &&
        packet_header.commit_rounds == expected_commit[packet_patch] &&
        packet_header.final_job == expected_final[packet_patch]));

  end
