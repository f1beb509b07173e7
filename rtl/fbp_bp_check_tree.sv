module fbp_bp_check_tree #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter int unsigned LANE_COUNT = fbp_pkg::LANES,
    localparam int unsigned Lanes = LANE_COUNT,
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned MagW = CFG.msg_width
) (
    input logic clk_i,
    // reset and the iteration start are read only by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [Lanes-1:0]           valid_i,
    // lane 0 always starts a segment, so its first flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [Lanes-1:0]           first_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Lanes-1:0][MagW-1:0] magnitude_i,
    input logic [Lanes-1:0]           message_parity_i,
    input logic [Lanes-1:0]           decision_parity_i,
    input logic [Lanes-1:0]           enable_i,
    // the beat's last check goes on in the next beat, and its first check began in the beat before
    input logic                       continued_i,
    input logic                       joined_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       iteration_start_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [Lanes-1:0][MagW-1:0] magnitude_o,
    output logic [Lanes-1:0]           message_parity_o,
    output logic [Lanes-1:0]           decision_parity_o,
    output logic [Lanes-1:0]           enable_o
);

  localparam int unsigned Steps = 4;
  localparam logic [MagW-1:0] MagMax = MagW'((1 << (MagW - 1)) - 1);

  typedef struct packed {
    logic [MagW-1:0]  min1;
    logic [MagW-1:0]  min2;
    logic [LaneW-1:0] index;
    logic             message_parity;
    logic             decision_parity;
    logic             enable;
  } partial_t;

  function automatic partial_t combine(partial_t low, partial_t high);
    partial_t result;
    if (low.min1 <= high.min1) begin
      result.min1  = low.min1;
      result.min2  = (low.min2 < high.min1) ? low.min2 : high.min1;
      result.index = low.index;
    end else begin
      result.min1  = high.min1;
      result.min2  = (high.min2 < low.min1) ? high.min2 : low.min1;
      result.index = high.index;
    end
    result.message_parity  = low.message_parity ^ high.message_parity;
    result.decision_parity = low.decision_parity ^ high.decision_parity;
    result.enable          = low.enable ^ high.enable;
    return result;
  endfunction

  logic [Lanes-1:0] head;
  logic [Lanes-1:0] tail;
  partial_t own[Lanes];

  // segment bounds and lane values
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    if (l == 0) begin : g_low
      assign head[l] = 1'b1;
    end else begin : g_head
      assign head[l] = first_i[l] || !valid_i[l];
    end
    if (l == Lanes - 1) begin : g_high
      assign tail[l] = 1'b1;
    end else begin : g_tail
      assign tail[l] = !valid_i[l] || first_i[l+1] || !valid_i[l+1];
    end
    assign own[l].min1 = magnitude_i[l];
    assign own[l].min2 = MagW'(1 << (MagW - 1));
    assign own[l].index = LaneW'(l);
    assign own[l].message_parity = message_parity_i[l];
    assign own[l].decision_parity = decision_parity_i[l];
    assign own[l].enable = enable_i[l];
  end

  // segmented prefix and suffix scans, two steps a cycle
  localparam int unsigned EarlySteps = 2;
  localparam int unsigned LateSteps = Steps - EarlySteps;

  // the scan arrays are levelled by step, so the loop that lint reports is not a real one
  /* verilator lint_off UNOPTFLAT */
  partial_t early_prefix[EarlySteps+1][Lanes];
  partial_t early_suffix[EarlySteps+1][Lanes];
  partial_t late_prefix[LateSteps+1][Lanes];
  partial_t late_suffix[LateSteps+1][Lanes];
  /* verilator lint_on UNOPTFLAT */
  logic [EarlySteps:0][Lanes-1:0] early_prefix_done;
  logic [EarlySteps:0][Lanes-1:0] early_suffix_done;
  logic [LateSteps-1:0][Lanes-1:0] late_prefix_done;
  logic [LateSteps-1:0][Lanes-1:0] late_suffix_done;

  for (genvar l = 0; l < Lanes; l++) begin : g_scan_in
    assign early_prefix[0][l] = own[l];
    assign early_suffix[0][l] = own[l];
  end
  assign early_prefix_done[0] = head;
  assign early_suffix_done[0] = tail;

  for (genvar k = 0; k < EarlySteps; k++) begin : g_early
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      if (l < (1 << k)) begin : g_prefix_edge
        assign early_prefix[k+1][l] = early_prefix[k][l];
        assign early_prefix_done[k+1][l] = 1'b1;
      end else begin : g_prefix
        assign early_prefix[k+1][l] = early_prefix_done[k][l] ? early_prefix[k][l] : combine(
            early_prefix[k][l-(1<<k)], early_prefix[k][l]
        );
        assign early_prefix_done[k+1][l] = early_prefix_done[k][l] || early_prefix_done[k][l-(1<<k)];
      end
      if (l + (1 << k) >= Lanes) begin : g_suffix_edge
        assign early_suffix[k+1][l] = early_suffix[k][l];
        assign early_suffix_done[k+1][l] = 1'b1;
      end else begin : g_suffix
        assign early_suffix[k+1][l] = early_suffix_done[k][l] ? early_suffix[k][l] : combine(
            early_suffix[k][l], early_suffix[k][l+(1<<k)]
        );
        assign early_suffix_done[k+1][l] = early_suffix_done[k][l] || early_suffix_done[k][l+(1<<k)];
      end
    end
  end

  partial_t middle_prefix_q[Lanes];
  partial_t middle_suffix_q[Lanes];
  logic [Lanes-1:0] middle_prefix_done_q;
  logic [Lanes-1:0] middle_suffix_done_q;
  logic [Lanes-2:0] middle_tail_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      middle_prefix_q[l] <= early_prefix[EarlySteps][l];
      middle_suffix_q[l] <= early_suffix[EarlySteps][l];
    end
    middle_prefix_done_q <= early_prefix_done[EarlySteps];
    middle_suffix_done_q <= early_suffix_done[EarlySteps];
    middle_tail_q <= tail[Lanes-2:0];
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_middle
    assign late_prefix[0][l] = middle_prefix_q[l];
    assign late_suffix[0][l] = middle_suffix_q[l];
  end
  assign late_prefix_done[0] = middle_prefix_done_q;
  assign late_suffix_done[0] = middle_suffix_done_q;

  for (genvar j = 0; j < LateSteps; j++) begin : g_late
    localparam int unsigned Stride = 1 << (EarlySteps + j);
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      if (l < Stride) begin : g_prefix_edge
        assign late_prefix[j+1][l] = late_prefix[j][l];
        if (j + 1 < LateSteps) begin : g_done
          assign late_prefix_done[j+1][l] = 1'b1;
        end
      end else begin : g_prefix
        assign late_prefix[j+1][l] = late_prefix_done[j][l] ? late_prefix[j][l] : combine(
            late_prefix[j][l-Stride], late_prefix[j][l]
        );
        if (j + 1 < LateSteps) begin : g_done
          assign late_prefix_done[j+1][l] = late_prefix_done[j][l] || late_prefix_done[j][l-Stride];
        end
      end
      if (l + Stride >= Lanes) begin : g_suffix_edge
        assign late_suffix[j+1][l] = late_suffix[j][l];
        if (j + 1 < LateSteps) begin : g_done
          assign late_suffix_done[j+1][l] = 1'b1;
        end
      end else begin : g_suffix
        assign late_suffix[j+1][l] = late_suffix_done[j][l] ? late_suffix[j][l] : combine(
            late_suffix[j][l], late_suffix[j][l+Stride]
        );
        if (j + 1 < LateSteps) begin : g_done
          assign late_suffix_done[j+1][l] = late_suffix_done[j][l] || late_suffix_done[j][l+Stride];
        end
      end
    end
  end

  partial_t prefix_q[Lanes];
  partial_t suffix_q[Lanes];
  logic [Lanes-2:0] tail_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      prefix_q[l] <= late_prefix[LateSteps][l];
      suffix_q[l] <= late_suffix[LateSteps][l];
    end
    tail_q <= middle_tail_q;
  end

  // whole segment at every lane
  partial_t total  [Lanes];
  partial_t total_q[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_total
    if (l == Lanes - 1) begin : g_high
      assign total[l] = prefix_q[l];
    end else begin : g_inner
      assign total[l] = tail_q[l] ? prefix_q[l] : combine(prefix_q[l], suffix_q[l+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      total_q[l] <= total[l];
    end
  end

  // Segment bounds of the split check. A segment is no longer than the scan reach, so only the
  // lanes within that reach of either end of the beat can belong to the first or last segment.
  localparam int unsigned Reach = 1 << Steps;
  localparam int unsigned MergeLag = 3;

  logic [Reach-1:0] first_segment;
  logic [Reach-1:0] last_segment;
  logic [Reach-1:0] first_segment_q[MergeLag];
  logic [Reach-1:0] last_segment_q[MergeLag];
  logic [MergeLag-1:0] continued_q;
  logic [MergeLag-1:0] joined_q;

  assign first_segment[0] = 1'b1;
  assign last_segment[Reach-1] = 1'b1;

  for (genvar l = 1; l < Reach; l++) begin : g_segment
    assign first_segment[l] = !(|head[l:1]);
    assign last_segment[Reach-1-l] = !(|head[Lanes-1:Lanes-l]);
  end

  always_ff @(posedge clk_i) begin
    first_segment_q[0] <= first_segment;
    last_segment_q[0]  <= last_segment;
    for (int k = 1; k < MergeLag; k++) begin
      first_segment_q[k] <= first_segment_q[k-1];
      last_segment_q[k]  <= last_segment_q[k-1];
    end
  end

  // The merge flags are reset because the datapath clock stays off from reset to the first
  // job, so without a reset they would hold no defined value when it starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      continued_q <= '0;
      joined_q    <= '0;
    end else begin
      continued_q[0] <= continued_i;
      joined_q[0]    <= joined_i;
      for (int k = 1; k < MergeLag; k++) begin
        continued_q[k] <= continued_q[k-1];
        joined_q[k]    <= joined_q[k-1];
      end
    end
  end

  // Merge stage. The beat one stage behind holds its first segment in suffix_q[0], and the
  // beat one stage ahead left its last segment in open_tail_q, both registers. The part in the
  // earlier beat goes first, so that a tie on min1 keeps its lane.
  partial_t open_tail_q;
  partial_t next_head;
  partial_t merged[Lanes];
  logic [Lanes-1:0][MagW-1:0] chosen;

  assign next_head = suffix_q[0];

  always_ff @(posedge clk_i) begin
    open_tail_q <= total_q[Lanes-1];
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_merge
    logic from_previous;
    logic from_next;

    if (l < Reach) begin : g_first
      assign from_previous = joined_q[MergeLag-1] && first_segment_q[MergeLag-1][l];
    end else begin : g_not_first
      assign from_previous = 1'b0;
    end
    if (l >= Lanes - Reach) begin : g_last
      assign from_next = continued_q[MergeLag-1] && last_segment_q[MergeLag-1][l-(Lanes-Reach)];
    end else begin : g_not_last
      assign from_next = 1'b0;
    end

    always_comb begin
      if (from_previous) begin
        merged[l] = combine(open_tail_q, total_q[l]);
      end else if (from_next) begin
        merged[l] = combine(total_q[l], next_head);
      end else begin
        merged[l] = total_q[l];
      end
    end
    always_comb begin
      if (merged[l].index == LaneW'(l)) begin
        chosen[l] = (merged[l].min2 > MagMax) ? MagMax : merged[l].min2;
      end else begin
        chosen[l] = merged[l].min1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      magnitude_o[l]       <= chosen[l];
      message_parity_o[l]  <= merged[l].message_parity;
      decision_parity_o[l] <= merged[l].decision_parity;
      enable_o[l]          <= merged[l].enable;
    end
  end

`ifndef SYNTHESIS
  initial begin
    if (Lanes < 2 * Reach) begin
      $fatal(1, "fbp_bp_check_tree: fewer lanes than two scan reaches");
    end
  end

  // A joined beat enters a cycle after its continued beat and merges with it three cycles
  // later. A squash can drop the joined beat behind a continued one, so only this direction
  // holds.
  joined_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) joined_i |-> continued_q[0]);
  merge_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      joined_q[MergeLag-1] |-> $past(continued_q[MergeLag-1]));
  // the two parts of a merge belong to one iteration
  merge_iteration_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) joined_i |-> !iteration_start_i);
`endif

endmodule
