module fbp_osd_rank #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter int unsigned BANK_COUNT = fbp_pkg::BANKS,
    parameter int unsigned CANDIDATES = fbp_pkg::OSD_CANDIDATES,
    localparam int unsigned Banks = BANK_COUNT,
    localparam int unsigned PostW = CFG.msg_width + 2,
    localparam int unsigned RankW = fbp_pkg::OSD_RANK_W,
    localparam int unsigned Entries = fbp_pkg::bank_entries(fbp_pkg::MAX_WINDOW, BANK_COUNT),
    localparam int unsigned EntryW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                            count_start_i,
    input logic                                            decide_start_i,
    input logic                                            abort_i,
    input fbp_pkg::window_t                                window_rounds_i,
    input logic             [fbp_pkg::MAX_WINDOW-1:0][15:0] slot_mechs_i,
    input logic             [        CANDIDATES-1:0]       solution_i,

    output logic                         row_read_o,
    output logic [   EntryW-1:0]         row_entry_o,
    input  logic                         row_valid_i,
    input  logic [    Banks-1:0][PostW-1:0] row_value_i,
    input  logic [    Banks-1:0]         row_keep_i,

    output logic                         rank_write_o,
    output logic [   EntryW-1:0]         rank_entry_o,
    output logic [    Banks-1:0][RankW-1:0] rank_o,
    output logic [    Banks-1:0]         rank_keep_o,

    output logic                 decision_write_o,
    output logic [EntryW-1:0]    decision_entry_o,
    output logic [ Banks-1:0]    decision_o,

    output logic       rank_done_o,
    output logic       decide_done_o,
    output logic [7:0] kept_o
);

  localparam int unsigned Stride = fbp_pkg::SLOT_STRIDE;
  localparam int unsigned Bins = 1 << PostW;
  localparam int unsigned CountSplit = fbp_pkg::OSD_COUNT_SPLIT;
  localparam int unsigned RankSplit = fbp_pkg::OSD_RANK_SPLIT;
  localparam int unsigned CountLanes = Banks / CountSplit;
  localparam int unsigned RankLanes = Banks / RankSplit;
  localparam int unsigned SubW = $clog2(RankSplit);
  localparam int unsigned LaneCountW = $clog2(CountLanes + 1);
  localparam int unsigned BeforeW = $clog2(RankLanes);
  localparam int unsigned TallyW = $clog2(CANDIDATES + 1);
  localparam int unsigned SumW = TallyW + 1;
  localparam int unsigned MechW = 9;
  localparam int unsigned BoundW = 10;
  localparam int unsigned SlotW = $clog2(fbp_pkg::MAX_WINDOW);
  localparam int unsigned WindowSpan = 1 << fbp_pkg::WINDOW_W;
  localparam int unsigned RankSpan = 1 << RankW;
  localparam logic [TallyW-1:0] Kept = TallyW'(CANDIDATES);

  // Constant tables of the bank rows, read by entry and by W, never divided at run time. They
  // cover every code of the entry, because the receive count passes the last row.
  localparam int unsigned EntryCodes = 1 << EntryW;
  typedef logic [EntryCodes-1:0][SlotW:0] slot_table_t;
  typedef logic [EntryCodes-1:0][MechW-1:0] mech_table_t;
  typedef logic [WindowSpan-1:0][EntryW:0] entry_table_t;

  function automatic slot_table_t first_slots();
    slot_table_t table_out;
    for (int unsigned e = 0; e < EntryCodes; e++) begin
      table_out[e] = (SlotW + 1)'((e * Banks) / Stride);
    end
    return table_out;
  endfunction

  function automatic mech_table_t first_mechs();
    mech_table_t table_out;
    for (int unsigned e = 0; e < EntryCodes; e++) begin
      table_out[e] = MechW'((e * Banks) % Stride);
    end
    return table_out;
  endfunction

  function automatic entry_table_t window_entries();
    entry_table_t table_out;
    for (int unsigned w = 0; w < WindowSpan; w++) begin
      table_out[w] = (EntryW + 1)'(fbp_pkg::bank_entries(
          (w < fbp_pkg::MAX_WINDOW) ? w : fbp_pkg::MAX_WINDOW, Banks));
    end
    return table_out;
  endfunction

  localparam slot_table_t FirstSlot = first_slots();
  localparam mech_table_t FirstMech = first_mechs();
  localparam entry_table_t WindowEntries = window_entries();

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_COUNT,
    PASS_RANK,
    PASS_DECIDE
  } pass_e;

  pass_e pass_q;
  logic [EntryW:0] limit_q;
  logic [EntryW:0] read_entry_q;
  logic [1:0] read_gap_q;
  logic [EntryW:0] receive_entry_q;
  logic issue;
  logic count_finish;
  logic rank_finish;
  logic decide_finish;

  // read issue, one row every CountSplit, RankSplit or one cycles
  assign issue = (pass_q != PASS_IDLE) && (read_entry_q < limit_q) && (read_gap_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= PASS_IDLE;
      limit_q <= '0;
      read_entry_q <= '0;
      read_gap_q <= '0;
      row_read_o <= 1'b0;
      row_entry_o <= '0;
    end else begin
      row_read_o <= issue && !abort_i;
      row_entry_o <= read_entry_q[EntryW-1:0];
      if (issue) begin
        read_entry_q <= read_entry_q + 1'b1;
        unique case (pass_q)
          PASS_COUNT: read_gap_q <= 2'(CountSplit - 1);
          PASS_RANK: read_gap_q <= 2'(RankSplit - 1);
          default: read_gap_q <= '0;
        endcase
      end else if (read_gap_q != '0) begin
        read_gap_q <= read_gap_q - 1'b1;
      end
      if (abort_i) begin
        pass_q <= PASS_IDLE;
      end else if (count_start_i) begin
        pass_q <= PASS_COUNT;
        limit_q <= WindowEntries[window_rounds_i];
        read_entry_q <= '0;
        read_gap_q <= '0;
      end else if (count_finish) begin
        pass_q <= PASS_RANK;
        read_entry_q <= '0;
        read_gap_q <= '0;
      end else if (decide_start_i) begin
        pass_q <= PASS_DECIDE;
        limit_q <= WindowEntries[window_rounds_i];
        read_entry_q <= '0;
        read_gap_q <= '0;
      end else if (rank_finish || decide_finish) begin
        pass_q <= PASS_IDLE;
      end
    end
  end

  // candidate bounds of the next row to arrive
  logic [SlotW:0] bound_slot;
  logic [MechW-1:0] bound_mech;
  logic [BoundW-1:0] low_mechs;
  logic [BoundW-1:0] high_mechs;
  logic [BoundW-1:0] low_end;
  logic [BoundW-1:0] high_start;
  logic [BoundW-1:0] high_end;
  logic [BoundW-1:0] low_end_q;
  logic [BoundW-1:0] high_start_q;
  logic [BoundW-1:0] high_end_q;

  always_comb begin
    bound_slot = FirstSlot[receive_entry_q[EntryW-1:0]];
    bound_mech = FirstMech[receive_entry_q[EntryW-1:0]];
    low_mechs = '0;
    high_mechs = '0;
    if ({1'b0, bound_slot} < (SlotW + 2)'(window_rounds_i)) begin
      low_mechs = BoundW'(slot_mechs_i[bound_slot[SlotW-1:0]][MechW-1:0]);
    end
    if ({1'b0, bound_slot} + 1'b1 < (SlotW + 2)'(window_rounds_i)) begin
      high_mechs = BoundW'(slot_mechs_i[bound_slot[SlotW-1:0]+1'b1][MechW-1:0]);
    end
    low_end = (low_mechs > BoundW'(bound_mech)) ? low_mechs - BoundW'(bound_mech) : '0;
    high_start = BoundW'(Stride) - BoundW'(bound_mech);
    high_end = high_start + high_mechs;
  end

  always_ff @(posedge clk_i) begin
    low_end_q <= low_end;
    high_start_q <= high_start;
    high_end_q <= high_end;
  end

  // row capture
  logic [Banks-1:0][PostW-1:0] value_q;
  logic [Banks-1:0] candidate_q;
  logic [Banks-1:0] keep_q;
  logic [EntryW-1:0] capture_entry_q;
  logic capture_q;
  logic sub_busy_q;
  logic [SubW-1:0] sub_q;
  logic [EntryW-1:0] sub_entry_q;
  logic accept;

  // Rows of reads that a revoke left in flight still arrive, and a start may follow the revoke at
  // once, so they are counted out and dropped rather than taken as the new pass's first rows.
  localparam int unsigned FlightW = 4;
  logic [FlightW-1:0] flight_q;
  logic [FlightW-1:0] flight_next;
  logic [FlightW-1:0] stale_q;

  assign flight_next = flight_q + FlightW'(row_read_o) - FlightW'(row_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      stale_q <= '0;
    end else begin
      flight_q <= flight_next;
      if (abort_i) begin
        stale_q <= flight_next;
      end else if (row_valid_i && (stale_q != '0)) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  assign accept = row_valid_i && (pass_q != PASS_IDLE) && !abort_i && (stale_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      receive_entry_q <= '0;
      capture_q <= 1'b0;
      sub_busy_q <= 1'b0;
      sub_q <= '0;
    end else begin
      capture_q <= accept;
      if (count_start_i || count_finish || decide_start_i) begin
        receive_entry_q <= '0;
      end else if (accept) begin
        receive_entry_q <= receive_entry_q + 1'b1;
      end
      if (abort_i) begin
        sub_busy_q <= 1'b0;
      end else if (accept && (pass_q != PASS_DECIDE)) begin
        sub_busy_q <= 1'b1;
        sub_q <= '0;
      end else if (sub_busy_q) begin
        sub_q <= sub_q + 1'b1;
        if ((pass_q == PASS_COUNT) ? (sub_q == SubW'(CountSplit - 1)) :
                                     (sub_q == SubW'(RankSplit - 1))) begin
          sub_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      value_q <= row_value_i;
      keep_q <= row_keep_i;
      capture_entry_q <= receive_entry_q[EntryW-1:0];
      sub_entry_q <= receive_entry_q[EntryW-1:0];
      for (int unsigned b = 0; b < Banks; b++) begin
        candidate_q[b] <= (BoundW'(b) < low_end_q) ||
            ((BoundW'(b) >= high_start_q) && (BoundW'(b) < high_end_q));
      end
    end
  end

  // stage 1: the lanes of one sub-row, keys in offset binary so that signed order is unsigned order
  logic s1_valid_q;
  logic s1_last_q;
  logic s1_rank_q;
  logic [SubW-1:0] s1_sub_q;
  logic [EntryW-1:0] s1_entry_q;
  logic [CountLanes-1:0][PostW-1:0] s1_key_q;
  logic [CountLanes-1:0] s1_candidate_q;
  logic sub_last;

  assign sub_last = (pass_q == PASS_COUNT) ? (sub_q == SubW'(CountSplit - 1)) :
                                             (sub_q == SubW'(RankSplit - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= sub_busy_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub_busy_q) begin
      s1_last_q <= sub_last && (32'(sub_entry_q) + 1 == 32'(limit_q));
      s1_rank_q <= pass_q == PASS_RANK;
      s1_sub_q <= sub_q;
      s1_entry_q <= sub_entry_q;
      for (int unsigned i = 0; i < CountLanes; i++) begin
        if (pass_q == PASS_COUNT) begin
          s1_key_q[i] <= value_q[(32'(sub_q)%CountSplit)*CountLanes+i] ^
              {1'b1, {(PostW - 1) {1'b0}}};
          s1_candidate_q[i] <= candidate_q[(32'(sub_q)%CountSplit)*CountLanes+i];
        end else if (i < RankLanes) begin
          s1_key_q[i] <= value_q[32'(sub_q)*RankLanes+i] ^ {1'b1, {(PostW - 1) {1'b0}}};
          s1_candidate_q[i] <= candidate_q[32'(sub_q)*RankLanes+i];
        end else begin
          s1_key_q[i] <= '0;
          s1_candidate_q[i] <= 1'b0;
        end
      end
    end
  end

  // stage 2: candidates below every value, and the equal candidates ahead of each rank lane
  logic s2_valid_q;
  logic s2_last_q;
  logic s2_rank_q;
  logic [SubW-1:0] s2_sub_q;
  logic [EntryW-1:0] s2_entry_q;
  logic [Bins:1][LaneCountW-1:0] below_q;
  logic [RankLanes-1:0][PostW-1:0] s2_key_q;
  logic [RankLanes-1:0] s2_candidate_q;
  logic [RankLanes-1:0][BeforeW-1:0] before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_last_q <= s1_last_q;
      s2_rank_q <= s1_rank_q;
      s2_sub_q <= s1_sub_q;
      s2_entry_q <= s1_entry_q;
      for (int unsigned v = 1; v <= Bins; v++) begin
        logic [CountLanes-1:0] lower;
        for (int unsigned i = 0; i < CountLanes; i++) begin
          lower[i] = s1_candidate_q[i] && (32'(s1_key_q[i]) < v);
        end
        below_q[v] <= LaneCountW'($countones(lower));
      end
      for (int unsigned i = 0; i < RankLanes; i++) begin
        logic [RankLanes-1:0] ahead;
        ahead = '0;
        for (int unsigned j = 0; j < i; j++) begin
          ahead[j] = s1_candidate_q[j] && (s1_key_q[j] == s1_key_q[i]);
        end
        before_q[i] <= BeforeW'($countones(ahead));
        s2_key_q[i] <= s1_key_q[i];
        s2_candidate_q[i] <= s1_candidate_q[i];
      end
    end
  end

  // stage 3: the tally of every value, the lower values after the count pass and the next
  // rank of each value during the rank pass, saturating at M
  logic [Bins-1:0][TallyW-1:0] tally_q;
  logic [TallyW-1:0] kept_q;
  logic s3_valid_q;
  logic s3_last_q;
  logic [SubW-1:0] s3_sub_q;
  logic [EntryW-1:0] s3_entry_q;
  logic [RankLanes-1:0][TallyW-1:0] base_q;
  logic [RankLanes-1:0][BeforeW-1:0] s3_before_q;
  logic [RankLanes-1:0] s3_candidate_q;

  function automatic logic [TallyW-1:0] saturate(logic [TallyW-1:0] tally,
                                                 logic [LaneCountW-1:0] add);
    logic [TallyW+LaneCountW-1:0] sum;
    sum = (TallyW + LaneCountW)'(tally) + (TallyW + LaneCountW)'(add);
    return (sum > (TallyW + LaneCountW)'(CANDIDATES)) ? Kept : sum[TallyW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && s2_rank_q && !abort_i;
    end
  end

  logic [Bins:0][LaneCountW-1:0] below;
  logic [Bins-1:0][LaneCountW-1:0] add;

  always_comb begin
    below[0] = '0;
    for (int unsigned v = 1; v <= Bins; v++) begin
      below[v] = below_q[v];
    end
    for (int unsigned v = 0; v < Bins; v++) begin
      add[v] = s2_rank_q ? below[v+1] - below[v] : below[v];
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_start_i) begin
      tally_q <= '0;
      kept_q <= '0;
    end else if (s2_valid_q) begin
      for (int unsigned v = 0; v < Bins; v++) begin
        tally_q[v] <= saturate(tally_q[v], add[v]);
      end
      if (!s2_rank_q) begin
        kept_q <= saturate(kept_q, below[Bins]);
      end
    end
    if (s2_valid_q && s2_rank_q) begin
      s3_last_q <= s2_last_q;
      s3_sub_q <= s2_sub_q;
      s3_entry_q <= s2_entry_q;
      for (int unsigned i = 0; i < RankLanes; i++) begin
        base_q[i] <= tally_q[s2_key_q[i]];
        s3_before_q[i] <= before_q[i];
        s3_candidate_q[i] <= s2_candidate_q[i];
      end
    end
  end

  assign count_finish = s2_valid_q && !s2_rank_q && s2_last_q && (pass_q == PASS_COUNT);
  assign kept_o = 8'(kept_q);

  // stage 4: rank and kept flag of each lane, the row written after its last sub-row
  logic [Banks-1:0][RankW-1:0] rank_row_q;
  logic [Banks-1:0] keep_row_q;
  logic rank_write_q;
  logic rank_last_q;
  logic [EntryW-1:0] rank_entry_q;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      for (int unsigned i = 0; i < RankLanes; i++) begin
        logic [SumW-1:0] sum;
        logic kept;
        sum = SumW'(base_q[i]) + SumW'(s3_before_q[i]);
        kept = s3_candidate_q[i] && (sum < SumW'(CANDIDATES));
        rank_row_q[32'(s3_sub_q)*RankLanes+i] <= kept ? RankW'(sum) : '0;
        keep_row_q[32'(s3_sub_q)*RankLanes+i] <= kept;
      end
    end
    if (s3_valid_q) begin
      rank_entry_q <= s3_entry_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_write_q <= 1'b0;
      rank_last_q <= 1'b0;
      rank_done_o <= 1'b0;
    end else begin
      rank_write_q <= s3_valid_q && (s3_sub_q == SubW'(RankSplit - 1)) && !abort_i;
      rank_last_q <= s3_valid_q && s3_last_q && !abort_i;
      rank_done_o <= rank_last_q && !abort_i;
    end
  end

  assign rank_finish = rank_last_q;
  assign rank_write_o = rank_write_q;
  assign rank_entry_o = rank_entry_q;
  assign rank_o = rank_row_q;
  assign rank_keep_o = keep_row_q;

  // decision of every entry from its rank and kept flag
  logic [RankSpan-1:0] solution;
  logic decision_last_q;

  always_comb begin
    solution = '0;
    solution[CANDIDATES-1:0] = solution_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_write_o <= 1'b0;
      decision_last_q <= 1'b0;
    end else begin
      decision_write_o <= capture_q && (pass_q == PASS_DECIDE) && !abort_i;
      decision_last_q <= capture_q && (pass_q == PASS_DECIDE) && !abort_i &&
          (32'(capture_entry_q) + 1 == 32'(limit_q));
    end
  end

  assign decide_finish = decision_last_q;
  assign decide_done_o = decision_last_q;

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      decision_entry_o <= capture_entry_q;
      for (int unsigned b = 0; b < Banks; b++) begin
        decision_o[b] <= keep_q[b] && solution[value_q[b][RankW-1:0]];
      end
    end
  end

`ifndef SYNTHESIS
  logic ranks_in_range;

  always_comb begin
    ranks_in_range = 1'b1;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (keep_row_q[b] && (32'(rank_row_q[b]) >= CANDIDATES)) begin
        ranks_in_range = 1'b0;
      end
    end
  end

  kept_rank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_write_q |-> ranks_in_range);

  kept_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_done_o |-> 32'(kept_q) <= CANDIDATES);

  // the decision looks a kept entry's rank up in the solution
  logic stored_ranks_in_range;

  always_comb begin
    stored_ranks_in_range = 1'b1;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (keep_q[b] && (32'(value_q[b][RankW-1:0]) >= CANDIDATES)) begin
        stored_ranks_in_range = 1'b0;
      end
    end
  end

  decision_rank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_q && (pass_q == PASS_DECIDE) |-> stored_ranks_in_range);

  // every row that arrives was read, and the count of reads in flight never wraps
  row_read_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> flight_q != '0);

  flight_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q != '1);

  read_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_read_o |-> 32'(row_entry_o) < 32'(limit_q));

  pass_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_start_i || decide_start_i) |-> pass_q == PASS_IDLE);

  // a row must not arrive before the sub-rows of the one ahead of it are taken
  row_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && (pass_q != PASS_DECIDE) |-> !sub_busy_q || sub_last);

  slot_mechs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_start_i |-> slot_mechs_i[0] <= 16'(fbp_pkg::MECHS_PER_ROUND));
`endif

endmodule
