module fbp_commit_check
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    parameter int unsigned RESPONSE_BOUND = 64
) (
    // a checker reads only the fields it judges
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic             result_valid_i,
    input logic             result_ready_i,
    input fbp_result_flit_t result_flit_i,

    input epoch_t [CFG.patches-1:0] epoch_i,
    input logic   [CFG.patches-1:0] patch_halt_i,
    input logic   [CFG.patches-1:0] flush_i,

    input fbp_frm_req_t frm_req_i,
    input fbp_frm_rsp_t frm_rsp_i,

    input logic             wm_valid_i,
    input logic             wm_ready_i,
    input fbp_result_flit_t wm_flit_i
);

  localparam int unsigned P = CFG.patches;
  localparam int unsigned PATCH_INDEX_W = (P > 1) ? $clog2(P) : 1;
  localparam int unsigned FLIT_COUNT_W = $clog2(MAX_RESULT_FLITS + 1);
  localparam int unsigned AGE_W = $clog2(RESPONSE_BOUND + 1) + 1;

  // result packets in, judged on their header as the interface chapter states
  logic result_fire;
  logic in_packet_q;
  logic packet_live_q;
  logic [PATCH_INDEX_W-1:0] packet_patch_q;
  fbp_result_header_t result_header;
  logic header_fire;
  logic header_live;
  logic [PATCH_INDEX_W-1:0] header_patch;

  assign result_fire = result_valid_i && result_ready_i;
  assign result_header = fbp_result_header_t'(result_flit_i.data);
  assign header_fire = result_fire && !in_packet_q;
  assign header_patch = result_header.patch[PATCH_INDEX_W-1:0];
  assign header_live   = (32'(result_header.patch) < P) && !patch_halt_i[header_patch] &&
      (result_header.epoch == epoch_i[header_patch]) && !flush_i[header_patch];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q    <= 1'b0;
      packet_live_q  <= 1'b0;
      packet_patch_q <= '0;
    end else if (result_fire) begin
      in_packet_q <= !result_flit_i.last;
      if (header_fire) begin
        packet_live_q  <= header_live;
        packet_patch_q <= header_patch;
      end
    end
  end

  // one record and one decision transfer owed per live result
  logic [P-1:0] owe_record_q;
  logic [P-1:0] owe_transfer_q;
  logic [P-1:0] complete_q;
  round_t [P-1:0] owed_first_q;
  window_t [P-1:0] owed_rounds_q;
  logic [P-1:0] owed_final_q;
  epoch_t [P-1:0] owed_epoch_q;
  logic [AGE_W-1:0] age_q[P];

  // records out
  logic record_fire;
  fbp_frame_record_t record;
  logic record_decision;
  logic [PATCH_INDEX_W-1:0] record_patch;
  logic record_match;

  assign record_fire = frm_req_i.tvalid && frm_rsp_i.tready;
  assign record = fbp_frame_record_t'(frm_req_i.tdata);
  assign record_decision = record_fire && !record.fault;
  assign record_patch = record.patch[PATCH_INDEX_W-1:0];
  assign record_match = (32'(record.patch) < P) && owe_record_q[record_patch] &&
      (record.first_round == owed_first_q[record_patch]) &&
      (record.rounds == owed_rounds_q[record_patch]) &&
      (record.final_job == owed_final_q[record_patch]);

  // decisions to the window manager
  logic wm_fire;
  logic wm_in_packet_q;
  logic [PATCH_INDEX_W-1:0] wm_patch_q;
  logic [FLIT_COUNT_W-1:0] wm_flits_q;
  logic [FLIT_COUNT_W-1:0] wm_length_q;
  fbp_result_header_t wm_header;
  logic [PATCH_INDEX_W-1:0] wm_header_patch;
  logic wm_header_fire;
  logic wm_header_match;
  logic wm_tail_fire;

  assign wm_fire = wm_valid_i && wm_ready_i;
  assign wm_header = fbp_result_header_t'(wm_flit_i.data);
  assign wm_header_patch = wm_header.patch[PATCH_INDEX_W-1:0];
  assign wm_header_fire = wm_fire && !wm_in_packet_q;
  assign wm_header_match = (32'(wm_header.patch) < P) && owe_transfer_q[wm_header_patch] &&
      (wm_header.window_start == owed_first_q[wm_header_patch]) &&
      (wm_header.commit_rounds == owed_rounds_q[wm_header_patch]) &&
      (wm_header.final_job == owed_final_q[wm_header_patch]) &&
      (wm_header.epoch == owed_epoch_q[wm_header_patch]);
  assign wm_tail_fire = wm_fire && wm_flit_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_in_packet_q <= 1'b0;
      wm_patch_q     <= '0;
      wm_flits_q     <= '0;
      wm_length_q    <= '0;
    end else if (wm_fire) begin
      wm_in_packet_q <= !wm_flit_i.last;
      wm_flits_q     <= wm_header_fire ? FLIT_COUNT_W'(1) : wm_flits_q + 1'b1;
      if (wm_header_fire) begin
        wm_patch_q  <= wm_header_patch;
        wm_length_q <= FLIT_COUNT_W'(result_flits(32'(wm_header.commit_rounds)));
      end
    end
  end

  logic [PATCH_INDEX_W-1:0] tail_patch;
  logic [ FLIT_COUNT_W-1:0] tail_count;
  logic [ FLIT_COUNT_W-1:0] tail_length;

  assign tail_patch = wm_header_fire ? wm_header_patch : wm_patch_q;
  assign tail_count = wm_header_fire ? FLIT_COUNT_W'(1) : wm_flits_q + 1'b1;
  assign tail_length = wm_header_fire ? FLIT_COUNT_W'(result_flits(
      32'(wm_header.commit_rounds)
  )) : wm_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owe_record_q   <= '0;
      owe_transfer_q <= '0;
      complete_q     <= '0;
      owed_first_q   <= '0;
      owed_rounds_q  <= '0;
      owed_final_q   <= '0;
      owed_epoch_q   <= '0;
      for (int patch = 0; patch < P; patch++) begin
        age_q[patch] <= '0;
      end
    end else begin
      for (int patch = 0; patch < P; patch++) begin
        if (header_fire && header_live && (header_patch == PATCH_INDEX_W'(patch))) begin
          owe_record_q[patch]   <= 1'b1;
          owe_transfer_q[patch] <= 1'b1;
          complete_q[patch]     <= result_flit_i.last;
          owed_first_q[patch]   <= result_header.window_start;
          owed_rounds_q[patch]  <= result_header.commit_rounds;
          owed_final_q[patch]   <= result_header.final_job;
          owed_epoch_q[patch]   <= result_header.epoch;
        end else begin
          if (!owe_record_q[patch] && !owe_transfer_q[patch]) begin
            complete_q[patch] <= 1'b0;
          end
          if (result_fire && result_flit_i.last && packet_live_q &&
              (packet_patch_q == PATCH_INDEX_W'(patch))) begin
            complete_q[patch] <= 1'b1;
          end
          if (record_decision && (record_patch == PATCH_INDEX_W'(patch))) begin
            owe_record_q[patch] <= 1'b0;
          end
          if (wm_tail_fire && (tail_patch == PATCH_INDEX_W'(patch))) begin
            owe_transfer_q[patch] <= 1'b0;
          end
        end
        if (complete_q[patch] && (owe_record_q[patch] || owe_transfer_q[patch])) begin
          if (32'(age_q[patch]) <= RESPONSE_BOUND) begin
            age_q[patch] <= age_q[patch] + 1'b1;
          end
        end else begin
          age_q[patch] <= '0;
        end
      end
    end
  end

  // round order of the records of each patch, from the records alone
  round_t [P-1:0] next_round_q;
  logic   [P-1:0] next_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_round_q <= '0;
      next_known_q <= '0;
    end else begin
      for (int patch = 0; patch < P; patch++) begin
        if (flush_i[patch]) begin
          next_known_q[patch] <= 1'b0;
        end else if (record_decision && (record_patch == PATCH_INDEX_W'(patch))) begin
          next_round_q[patch] <= record.first_round + round_t'(record.rounds);
          next_known_q[patch] <= !record.final_job;
        end
      end
    end
  end

  logic record_in_order;
  logic no_owed_overlap;

  assign record_in_order = !next_known_q[record_patch] ||
      (record.first_round == next_round_q[record_patch]);
  assign no_owed_overlap = !owe_record_q[header_patch] && !owe_transfer_q[header_patch];

  // proof form, one expression each
  record_owed_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !record_decision || record_match);

  record_order_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !record_decision || record_in_order);

  transfer_owed_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wm_header_fire || wm_header_match);

  transfer_length_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wm_fire || (wm_flit_i.last == (tail_count == tail_length)));

  header_free_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(header_fire && header_live) || no_owed_overlap);

  for (genvar patch = 0; patch < P; patch++) begin : g_patch
    response_p :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(age_q[patch]) < RESPONSE_BOUND);
  end

`ifndef FORMAL
  // simulation form
  record_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_decision |-> record_match);

  record_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_decision |-> record_in_order);

  transfer_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wm_header_fire |-> wm_header_match);

  transfer_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wm_fire |-> wm_flit_i.last == (tail_count == tail_length));

  header_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_fire && header_live |-> no_owed_overlap);

  for (genvar patch = 0; patch < P; patch++) begin : g_response
    response_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        complete_q[patch] && (owe_record_q[patch] || owe_transfer_q[patch]) |->
        ##[1:RESPONSE_BOUND] !(owe_record_q[patch] || owe_transfer_q[patch]));
  end
`endif

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
