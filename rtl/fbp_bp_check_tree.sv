module fbp_bp_check_tree #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    localparam int unsigned Lanes = fbp_pkg::LANES,
    localparam int unsigned LaneW = fbp_pkg::BANK_W,
    localparam int unsigned MagW = CFG.msg_width
) (
    input logic clk_i,

    input logic [Lanes-1:0]           valid_i,
    // lane 0 always starts a segment, so its first flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [Lanes-1:0]           first_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Lanes-1:0][MagW-1:0] magnitude_i,
    input logic [Lanes-1:0]           message_parity_i,
    input logic [Lanes-1:0]           decision_parity_i,
    input logic [Lanes-1:0]           enable_i,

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

  // segmented prefix and suffix scans
  // the scan arrays are levelled by step, so the loop that lint reports is not a real one
  /* verilator lint_off UNOPTFLAT */
  partial_t prefix[Steps+1][Lanes];
  partial_t suffix[Steps+1][Lanes];
  /* verilator lint_on UNOPTFLAT */
  logic [Steps-1:0][Lanes-1:0] prefix_done;
  logic [Steps-1:0][Lanes-1:0] suffix_done;

  for (genvar l = 0; l < Lanes; l++) begin : g_scan_in
    assign prefix[0][l] = own[l];
    assign suffix[0][l] = own[l];
  end
  assign prefix_done[0] = head;
  assign suffix_done[0] = tail;

  for (genvar k = 0; k < Steps; k++) begin : g_step
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      if (l < (1 << k)) begin : g_prefix_edge
        assign prefix[k+1][l] = prefix[k][l];
        if (k + 1 < Steps) begin : g_done
          assign prefix_done[k+1][l] = 1'b1;
        end
      end else begin : g_prefix
        assign prefix[k+1][l] = prefix_done[k][l] ? prefix[k][l] : combine(
            prefix[k][l-(1<<k)], prefix[k][l]
        );
        if (k + 1 < Steps) begin : g_done
          assign prefix_done[k+1][l] = prefix_done[k][l] || prefix_done[k][l-(1<<k)];
        end
      end
      if (l + (1 << k) >= Lanes) begin : g_suffix_edge
        assign suffix[k+1][l] = suffix[k][l];
        if (k + 1 < Steps) begin : g_done
          assign suffix_done[k+1][l] = 1'b1;
        end
      end else begin : g_suffix
        assign suffix[k+1][l] = suffix_done[k][l] ? suffix[k][l] : combine(
            suffix[k][l], suffix[k][l+(1<<k)]
        );
        if (k + 1 < Steps) begin : g_done
          assign suffix_done[k+1][l] = suffix_done[k][l] || suffix_done[k][l+(1<<k)];
        end
      end
    end
  end

  partial_t prefix_q[Lanes];
  partial_t suffix_q[Lanes];
  logic [Lanes-2:0] tail_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      prefix_q[l] <= prefix[Steps][l];
      suffix_q[l] <= suffix[Steps][l];
    end
    tail_q <= tail[Lanes-2:0];
  end

  // whole check at every lane
  partial_t total[Lanes];
  logic [Lanes-1:0][MagW-1:0] chosen;

  for (genvar l = 0; l < Lanes; l++) begin : g_total
    if (l == Lanes - 1) begin : g_high
      assign total[l] = prefix_q[l];
    end else begin : g_inner
      assign total[l] = tail_q[l] ? prefix_q[l] : combine(prefix_q[l], suffix_q[l+1]);
    end
    always_comb begin
      if (total[l].index == LaneW'(l)) begin
        chosen[l] = (total[l].min2 > MagMax) ? MagMax : total[l].min2;
      end else begin
        chosen[l] = total[l].min1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      magnitude_o[l]       <= chosen[l];
      message_parity_o[l]  <= total[l].message_parity;
      decision_parity_o[l] <= total[l].decision_parity;
      enable_o[l]          <= total[l].enable;
    end
  end

endmodule
