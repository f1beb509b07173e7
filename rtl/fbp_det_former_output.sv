module fbp_det_former_output #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type det_round_t = fbp_pkg::fbp_det_round_t,
    localparam int unsigned PATCHES = CFG.patches
) (
    input  logic                               clk_i,
    // rst_ni also gates the assertions, which verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               start_i,
    output logic                               slot_free_o,
    input  logic                               push_i,
    input  logic                               push_dropped_i,
    input  det_round_t                         push_round_i,
    input  logic                               push_selected_i,
    input  logic       [          PATCHES-1:0] flush_i,
    output logic                               det_valid_o,
    input  logic                               det_ready_i,
    output det_round_t                         det_round_o,
    output logic       [fbp_pkg::PROFILES-1:0] profile_busy_o
);

  localparam int unsigned PATCH_IDX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned PATCH_INDEXES = 2 ** PATCH_IDX_W;
  localparam int unsigned OUT_SLOTS = 2;
  localparam int unsigned CREDIT_W = $clog2(OUT_SLOTS + 1);

  // patch numbers are below CFG.patches, so the high bits never count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PATCH_IDX_W-1:0] patch_index(fbp_pkg::patch_t patch);
    return PATCH_IDX_W'(patch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // flush flags cover every index value, so that no read passes their end
  logic [PATCH_INDEXES-1:0] patch_flush;

  assign patch_flush = PATCH_INDEXES'(flush_i);

  logic                      head_valid_q;
  logic                      head_selected_q;
  det_round_t                head_q;
  logic                      spare_valid_q;
  logic                      spare_selected_q;
  det_round_t                spare_q;
  logic                      pop;
  logic                      head_drop;
  logic                      spare_drop;
  logic                      head_keep;
  logic                      spare_keep;
  logic       [CREDIT_W-1:0] credits_q;
  logic       [CREDIT_W-1:0] credits_released;
  logic       [CREDIT_W-1:0] credits_next;

  // two output slots, a round starts only when a slot is reserved for it
  assign pop = head_valid_q && det_ready_i;
  assign head_drop = head_valid_q && !pop && patch_flush[patch_index(head_q.patch)];
  assign spare_drop = spare_valid_q && patch_flush[patch_index(spare_q.patch)];
  assign head_keep = head_valid_q && !pop && !head_drop;
  assign spare_keep = spare_valid_q && !spare_drop;
  assign credits_released = CREDIT_W'(pop) + CREDIT_W'(head_drop) + CREDIT_W'(spare_drop) +
      CREDIT_W'(push_dropped_i);
  assign credits_next = credits_q + CREDIT_W'(start_i) - credits_released;
  assign slot_free_o = credits_next < CREDIT_W'(OUT_SLOTS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      credits_q     <= '0;
    end else begin
      credits_q <= credits_next;
      if (head_keep) begin
        spare_valid_q <= spare_keep || push_i;
      end else if (spare_keep) begin
        head_valid_q  <= 1'b1;
        spare_valid_q <= push_i;
      end else begin
        head_valid_q  <= push_i;
        spare_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!head_keep) begin
      if (spare_keep) begin
        head_q          <= spare_q;
        head_selected_q <= spare_selected_q;
      end else begin
        head_q          <= push_round_i;
        head_selected_q <= push_selected_i;
      end
    end
    if ((head_keep && !spare_keep) || (!head_keep && spare_keep)) begin
      spare_q          <= push_round_i;
      spare_selected_q <= push_selected_i;
    end
  end

  assign det_valid_o = head_valid_q;
  assign det_round_o = head_q;

  always_comb begin
    profile_busy_o = '0;
    if (head_valid_q && head_selected_q) begin
      profile_busy_o[head_q.profile] = 1'b1;
    end
    if (spare_valid_q && spare_selected_q) begin
      profile_busy_o[spare_q.profile] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  det_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_valid_o && !det_ready_i && !patch_flush[patch_index(
      det_round_o.patch
  )] |=> det_valid_o && $stable(
      det_round_o
  ));

  credits_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits_q) <= OUT_SLOTS);

  credits_cover_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credits_q) >= 32'(head_valid_q) + 32'(spare_valid_q));

  slot_free_at_push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !(head_keep && spare_keep));

  spare_behind_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> head_valid_q);

  // rounds of a patch leave in order
  fbp_pkg::round_t last_out_q[PATCHES];
  logic out_seen_q[PATCHES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        out_seen_q[p] <= 1'b0;
        last_out_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < PATCHES; p++) begin
        if (flush_i[p]) begin
          out_seen_q[p] <= 1'b0;
        end else if (pop && patch_index(det_round_o.patch) == PATCH_IDX_W'(p)) begin
          out_seen_q[p] <= 1'b1;
          last_out_q[p] <= det_round_o.round;
        end
      end
    end
  end

  round_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && !det_round_o.start && out_seen_q[patch_index(
      det_round_o.patch
  )] |-> det_round_o.round == last_out_q[patch_index(
      det_round_o.patch
  )] + fbp_pkg::round_t'(1));
`endif

endmodule
