module fbp_bp_bank #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter int unsigned BANK_COUNT = fbp_pkg::BANKS,
    localparam int unsigned PostW = CFG.msg_width + 2,
    localparam int unsigned DeltaW = CFG.msg_width + 1,
    localparam int unsigned Entries = fbp_pkg::bank_entries(CFG.window_rounds, BANK_COUNT),
    localparam int unsigned HistoryEntries = fbp_pkg::history_entries(BANK_COUNT),
    localparam int unsigned AddrW = $clog2(HistoryEntries + Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // address a of entry a - HistoryEntries, so that the history bits sit below the window
    input  logic        [         AddrW-1:0] read_addr_i,
    input  logic        [HistoryEntries-1:0] history_i,
    output logic signed [         PostW-1:0] read_post_o,
    output logic                             read_history_o,

    // delta write, applied in the cycle after the request while write_valid_i holds
    input  logic                     write_i,
    input  logic        [ AddrW-1:0] write_addr_i,
    input  logic signed [DeltaW-1:0] write_delta_i,
    input  logic                     write_valid_i,
    output logic                     flip_o,

    // entries of the slot being initialised, and the same entries one cycle later
    input logic [         Entries-1:0]            init_i,
    input logic [         Entries-1:0][PostW-1:0] init_post_i,
    input logic [         Entries-1:0]            init_write_i,
    input logic                                   blend_i,
    // gamma a cycle ahead of blend_i, registered here next to the multipliers
    input logic [fbp_pkg::GAMMA_W-1:0]            gamma_i,

    input  logic               snapshot_i,
    output logic [Entries-1:0] decision_o
);

  localparam int unsigned SumW = PostW + 1;
  localparam int unsigned Addresses = HistoryEntries + Entries;
  localparam logic signed [SumW-1:0] PostMax = SumW'((1 << (PostW - 1)) - 1);

  logic signed [PostW-1:0] post_q[Entries];
  logic [Entries-1:0] decision_q;

  logic [Entries-1:0] write_select_q;
  logic signed [DeltaW-1:0] write_delta_q;
  logic signed [PostW-1:0] old_post;
  logic signed [SumW-1:0] sum;
  logic signed [PostW-1:0] new_post;

  // read port, an and-or over the decoded address
  logic signed [PostW-1:0] read_post;
  logic read_history;

  always_comb begin
    read_post = '0;
    read_history = 1'b0;
    for (int a = 0; a < HistoryEntries; a++) begin
      read_history = read_history | (history_i[a] && read_addr_i == AddrW'(a));
    end
    for (int e = 0; e < Entries; e++) begin
      read_post = read_post | ((read_addr_i == AddrW'(HistoryEntries + e)) ? post_q[e] : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    read_post_o <= read_post;
    read_history_o <= read_history;
  end

  // The write is taken a cycle before the update and its entry decoded then, so the
  // read-modify-write selects the old posterior with a one-hot and-or.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_select_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        write_select_q[e] <= write_i && write_addr_i == AddrW'(HistoryEntries + e);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_delta_q <= write_delta_i;
  end

  // read-modify-write of the delta
  always_comb begin
    old_post = '0;
    for (int e = 0; e < Entries; e++) begin
      old_post = old_post | (write_select_q[e] ? post_q[e] : '0);
    end
    sum = SumW'(old_post) + SumW'(write_delta_q);
    if (sum > PostMax) begin
      new_post = PostW'(PostMax);
    end else if (sum < -PostMax) begin
      new_post = PostW'(-PostMax);
    end else begin
      new_post = PostW'(sum);
    end
  end

  assign flip_o = write_valid_i && (write_select_q != '0) && (old_post[PostW-1] != new_post[PostW-1]);

  // restart of a leg: prior + floor(gamma (P - prior) / 16)
  // A window slot spans fewer indices than Units banks, so it covers at most Units
  // consecutive entries of a bank (two at 160 banks) and entry e is blended by unit e mod Units.
  localparam int unsigned Units = (fbp_pkg::SLOT_STRIDE + BANK_COUNT - 1) / BANK_COUNT;
  localparam int unsigned BlendW = SumW + fbp_pkg::GAMMA_W + 1;
  localparam logic signed [BlendW-1:0] BlendMax = BlendW'((1 << (PostW - 1)) - 1);

  logic signed [PostW-1:0] unit_value[Units];
  logic [fbp_pkg::GAMMA_W-1:0] gamma_q;

  always_ff @(posedge clk_i) begin
    gamma_q <= gamma_i;
  end

  for (genvar u = 0; u < Units; u++) begin : g_unit
    logic [PostW-1:0] post;
    logic [PostW-1:0] prior;
    logic signed [SumW-1:0] difference_q;
    logic signed [PostW-1:0] prior_q;
    logic signed [BlendW-1:0] scaled;
    logic signed [BlendW-1:0] blended;
    logic signed [PostW-1:0] restart;

    always_comb begin
      post  = '0;
      prior = '0;
      for (int e = u; e < Entries; e += Units) begin
        if (init_i[e]) begin
          post  = post | post_q[e];
          prior = prior | init_post_i[e];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      difference_q <= SumW'($signed(post)) - SumW'($signed(prior));
      prior_q <= prior;
    end

    assign scaled = BlendW'(difference_q) * BlendW'({1'b0, gamma_q});
    assign blended = BlendW'(prior_q) + (scaled >>> 4);
    assign restart = (blended > BlendMax) ? PostW'(BlendMax)
        : (blended < -BlendMax) ? PostW'(-BlendMax) : PostW'(blended);
    assign unit_value[u] = blend_i ? restart : prior_q;
  end

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (init_write_i[e]) begin
        post_q[e] <= unit_value[e%Units];
      end else if (write_select_q[e] && write_valid_i) begin
        post_q[e] <= new_post;
      end
    end
  end

  // hard decisions of the last completed iteration
  always_ff @(posedge clk_i) begin
    if (snapshot_i) begin
      for (int e = 0; e < Entries; e++) begin
        decision_q[e] <= post_q[e][PostW-1];
      end
    end
  end

  assign decision_o = decision_q;

`ifndef SYNTHESIS
  write_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i |-> 32'(write_addr_i) >= HistoryEntries && 32'(write_addr_i) < Addresses);
  init_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (init_write_i != '0) |-> write_select_q == '0 || !write_valid_i);
  // the entries of one slot are consecutive, so no unit takes two of them
  for (genvar u = 0; u < Units; u++) begin : g_unit_check
    logic [Entries-1:0] unit_entries;
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      assign unit_entries[e] = init_i[e] && e % Units == u;
    end
    unit_one_entry_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(unit_entries));
  end
`endif

endmodule
