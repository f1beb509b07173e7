  // job lemmas, request to transfer
  // these copy the sender's state and section encodings, and must follow a change of its enums
  localparam logic SENDING_FLITS = 1'b1;
  localparam logic [2:0] HEADER_SECTION = 3'd0;
  localparam logic [2:0] TAGS_SECTION = 3'd1;
  localparam int unsigned INDEX_W = SLOT_W + 2;

  typedef logic [INDEX_W-1:0] index_t;

  // each engine's packet stream
  logic [ENGINES-1:0] flits_state;
  logic [ENGINES-1:0] header_waiting;
  logic [ENGINES-1:0] header_out;
  logic [ENGINES-1:0] last_out;
  logic [ENGINES-1:0] capturing;
  logic [ENGINES-1:0] gathering;
  patch_index_t [ENGINES-1:0] sender_patch;
  patch_index_t [ENGINES-1:0] out_patch;
  patch_index_t [ENGINES-1:0] packet_patch;

  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      flits_state[s] = u_window.u_sender.send_state_q[s] == SENDING_FLITS;
      header_waiting[s] = flits_state[s] && u_window.u_sender.section_q[s] == HEADER_SECTION;
      header_out[s] = flits_state[s] && u_window.u_sender.section_q[s] == TAGS_SECTION;
      last_out[s] = u_window.u_sender.out_valid_q[s] && u_window.u_sender.out_flit_q[s].last;
      capturing[s] = u_window.u_sender.det_capture_q &&
          32'(u_window.u_sender.capture_engine_q) == s;
      gathering[s] = u_window.u_sender.gather_active_q &&
          32'(u_window.u_sender.gather_engine_q) == s;
      sender_patch[s] = u_window.u_sender.send_patch_q[s][PATCH_INDEX_W-1:0];
      out_patch[s] = u_window.u_sender.out_patch_q[s][PATCH_INDEX_W-1:0];
      packet_patch[s] = u_window.u_sender.out_valid_q[s] ? out_patch[s] : sender_patch[s];
    end
  end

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
      window_open[p] = 1'b0;
      for (int s = 0; s < ENGINES; s++) begin
        if (flits_state[s] && sender_patch[s] == patch_index_t'(p)) begin
          window_stages[p] = window_stages[p] + 1'b1;
        end
        if (last_out[s] && out_patch[s] == patch_index_t'(p)) begin
          window_stages[p] = window_stages[p] + 1'b1;
        end
        if ((last_out[s] && out_patch[s] == patch_index_t'(p)) ||
            (flits_state[s] && sender_patch[s] == patch_index_t'(p) && !header_waiting[s] &&
             !(header_out[s] && u_window.u_sender.out_valid_q[s]))) begin
          window_open[p] = 1'b1;
        end
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (u_window.u_sender.fifo_valid_q[e] &&
            u_window.u_sender.fifo_entry_q[e].patch == patch_t'(p)) begin
          window_stages[p] = window_stages[p] + 1'b1;
        end
      end
    end
    for (int e = 0; e < ENGINES; e++) begin
      engine_stages[e] = 3'(flits_state[e]) + 3'(last_out[e]);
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

    // the shared reader serves one stream at a time
    gather_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_window.u_sender.gather_active_q || (
        32'(u_window.u_sender.gather_engine_q) < ENGINES &&
        flits_state[u_window.u_sender.gather_engine_q] &&
        u_window.u_sender.gather_patch_q ==
        u_window.u_sender.send_patch_q[u_window.u_sender.gather_engine_q] &&
        u_window.u_sender.gather_len_q ==
        u_window.u_sender.send_len_q[u_window.u_sender.gather_engine_q] &&
        32'(u_window.u_sender.gather_patch_q) < PATCHES &&
        u_window.u_sender.gather_head_q ==
        u_window.head_q[u_window.u_sender.gather_patch_q[PATCH_INDEX_W-1:0]] &&
        u_window.u_sender.gather_index_q != '0 &&
        u_window.u_sender.gather_index_q < u_window.u_sender.gather_end));

    capture_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_window.u_sender.det_capture_q || (
        32'(u_window.u_sender.capture_engine_q) < ENGINES &&
        flits_state[u_window.u_sender.capture_engine_q]));

    for (genvar s = 0; s < ENGINES; s++) begin : g_stream
      // packet in the stream
      sender_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !flits_state[s] || (32'(u_window.u_sender.send_patch_q[s]) < PATCHES &&
          u_window.u_sender.section_q[s] <= 3'd4 &&
          u_window.u_sender.section_index_q[s] < u_window.u_sender.section_size[s] &&
          u_window.u_sender.send_len_q[s] == u_window.job_len_q[sender_patch[s]] &&
          32'(u_window.u_sender.det_rows_q[s]) + 32'(capturing[s]) ==
          ((gathering[s] &&
            32'(u_window.u_sender.gather_index_q) < 32'(u_window.u_sender.send_len_q[s])) ?
           32'(u_window.u_sender.gather_index_q) : 32'(u_window.u_sender.send_len_q[s])) &&
          (!capturing[s] ||
           u_window.u_sender.capture_index_q == u_window.u_sender.det_rows_q[s])));

      // the enable section ends only once every row is in
      rows_in_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !flits_state[s] || u_window.u_sender.section_q[s] != 3'd4 ||
          32'(u_window.u_sender.det_rows_q[s]) == 32'(u_window.u_sender.send_len_q[s]));

      header_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !header_waiting[s] || (
          u_window.u_sender.send_len_q[s] == expected_window[sender_patch[s]] &&
          u_window.u_sender.send_commit_q[s] == expected_commit[sender_patch[s]] &&
          u_window.u_sender.send_final_q[s] == expected_final[sender_patch[s]] &&
          u_window.u_sender.send_epoch_q[s] == epoch_o[sender_patch[s]] &&
          ((capturing[s] && u_window.u_sender.capture_index_q == '0) ?
           (u_window.u_sender.det_rows_q[s] == '0 &&
            u_window.u_det_ram.g_keep.kept_q == expected_start[sender_patch[s]]) :
           (u_window.u_sender.det_rows_q[s] != '0 &&
            u_window.u_sender.window_round_q[s] == expected_start[sender_patch[s]]))));

      header_out_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !header_out[s] || (u_window.u_sender.out_valid_q[s] && u_check.job_match[s] &&
          u_check.job_header[s].patch == u_window.u_sender.send_patch_q[s] &&
          u_window.u_sender.out_patch_q[s] == u_window.u_sender.send_patch_q[s] &&
          u_window.u_sender.out_flit_q[s].dest == engine_t'(s)));

      out_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !u_window.u_sender.out_valid_q[s] || (
          u_window.u_sender.out_flit_q[s].last == (!flits_state[s] || header_waiting[s]) &&
          32'(u_window.u_sender.out_patch_q[s]) < PATCHES &&
          u_window.u_sender.out_flit_q[s].dest == engine_t'(s) &&
          (u_window.u_sender.out_flit_q[s].last ||
           u_window.u_sender.out_patch_q[s] == u_window.u_sender.send_patch_q[s])));

      in_packet_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_check.job_in_packet_q[s] == (u_window.u_sender.out_valid_q[s] ?
          !header_out[s] : (flits_state[s] && !header_waiting[s])));

      loaded_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !u_check.job_in_packet_q[s] || (load_header_q[s].patch == patch_t'(packet_patch[s]) &&
          load_header_q[s].epoch == epoch_o[packet_patch[s]] &&
          load_header_q[s].window_start == expected_start[packet_patch[s]] &&
          load_header_q[s].commit_rounds == expected_commit[packet_patch[s]] &&
          load_header_q[s].final_job == expected_final[packet_patch[s]]));
    end

  end
