  // lemmas that tie the window memory to the checker's ring
  for (genvar p = 0; p < PATCHES && LEMMAS; p++) begin : g_lemma
    stored_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(u_window.stored_q[p]) == 32'(u_check.held_rounds[p]));

    head_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_window.head_q[p] == u_check.released_q[p][SLOT_W-1:0]);

    overflow_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !u_check.overflow_q[p]);

    outstanding_l :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_check.job_open_q[p] || u_window.outstanding_q[p]);

    for (genvar s = 0; s < DET_SLOTS; s++) begin : g_slot
      logic held;
      logic [SLOT_W-1:0] offset;
      logic [SLOT_W:0] ring_slot;

      assign offset = SLOT_W'(s - 32'(u_window.head_q[p]));
      assign held = 32'(offset) < 32'(u_check.held_rounds[p]);
      assign ring_slot = (SLOT_W + 1)'(32'(u_check.released_q[p]) + 32'(offset));

      end_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !held || u_window.end_q[p][s] == u_check.ring_end_q[p][ring_slot]);

      round_l :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !held || u_window.u_det_ram.g_keep.memory_q[p*DET_SLOTS+s] ==
          u_check.ring_round_q[p][ring_slot]);
    end
  end

  // reach of the proof, on patch 0: transfers since reset, and a flush that dropped rounds
  logic [1:0] transfers_q;
  logic final_seen_q;
  logic dropped_q;
  logic job_zero;
  logic transfer_zero;

  always_comb begin
    job_zero = 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      job_zero = job_zero || (u_check.job_checked[e] && (u_check.job_patch[e] == '0));
    end
  end
  assign transfer_zero = u_check.commit_checked && (u_check.commit_patch == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers_q  <= '0;
      final_seen_q <= 1'b0;
      dropped_q    <= 1'b0;
    end else begin
      if (transfer_zero && transfers_q != 2'd3) begin
        transfers_q <= transfers_q + 1'b1;
      end
      if (transfer_zero && u_check.commit_header.final_job) begin
        final_seen_q <= 1'b1;
      end
      if (flush[0] && transfers_q != '0 && u_check.held_rounds[0] != '0) begin
        dropped_q <= 1'b1;
      end
    end
  end

  // each bit of COVERS enables one case
  if (COVERS[0]) begin : g_first_transfer
    first_transfer_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) transfer_zero);
  end

  if (COVERS[1]) begin : g_first_final
    first_final_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) transfer_zero && u_check.commit_header.final_job);
  end

  if (COVERS[2]) begin : g_second_job
    second_job_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) job_zero && transfers_q == 2'd1);
  end

  if (COVERS[3]) begin : g_second_transfer
    second_transfer_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) transfer_zero && transfers_q == 2'd1);
  end

  if (COVERS[4]) begin : g_regular_then_final
    regular_then_final_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) transfer_zero && u_check.commit_header.final_job && transfers_q != '0);
  end

  if (COVERS[5]) begin : g_after_final
    after_final_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) transfer_zero && final_seen_q);
  end

  if (COVERS[6]) begin : g_restart
    restart_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) transfer_zero && dropped_q);
  end

  if (COVERS[7]) begin : g_third_job
    third_job_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) job_zero && transfers_q == 2'd2);
  end

  if (COVERS[8]) begin : g_third_transfer
    third_transfer_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) transfer_zero && transfers_q == 2'd2);
  end
