module fbp_osd_gather #(
    parameter int unsigned LANE_COUNT = fbp_pkg::LANES,
    parameter int unsigned CANDIDATES = fbp_pkg::OSD_CANDIDATES,
    parameter int unsigned ROWS = fbp_pkg::OSD_ROWS,
    localparam int unsigned Lanes = LANE_COUNT,
    localparam int unsigned RankW = fbp_pkg::OSD_RANK_W,
    localparam int unsigned Slots = fbp_pkg::OSD_WRITE_SLOTS,
    localparam int unsigned RowIndexW = $clog2(ROWS),
    localparam int unsigned RowCountW = $clog2(ROWS + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic abort_i,

    input  logic gather_valid_i,
    input  logic gather_last_i,
    input  logic gather_continued_i,
    output logic gather_ready_o,

    input logic [Lanes-1:0]           lane_valid_i,
    input logic [Lanes-1:0]           lane_first_i,
    input logic [Lanes-1:0]           lane_active_i,
    input logic [Lanes-1:0]           lane_history_i,
    input logic [Lanes-1:0]           lane_syndrome_i,
    input logic [Lanes-1:0]           lane_enable_i,
    input logic [Lanes-1:0][RankW-1:0] lane_rank_i,
    input logic [Lanes-1:0]           lane_keep_i,
    input logic [Lanes-1:0]           lane_decision_i,

    // write bus w carries a row whose index is w modulo Slots
    output logic [Slots-1:0]                    write_valid_o,
    output logic [Slots-1:0][RowIndexW-1:0]     write_index_o,
    output logic [Slots-1:0][CANDIDATES:0]      write_row_o,

    output logic [RowCountW-1:0] rows_o,
    output logic                 unreached_o,
    output logic                 done_o
);

  // a check has at most Span lanes, so the tail of a continued beat holds its open check
  localparam int unsigned Span = 12;
  localparam int unsigned Places = Lanes + Span;
  localparam int unsigned Group = 16;
  localparam int unsigned Groups = (Places + Group - 1) / Group;
  localparam int unsigned PlaceW = $clog2(Places);
  localparam int unsigned OrdinalW = $clog2(Places + 1);
  localparam int unsigned LocalW = $clog2(Group + 1);
  localparam int unsigned StepW = $clog2((Places + Slots - 1) / Slots + 1);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned IndexW = RowIndexW + 1;
  localparam logic [IndexW-1:0] RowLimit = IndexW'(ROWS);

  typedef struct packed {
    logic             link;
    logic             reach;
    logic [RankW-1:0] rank;
  } place_t;

  // beat register
  logic g0_valid_q;
  logic g0_last_q;
  logic g0_continued_q;
  logic [Lanes-1:0] g0_valid_lane_q;
  logic [Lanes-1:0] g0_first_q;
  logic [Lanes-1:0] g0_active_q;
  logic [Lanes-1:0] g0_history_q;
  logic [Lanes-1:0] g0_syndrome_q;
  logic [Lanes-1:0] g0_enable_q;
  logic [Lanes-1:0][RankW-1:0] g0_rank_q;
  logic [Lanes-1:0] g0_keep_q;
  logic [Lanes-1:0] g0_decision_q;
  logic g0_advance;
  logic g1_valid_q;
  logic g1_advance;
  logic g2_valid_q;
  logic g2_advance;
  logic g3_valid_q;
  logic g3_advance;

  assign gather_ready_o = !g0_valid_q || g0_advance;
  assign g0_advance = g0_valid_q && (!g1_valid_q || g1_advance);
  assign g1_advance = g1_valid_q && (!g2_valid_q || g2_advance);
  assign g2_advance = g2_valid_q && (!g3_valid_q || g3_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g0_valid_q <= 1'b0;
    end else if (abort_i || start_i) begin
      g0_valid_q <= 1'b0;
    end else if (gather_ready_o) begin
      g0_valid_q <= gather_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_ready_o && gather_valid_i) begin
      g0_last_q <= gather_last_i;
      g0_continued_q <= gather_continued_i;
      g0_valid_lane_q <= lane_valid_i;
      g0_first_q <= lane_first_i;
      g0_active_q <= lane_active_i;
      g0_history_q <= lane_history_i;
      g0_syndrome_q <= lane_syndrome_i;
      g0_enable_q <= lane_enable_i;
      g0_rank_q <= lane_rank_i;
      g0_keep_q <= lane_keep_i;
      g0_decision_q <= lane_decision_i;
    end
  end

  // places: the open check of the beat before in places 0 to Span - 1, then the beat's lanes
  logic [Span-1:0] tail_valid_q;
  logic [Span-1:0] tail_first_q;
  logic [Span-1:0] tail_reach_q;
  logic [Span-1:0] tail_history_q;
  logic [Span-1:0] tail_syndrome_q;
  logic [Span-1:0] tail_enable_q;
  logic [Span-1:0][RankW-1:0] tail_rank_q;

  logic [Places-1:0] valid;
  logic [Places-1:0] first;
  logic [Places-1:0] reach;
  logic [Places-1:0] history;
  logic [Places-1:0] syndrome;
  logic [Places-1:0] enable;
  logic [Places-1:0][RankW-1:0] rank;
  logic [Places-1:0] link;
  logic [Places-1:0][Span-1:0] member;
  logic [Places-1:0] reached;
  logic [Places-1:0] parity;
  logic [Places-1:0] to_end;
  logic [Places-1:0] row_flag;
  logic [Places-1:0] folded;
  logic [Places-1:0] too_long;
  logic beat_unreached;

  always_comb begin
    for (int unsigned p = 0; p < Places; p++) begin
      if (p < Span) begin
        valid[p] = tail_valid_q[p];
        first[p] = tail_first_q[p];
        reach[p] = tail_reach_q[p];
        history[p] = tail_history_q[p];
        syndrome[p] = tail_syndrome_q[p];
        enable[p] = tail_enable_q[p];
        rank[p] = tail_rank_q[p];
      end else begin
        valid[p] = g0_valid_lane_q[p-Span];
        first[p] = g0_first_q[p-Span];
        reach[p] = g0_valid_lane_q[p-Span] && g0_active_q[p-Span] && g0_keep_q[p-Span];
        history[p] = g0_valid_lane_q[p-Span] && g0_history_q[p-Span] && g0_decision_q[p-Span];
        syndrome[p] = g0_syndrome_q[p-Span];
        enable[p] = g0_enable_q[p-Span];
        rank[p] = g0_rank_q[p-Span];
      end
      link[p] = valid[p] && !first[p];
    end

    // lanes of the check that starts at each place
    for (int unsigned p = 0; p < Places; p++) begin
      member[p][0] = 1'b1;
      for (int unsigned i = 1; i < Span; i++) begin
        member[p][i] = member[p][i-1] && (p + i < Places) && link[(p+i<Places)?p+i:p];
      end
      reached[p] = 1'b0;
      parity[p] = 1'b0;
      for (int unsigned i = 0; i < Span; i++) begin
        if (p + i < Places) begin
          reached[p] = reached[p] || (member[p][i] && reach[p+i]);
          parity[p] = parity[p] ^ (member[p][i] && history[p+i]);
        end
      end
      to_end[p] = (p + Span >= Places) && member[p][(p+Span>=Places)?Places-1-p:0];
      too_long[p] = valid[p] && first[p] && (p + Span < Places) && member[p][Span-1] &&
          link[(p+Span<Places)?p+Span:p];
    end

    beat_unreached = 1'b0;
    for (int unsigned p = 0; p < Places; p++) begin
      folded[p] = syndrome[p] ^ parity[p];
      row_flag[p] = valid[p] && first[p] && enable[p] && reached[p] &&
          !(g0_continued_q && to_end[p]);
      if (valid[p] && first[p] && enable[p] && folded[p] && !reached[p] &&
          !(g0_continued_q && to_end[p])) begin
        beat_unreached = 1'b1;
      end
    end
  end

  // the open check of a continued beat, the lanes from its first lane to lane Lanes - 1
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      tail_valid_q <= '0;
    end else if (g0_advance) begin
      for (int unsigned i = 0; i < Span; i++) begin
        logic open;
        open = g0_continued_q && valid[Lanes+i];
        for (int unsigned j = i + 1; j < Span; j++) begin
          open = open && link[Lanes+j];
        end
        tail_valid_q[i] <= open;
        tail_first_q[i] <= open && first[Lanes+i];
        tail_reach_q[i] <= open && reach[Lanes+i];
        tail_history_q[i] <= open && history[Lanes+i];
        tail_syndrome_q[i] <= open && syndrome[Lanes+i];
        tail_enable_q[i] <= open && enable[Lanes+i];
        tail_rank_q[i] <= rank[Lanes+i];
      end
    end
  end

  // g1: the row flag and folded syndrome at each first lane
  logic g1_last_q;
  logic [Places-1:0] g1_flag_q;
  logic [Places-1:0] g1_folded_q;
  place_t [Places-1:0] g1_place_q;
  logic unreached_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      unreached_q <= 1'b0;
    end else if (abort_i || start_i) begin
      g1_valid_q <= 1'b0;
      unreached_q <= 1'b0;
    end else begin
      if (g0_advance) begin
        g1_valid_q <= 1'b1;
        unreached_q <= unreached_q || beat_unreached;
      end else if (g1_advance) begin
        g1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (g0_advance) begin
      g1_last_q <= g0_last_q;
      g1_flag_q <= row_flag;
      g1_folded_q <= folded;
      for (int unsigned p = 0; p < Places; p++) begin
        g1_place_q[p].link <= link[p];
        g1_place_q[p].reach <= reach[p];
        g1_place_q[p].rank <= rank[p];
      end
    end
  end

  // g2: flags ahead of each place in_check its group, and each group's flags
  logic g2_last_q;
  logic [Places-1:0] g2_flag_q;
  logic [Places-1:0] g2_folded_q;
  place_t [Places-1:0] g2_place_q;
  logic [Places-1:0][LocalW-1:0] g2_local_q;
  logic [Groups-1:0][LocalW-1:0] g2_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q <= 1'b0;
    end else if (abort_i || start_i) begin
      g2_valid_q <= 1'b0;
    end else if (g1_advance) begin
      g2_valid_q <= 1'b1;
    end else if (g2_advance) begin
      g2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (g1_advance) begin
      g2_last_q <= g1_last_q;
      g2_flag_q <= g1_flag_q;
      g2_folded_q <= g1_folded_q;
      g2_place_q <= g1_place_q;
      for (int unsigned g = 0; g < Groups; g++) begin
        logic [Group-1:0] members;
        members = '0;
        for (int unsigned i = 0; i < Group; i++) begin
          if (g * Group + i < Places) begin
            members[i] = g1_flag_q[g*Group+i];
          end
        end
        g2_group_q[g] <= LocalW'($countones(members));
        for (int unsigned i = 0; i < Group; i++) begin
          if (g * Group + i < Places) begin
            logic [Group-1:0] ahead;
            ahead = members & ((Group'(1) << i) - 1'b1);
            g2_local_q[g*Group+i] <= LocalW'($countones(ahead));
          end
        end
      end
    end
  end

  // g3: ordinal of each flagged place among the beat's rows, and the beat's row count
  logic [OrdinalW-1:0] beat_rows;
  logic [Groups-1:0][OrdinalW-1:0] group_base;
  logic [IndexW-1:0] scheduled_q;
  logic [IndexW-1:0] room;
  logic [OrdinalW-1:0] limit;
  logic [RowCountW-1:0] rows_q;

  always_comb begin
    beat_rows = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_base[g] = beat_rows;
      beat_rows = beat_rows + OrdinalW'(g2_group_q[g]);
    end
    room = RowLimit - scheduled_q;
    limit = (32'(beat_rows) < 32'(room)) ? beat_rows : OrdinalW'(room);
  end

  logic g3_last_q;
  logic [Places-1:0] g3_flag_q;
  logic [Places-1:0] g3_folded_q;
  place_t [Places-1:0] g3_place_q;
  logic [Places-1:0][OrdinalW-1:0] g3_ordinal_q;
  logic [OrdinalW-1:0] g3_limit_q;
  logic [StepW-1:0] g3_steps_q;
  logic [IndexW-1:0] g3_base_q;
  logic [StepW-1:0] step_q;

  assign g3_advance = g3_valid_q && (step_q + 1'b1 >= g3_steps_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g3_valid_q <= 1'b0;
      step_q <= '0;
      scheduled_q <= '0;
      rows_q <= '0;
    end else if (abort_i || start_i) begin
      g3_valid_q <= 1'b0;
      step_q <= '0;
      scheduled_q <= '0;
      rows_q <= '0;
    end else begin
      if (g2_advance) begin
        g3_valid_q <= 1'b1;
        scheduled_q <= scheduled_q + IndexW'(limit);
        if (32'(rows_q) + 32'(beat_rows) > ROWS) begin
          rows_q <= RowCountW'(ROWS + 1);
        end else begin
          rows_q <= rows_q + RowCountW'(beat_rows);
        end
      end else if (g3_advance) begin
        g3_valid_q <= 1'b0;
      end
      if (g3_advance) begin
        step_q <= '0;
      end else if (g3_valid_q) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (g2_advance) begin
      g3_last_q <= g2_last_q;
      g3_flag_q <= g2_flag_q;
      g3_folded_q <= g2_folded_q;
      g3_place_q <= g2_place_q;
      g3_limit_q <= limit;
      g3_base_q <= scheduled_q;
      g3_steps_q <= (limit == '0) ? StepW'(1) : StepW'((32'(limit) + Slots - 1) >> SlotW);
      for (int unsigned p = 0; p < Places; p++) begin
        g3_ordinal_q[p] <= group_base[p/Group] + OrdinalW'(g2_local_q[p]);
      end
    end
  end

  // b1: the first place of each slot's row, Slots rows a step
  logic [Slots-1:0] b1_valid_q;
  logic [Slots-1:0][PlaceW-1:0] b1_place_q;
  logic [Slots-1:0] b1_folded_q;
  logic [Slots-1:0][IndexW-1:0] b1_index_q;
  logic b1_done_q;
  place_t [Places-1:0] copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= '0;
      b1_done_q <= 1'b0;
    end else if (abort_i || start_i) begin
      b1_valid_q <= '0;
      b1_done_q <= 1'b0;
    end else begin
      b1_done_q <= g3_advance && g3_last_q;
      for (int unsigned s = 0; s < Slots; s++) begin
        b1_valid_q[s] <= g3_valid_q &&
            (32'(step_q) * Slots + s < 32'(g3_limit_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (g3_valid_q) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        logic [PlaceW-1:0] place;
        logic folded_bit;
        logic [OrdinalW-1:0] ordinal;
        ordinal = OrdinalW'(32'(step_q) * Slots + s);
        place = '0;
        folded_bit = 1'b0;
        for (int unsigned p = 0; p < Places; p++) begin
          if (g3_flag_q[p] && (g3_ordinal_q[p] == ordinal)) begin
            place = place | PlaceW'(p);
            folded_bit = folded_bit | g3_folded_q[p];
          end
        end
        b1_place_q[s] <= place;
        b1_folded_q[s] <= folded_bit;
        b1_index_q[s] <= g3_base_q + IndexW'(ordinal);
      end
      if (step_q == '0) begin
        copy_q <= g3_place_q;
      end
    end
  end

  // b2: the lanes of each row's check, shifted down to its first place
  logic [Slots-1:0] b2_valid_q;
  logic [Slots-1:0] b2_folded_q;
  logic [Slots-1:0][IndexW-1:0] b2_index_q;
  place_t [Slots-1:0][Span-1:0] b2_window_q;
  logic b2_done_q;
  logic [Places-1:0] copy_link;
  logic [Places-1:0] copy_reach;
  logic [RankW-1:0][Places-1:0] copy_rank;

  always_comb begin
    for (int unsigned p = 0; p < Places; p++) begin
      copy_link[p] = copy_q[p].link;
      copy_reach[p] = copy_q[p].reach;
      for (int unsigned k = 0; k < RankW; k++) begin
        copy_rank[k][p] = copy_q[p].rank[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= '0;
      b2_done_q <= 1'b0;
    end else if (abort_i || start_i) begin
      b2_valid_q <= '0;
      b2_done_q <= 1'b0;
    end else begin
      b2_valid_q <= b1_valid_q;
      b2_done_q <= b1_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      logic [Places-1:0] link_shift;
      logic [Places-1:0] reach_shift;
      logic [RankW-1:0][Places-1:0] rank_shift;
      link_shift = copy_link >> b1_place_q[s];
      reach_shift = copy_reach >> b1_place_q[s];
      for (int unsigned k = 0; k < RankW; k++) begin
        rank_shift[k] = copy_rank[k] >> b1_place_q[s];
      end
      for (int unsigned i = 0; i < Span; i++) begin
        b2_window_q[s][i].link <= link_shift[i];
        b2_window_q[s][i].reach <= reach_shift[i];
        for (int unsigned k = 0; k < RankW; k++) begin
          b2_window_q[s][i].rank[k] <= rank_shift[k][i];
        end
      end
      b2_folded_q[s] <= b1_folded_q[s];
      b2_index_q[s] <= b1_index_q[s];
    end
  end

  // b3: each row's candidate bits, placed on the bus of its index
  logic [Slots-1:0][CANDIDATES:0] built;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      logic run;
      built[s] = '0;
      built[s][CANDIDATES] = b2_folded_q[s];
      run = 1'b1;
      for (int unsigned i = 0; i < Span; i++) begin
        if (i > 0) begin
          run = run && b2_window_q[s][i].link;
        end
        for (int unsigned k = 0; k < CANDIDATES; k++) begin
          if (run && b2_window_q[s][i].reach && (32'(b2_window_q[s][i].rank) == k)) begin
            built[s][k] = !built[s][k];
          end
        end
      end
    end
  end

  logic b3_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_o <= '0;
      b3_done_q <= 1'b0;
      done_o <= 1'b0;
    end else if (abort_i || start_i) begin
      write_valid_o <= '0;
      b3_done_q <= 1'b0;
      done_o <= 1'b0;
    end else begin
      b3_done_q <= b2_done_q;
      done_o <= b3_done_q;
      for (int unsigned w = 0; w < Slots; w++) begin
        logic hit;
        hit = 1'b0;
        for (int unsigned s = 0; s < Slots; s++) begin
          if (b2_valid_q[s] && (32'(b2_index_q[s][SlotW-1:0]) == w)) begin
            hit = 1'b1;
          end
        end
        write_valid_o[w] <= hit;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < Slots; w++) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (32'(b2_index_q[s][SlotW-1:0]) == w) begin
          write_index_o[w] <= b2_index_q[s][RowIndexW-1:0];
          write_row_o[w] <= built[s];
        end
      end
    end
  end

  assign rows_o = rows_q;
  assign unreached_o = unreached_q;

`ifndef SYNTHESIS
  check_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) g0_valid_q |-> too_long == '0);

  row_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b2_valid_q != '0 |-> scheduled_q <= RowLimit);

  // the open check of a continued beat is joined by the next beat, never by a first lane 0
  joined_lane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      g0_valid_q && tail_valid_q[Span-1] |-> !g0_first_q[0]);

  last_closed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      g0_valid_q && g0_last_q |-> !g0_continued_q);

  // a kept lane's rank addresses a column of the array
  logic ranks_in_range;

  always_comb begin
    ranks_in_range = 1'b1;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (g0_valid_lane_q[l] && g0_active_q[l] && g0_keep_q[l] &&
          (32'(g0_rank_q[l]) >= CANDIDATES)) begin
        ranks_in_range = 1'b0;
      end
    end
  end

  kept_rank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) g0_valid_q |-> ranks_in_range);

  // write slot w carries only rows with index w modulo Slots, and none at R or beyond
  logic writes_banked;

  always_comb begin
    writes_banked = 1'b1;
    for (int unsigned w = 0; w < Slots; w++) begin
      if (write_valid_o[w] && ((32'(write_index_o[w]) % Slots != w) ||
                               (32'(write_index_o[w]) >= ROWS))) begin
        writes_banked = 1'b0;
      end
    end
  end

  write_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_banked);

  rows_saturate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rows_q) <= ROWS + 1);

  ready_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gather_valid_i && !gather_ready_o && !abort_i && !start_i |=> gather_valid_i);
`endif

endmodule
