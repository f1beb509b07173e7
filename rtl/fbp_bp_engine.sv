module fbp_bp_engine #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    // fewer lanes serve the layout at a reduced size; the profiles assume the package's lanes
    parameter int unsigned LANE_COUNT = fbp_pkg::LANES,
    parameter int unsigned BANK_COUNT = fbp_pkg::BANKS,
    localparam int unsigned Lanes = LANE_COUNT,
    localparam int unsigned Banks = BANK_COUNT,
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned QuotientW = $clog2(fbp_pkg::history_entries(Banks)) + 1,
    localparam int unsigned SlotW = $clog2(fbp_pkg::MAX_WINDOW),
    localparam int unsigned RowW = $clog2(fbp_pkg::MAX_WINDOW_BEATS),
    localparam int unsigned Mechs = fbp_pkg::MECHS_PER_ROUND,
    localparam int unsigned HistoryBits = fbp_pkg::HISTORY_ROUNDS * Mechs
) (
    input logic clk_i,
    input logic rst_ni,

    // beat from the walker
    input logic                                    slot_valid_i,
    input logic                                    beat_valid_i,
    input logic [            RowW-1:0]             beat_row_i,
    input logic [fbp_pkg::ALPHA_W-1:0]             beat_alpha_i,
    input logic                                    beat_iter_start_i,
    input logic                                    beat_parity_i,
    input logic                                    beat_leg_first_i,
    input logic                                    beat_leg_end_i,
    input logic                                    beat_continued_i,
    input logic [           SlotW-1:0]             beat_slot_i,
    input logic [           Lanes-1:0]             lane_valid_i,
    input logic [           Lanes-1:0]             lane_first_i,
    input logic [           Lanes-1:0]             lane_active_i,
    input logic [           Lanes-1:0]             lane_history_i,
    input logic [           Lanes-1:0]             lane_syndrome_i,
    input logic [           Lanes-1:0]             lane_enable_i,
    // key (mech - 289 back) mod B and signed quotient (mech - 289 back) div B of each lane
    input logic [           Lanes-1:0][    BankW-1:0] lane_key_i,
    input logic [           Lanes-1:0][QuotientW-1:0] lane_quotient_i,

    input logic squash_i,

    // posterior initialisation, one window slot per cycle, requested with its
    // mechanism count and blend a cycle ahead of its priors
    input logic                                               init_request_i,
    input logic [fbp_pkg::WINDOW_W-2:0]                       init_request_slot_i,
    input logic [                 15:0]                       init_request_mechs_i,
    input logic [            Mechs-1:0][fbp_pkg::PRIOR_W-1:0] init_priors_i,
    input logic                                               blend_i,
    input logic [ fbp_pkg::GAMMA_W-1:0]                       gamma_i,
    input logic [      HistoryBits-1:0]                       history_i,

    // convergence observations
    output logic read_mark_o,
    output logic read_parity_o,
    output logic check_valid_o,
    output logic check_mark_o,
    output logic check_parity_o,
    output logic check_fail_o,
    output logic write_mark_o,
    output logic write_leg_first_o,
    output logic write_leg_end_o,
    output logic write_parity_o,
    output logic flip_o,

    // decisions of the last completed iteration, one row a cycle after its address
    input  logic                               snapshot_i,
    input  logic [fbp_pkg::DECISION_ROW_W-1:0] decision_row_i,
    output logic [                  Lanes-1:0] decision_o
);

  localparam int unsigned MsgW = CFG.msg_width;
  localparam int unsigned PostW = MsgW + 2;
  localparam int unsigned DeltaW = MsgW + 1;
  localparam int unsigned MagW = MsgW;
  localparam int unsigned Depth = fbp_pkg::PIPE_DEPTH;
  localparam int unsigned WriteStage = Depth - 1;
  // scans, whole segment, merge of split checks
  localparam int unsigned TreeStages = 4;
  localparam int unsigned CheckStage = 3 + TreeStages;
  localparam int unsigned CrossStage = CheckStage + 1;
  // the bank holds the last delay register, as its decoded write select
  localparam int unsigned PadStages = WriteStage - CrossStage - 1;
  // memories sized from the longest window of the build
  localparam int unsigned Slots = CFG.window_rounds;
  localparam int unsigned Stride = fbp_pkg::SLOT_STRIDE;
  localparam int unsigned Rows = Slots * fbp_pkg::BEATS_PER_SLICE;
  localparam int unsigned MessageRowW = $clog2(Rows);
  localparam int unsigned Entries = fbp_pkg::bank_entries(Slots, Banks);
  localparam int unsigned HistoryEntries = fbp_pkg::history_entries(Banks);
  // a bank address is the entry plus HistoryEntries, so the negative history entries come first
  localparam int unsigned AddrW = $clog2(HistoryEntries + Entries);
  localparam logic signed [PostW:0] MsgMax = (PostW + 1)'((1 << (MsgW - 1)) - 1);

  typedef struct packed {
    logic                        slot_valid;
    logic                        beat_valid;
    logic [RowW-1:0]             row;
    logic [fbp_pkg::ALPHA_W-1:0] alpha;
    logic                        iter_start;
    logic                        parity;
    logic                        leg_first;
    logic                        leg_end;
    logic                        continued;
    logic                        joined;
  } flags_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic active;
    logic history;
    logic syndrome;
    logic enable;
  } lane_flags_t;

  // beat flags, index k is valid in cycle R + k after the posterior read at R
  flags_t flags_d;
  flags_t flags_q [Depth];

  always_comb begin
    flags_d.slot_valid = slot_valid_i && !squash_i;
    flags_d.beat_valid = beat_valid_i && slot_valid_i && !squash_i;
    flags_d.row = beat_row_i;
    flags_d.alpha = beat_alpha_i;
    flags_d.iter_start = beat_iter_start_i;
    flags_d.parity = beat_parity_i;
    flags_d.leg_first = beat_leg_first_i;
    flags_d.leg_end = beat_leg_end_i;
    flags_d.continued = beat_continued_i;
    flags_d.joined = flags_d.beat_valid && flags_q[0].beat_valid && flags_q[0].continued;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Depth; k++) begin
        flags_q[k] <= '0;
      end
    end else begin
      flags_q[0] <= flags_d;
      for (int k = 1; k < Depth; k++) begin
        flags_q[k] <= flags_q[k-1];
        if (squash_i) begin
          flags_q[k].slot_valid <= 1'b0;
          flags_q[k].beat_valid <= 1'b0;
        end
      end
    end
  end

  // Bank addresses from the lanes that use them. Bank b takes the lane whose key is
  // (b - rs(s)) mod B for the beat's slot s, at entry q + qs(s) + (b < rs(s)). Both constants
  // are per bank and slot, so the stage only decodes, selects and adds a constant to a short
  // quotient.
  logic [Slots-1:0] slot_hot;
  logic [Banks-1:0][Lanes-1:0] key_lanes;
  logic [Banks-1:0][Lanes-1:0] bank_match;
  logic [Banks-1:0][AddrW-1:0] bank_entry_d;
  logic [Banks-1:0][LaneW-1:0] bank_lane_d;
  logic [Banks-1:0] bank_write_d;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_hot[s] = beat_slot_i == SlotW'(s);
    end
    for (int k = 0; k < Banks; k++) begin
      for (int l = 0; l < Lanes; l++) begin
        key_lanes[k][l] = (lane_active_i[l] || lane_history_i[l]) && lane_key_i[l] == BankW'(k);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_address
    logic [Slots-1:0][Lanes-1:0] slot_match;
    logic [Slots-1:0][AddrW-1:0] slot_base;
    logic [AddrW-1:0] base;
    logic signed [QuotientW-1:0] quotient;

    for (genvar s = 0; s < Slots; s++) begin : g_slot
      localparam int unsigned Offset = fbp_pkg::slot_bank_offset(s, Banks);
      localparam int unsigned Key = (b + Banks - Offset) % Banks;
      localparam int unsigned Base =
          HistoryEntries + fbp_pkg::slot_entry_offset(s, Banks) + ((b < Offset) ? 1 : 0);

      assign slot_match[s] = slot_hot[s] ? key_lanes[Key] : '0;
      assign slot_base[s]  = slot_hot[s] ? AddrW'(Base) : '0;
    end

    always_comb begin
      bank_match[b] = '0;
      base = '0;
      for (int s = 0; s < Slots; s++) begin
        bank_match[b] = bank_match[b] | slot_match[s];
        base = base | slot_base[s];
      end
      quotient = '0;
      bank_lane_d[b] = '0;
      bank_write_d[b] = 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        if (bank_match[b][l]) begin
          quotient = quotient | lane_quotient_i[l];
          bank_lane_d[b] = bank_lane_d[b] | LaneW'(l);
          bank_write_d[b] = bank_write_d[b] | lane_active_i[l];
        end
      end
      bank_entry_d[b] = AddrW'(quotient) + base;
    end
  end

  logic [Banks-1:0][AddrW-1:0] bank_entry_q[CrossStage+1];
  logic [Banks-1:0][LaneW-1:0] bank_lane_q[CrossStage+1];
  logic [Banks-1:0] bank_write_q[CrossStage+1];

  always_ff @(posedge clk_i) begin
    bank_entry_q[0] <= bank_entry_d;
    bank_lane_q[0]  <= bank_lane_d;
    bank_write_q[0] <= bank_write_d;
    for (int k = 1; k <= CrossStage; k++) begin
      bank_entry_q[k] <= bank_entry_q[k-1];
      bank_lane_q[k]  <= bank_lane_q[k-1];
      bank_write_q[k] <= bank_write_q[k-1];
    end
  end

  // each lane's own bank (k + rs(s)) mod B, for the read crossbar
  logic [Slots-1:0][BankW-1:0] slot_offsets;
  logic [BankW-1:0] beat_offset;
  logic [Lanes-1:0][BankW-1:0] lane_bank_d;

  for (genvar s = 0; s < Slots; s++) begin : g_offset
    assign slot_offsets[s] = slot_hot[s] ? BankW'(fbp_pkg::slot_bank_offset(s, Banks)) : '0;
  end

  always_comb begin
    beat_offset = '0;
    for (int s = 0; s < Slots; s++) begin
      beat_offset = beat_offset | slot_offsets[s];
    end
    for (int l = 0; l < Lanes; l++) begin
      logic [BankW:0] sum;
      sum = (BankW + 1)'(lane_key_i[l]) + (BankW + 1)'(beat_offset);
      lane_bank_d[l] = (sum >= (BankW + 1)'(Banks)) ? BankW'(sum - (BankW + 1)'(Banks)) : BankW'(sum);
    end
  end

  // lane state to the check stage
  lane_flags_t lane_flags_d[Lanes];
  lane_flags_t lane_flags_q[3][Lanes];
  logic [Lanes-1:0][BankW-1:0] lane_bank_q[2];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_flags_d[l].valid = lane_valid_i[l];
      lane_flags_d[l].first = lane_first_i[l];
      lane_flags_d[l].active = lane_active_i[l];
      lane_flags_d[l].history = lane_history_i[l];
      lane_flags_d[l].syndrome = lane_syndrome_i[l];
      lane_flags_d[l].enable = lane_enable_i[l];
    end
  end

  always_ff @(posedge clk_i) begin
    lane_bank_q[0] <= lane_bank_d;
    lane_bank_q[1] <= lane_bank_q[0];
    for (int l = 0; l < Lanes; l++) begin
      lane_flags_q[0][l] <= lane_flags_d[l];
      lane_flags_q[1][l] <= lane_flags_q[0][l];
      lane_flags_q[2][l] <= lane_flags_q[1][l];
    end
  end

  // posterior banks, padded to every value of a lane's bank so that no read leaves them
  localparam int unsigned BankSpan = 1 << BankW;
  localparam int unsigned DecisionRows = 1 << fbp_pkg::DECISION_ROW_W;

  logic signed [PostW-1:0] bank_post[BankSpan];
  logic [BankSpan-1:0] bank_history;
  logic [Banks-1:0] bank_flip;
  logic flip_q;

  logic [Banks-1:0][Entries-1:0] bank_decision;
  logic [Banks-1:0] write_pad_valid_q[PadStages];
  logic [Banks-1:0][AddrW-1:0] write_pad_addr_q[PadStages];
  logic signed [DeltaW-1:0] write_pad_delta_q[PadStages][Banks];

  for (genvar b = Banks; b < BankSpan; b++) begin : g_no_bank
    assign bank_post[b] = '0;
    assign bank_history[b] = 1'b0;
  end

  // Initialisation: the request is registered as it enters, and the priors are masked with
  // the mechanisms below its count as they arrive a cycle later. The priors come from the
  // walker's prior RAMs across the engine, so they are registered here before they fan out
  // to the banks. The banks select a cycle later with the registered slot one-hot, and
  // write the slot a cycle after that, at the blend units' registers.
  logic [Slots-1:0] init_slot_q;
  logic [Slots-1:0] init_select_q;
  logic [Slots-1:0] init_write_q;
  logic [15:0] init_count_q;
  logic [Mechs-1:0][fbp_pkg::PRIOR_W-1:0] init_prior_q;
  logic blend_q;
  logic blend_select_q;
  logic blend_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_slot_q   <= '0;
      init_select_q <= '0;
      init_write_q  <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        init_slot_q[s] <= init_request_i && 32'(init_request_slot_i) == s;
      end
      init_select_q <= init_slot_q;
      init_write_q  <= init_select_q;
    end
  end

  always_ff @(posedge clk_i) begin
    init_count_q <= init_request_mechs_i;
    for (int m = 0; m < Mechs; m++) begin
      init_prior_q[m] <= (32'(init_count_q) > m) ? init_priors_i[m] : '0;
    end
    blend_q <= blend_i;
    blend_select_q <= blend_q;
    blend_write_q <= blend_select_q;
  end

  // The banks decode the write a cycle ahead, and the beat's valid gates it in the cycle of
  // the update. A squash also holds back the beat at the update stage. The squash comes a
  // cycle after the job ends, so the update of that cycle still lands, which is harmless
  // because the decisions are already taken and the next job initialises every posterior.
  logic [Banks-1:0] bank_write;
  logic bank_write_valid;

  assign bank_write_valid = flags_q[WriteStage].beat_valid && !squash_i;

  assign bank_write = write_pad_valid_q[PadStages-1] & {Banks{flags_q[WriteStage-1].beat_valid}};

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [HistoryEntries-1:0] history;
    logic [Entries-1:0] init;
    logic [Entries-1:0] init_write;
    logic [Entries-1:0][PostW-1:0] init_post;

    // address a holds entry a - HistoryEntries, index g = 289 t + m with t from -6 to -1,
    // here counted from the first history round
    for (genvar a = 0; a < HistoryEntries; a++) begin : g_history_entry
      localparam int Linear = (a - int'(HistoryEntries)) * int'(Banks) + b
          + int'(fbp_pkg::HISTORY_ROUNDS * Stride);
      localparam int Round = (Linear >= 0) ? Linear / int'(Stride) : 0;
      localparam int Mech = (Linear >= 0) ? Linear % int'(Stride) : 0;

      if (Linear >= 0 && Round < fbp_pkg::HISTORY_ROUNDS && Mech < Mechs) begin : g_history
        assign history[a] = history_i[Round*Mechs+Mech];
      end else begin : g_no_history
        assign history[a] = 1'b0;
      end
    end

    for (genvar e = 0; e < Entries; e++) begin : g_entry
      localparam int unsigned Linear = e * Banks + b;
      localparam int unsigned Slot = Linear / Stride;
      localparam int unsigned Mech = Linear % Stride;

      // the last entry of a short window can run past its last slot
      if (Slot < Slots) begin : g_slot
        assign init[e] = init_select_q[Slot];
        assign init_write[e] = init_write_q[Slot];
      end else begin : g_past_window
        assign init[e] = 1'b0;
        assign init_write[e] = 1'b0;
      end
      if (Mech < Mechs) begin : g_mech
        assign init_post[e] = PostW'(init_prior_q[Mech]);
      end else begin : g_unused
        assign init_post[e] = '0;
      end
    end

    fbp_bp_bank #(
        .CFG       (CFG),
        .BANK_COUNT(Banks)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .read_addr_i   (bank_entry_q[0][b]),
        .history_i     (history),
        .read_post_o   (bank_post[b]),
        .read_history_o(bank_history[b]),
        .write_i       (bank_write[b]),
        .write_addr_i  (write_pad_addr_q[PadStages-1][b]),
        .write_delta_i (write_pad_delta_q[PadStages-1][b]),
        .write_valid_i (bank_write_valid),
        .flip_o        (bank_flip[b]),
        .init_i        (init),
        .init_post_i   (init_post),
        .init_write_i  (init_write),
        .blend_i       (blend_write_q),
        .gamma_i       (gamma_i),
        .snapshot_i    (snapshot_i),
        .decision_o    (bank_decision[b])
    );
  end

  // decision rows in packet order, bit i of row k is bit p = 128 k + i of slot s = p div 288,
  // held at g = p + s
  for (genvar i = 0; i < Lanes; i++) begin : g_decision
    logic [DecisionRows-1:0] column;

    for (genvar k = 0; k < DecisionRows; k++) begin : g_row
      localparam int unsigned Bit = k * Lanes + i;
      localparam int unsigned Slot = Bit / Mechs;
      localparam int unsigned Linear = Bit + Slot;

      if (Slot < Slots && Linear / Banks < Entries) begin : g_held
        assign column[k] = bank_decision[Linear%Banks][Linear/Banks];
      end else begin : g_past
        assign column[k] = 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      decision_o[i] <= column[decision_row_i];
    end
  end

  // read crossbar
  logic signed [PostW-1:0] lane_post_q[Lanes];
  logic [Lanes-1:0] lane_history_bit_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      lane_post_q[l] <= bank_post[lane_bank_q[1][l]];
      lane_history_bit_q[l] <= bank_history[lane_bank_q[1][l]];
    end
  end

  // message memory
  logic [Lanes-1:0][MsgW-1:0] message_read;
  logic [Lanes-1:0][MsgW-1:0] message_write_q;

  fbp_ram_1r1w #(
      .WIDTH(Lanes * MsgW),
      .DEPTH(Rows)
  ) u_messages (
      .clk_i       (clk_i),
      .write_i     (flags_q[CrossStage].beat_valid),
      .write_addr_i(flags_q[CrossStage].row[MessageRowW-1:0]),
      .write_data_i(message_write_q),
      .read_i      (flags_q[1].beat_valid),
      .read_addr_i (flags_q[1].row[MessageRowW-1:0]),
      .read_data_o (message_read)
  );

  // variable-to-check messages
  logic [Lanes-1:0][MagW-1:0] tree_magnitude_d;
  logic [Lanes-1:0] tree_message_parity_d;
  logic [Lanes-1:0] tree_decision_parity_d;
  logic [Lanes-1:0] tree_enable_d;
  logic [Lanes-1:0] tree_valid_d;
  logic [Lanes-1:0] tree_first_d;
  logic [Lanes-1:0] lane_sign_d;
  logic signed [MsgW-1:0] lane_old_d[Lanes];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic signed [PostW:0] difference;
      logic signed [MsgW-1:0] old_message;
      logic signed [MsgW-1:0] v2c;
      lane_flags_t flags;
      flags = lane_flags_q[2][l];
      if (flags_q[2].leg_first || !flags.active) begin
        old_message = '0;
      end else begin
        old_message = message_read[l];
      end
      difference = (PostW + 1)'(lane_post_q[l]) - (PostW + 1)'(old_message);
      if (difference > MsgMax) begin
        v2c = MsgW'(MsgMax);
      end else if (difference < -MsgMax) begin
        v2c = MsgW'(-MsgMax);
      end else begin
        v2c = MsgW'(difference);
      end
      lane_old_d[l] = old_message;
      lane_sign_d[l] = v2c[MsgW-1];
      tree_valid_d[l] = flags.valid;
      tree_first_d[l] = flags.first;
      tree_enable_d[l] = flags.first && flags.enable;
      if (flags.active) begin
        tree_magnitude_d[l] = v2c[MsgW-1] ? MagW'(-v2c) : MagW'(v2c);
        tree_message_parity_d[l] = v2c[MsgW-1];
        tree_decision_parity_d[l] = lane_post_q[l][PostW-1];
      end else begin
        tree_magnitude_d[l] = MagW'(1 << (MagW - 1));
        tree_message_parity_d[l] = flags.history && lane_history_bit_q[l];
        tree_decision_parity_d[l] = flags.history && lane_history_bit_q[l];
      end
      if (flags.first) begin
        tree_message_parity_d[l]  = tree_message_parity_d[l] ^ flags.syndrome;
        tree_decision_parity_d[l] = tree_decision_parity_d[l] ^ flags.syndrome;
      end
    end
  end

  logic [Lanes-1:0][MagW-1:0] tree_magnitude_q;
  logic [Lanes-1:0] tree_message_parity_q;
  logic [Lanes-1:0] tree_decision_parity_q;
  logic [Lanes-1:0] tree_enable_q;
  logic [Lanes-1:0] tree_valid_q;
  logic [Lanes-1:0] tree_first_q;

  // lane state beside the check tree, index k is valid in cycle R + 3 + k
  logic [Lanes-1:0] lane_sign_q[TreeStages+1];
  logic [Lanes-1:0] lane_active_q[TreeStages+1];
  logic [Lanes-1:0] lane_first_q[TreeStages+1];
  logic [Lanes-1:0] lane_valid_q[TreeStages+1];
  logic signed [MsgW-1:0] lane_old_q[TreeStages+1][Lanes];

  always_ff @(posedge clk_i) begin
    tree_magnitude_q <= tree_magnitude_d;
    tree_message_parity_q <= tree_message_parity_d;
    tree_decision_parity_q <= tree_decision_parity_d;
    tree_enable_q <= tree_enable_d;
    tree_valid_q <= tree_valid_d;
    tree_first_q <= tree_first_d;
    lane_sign_q[0] <= lane_sign_d;
    lane_first_q[0] <= tree_first_d;
    lane_valid_q[0] <= tree_valid_d;
    for (int l = 0; l < Lanes; l++) begin
      lane_active_q[0][l] <= lane_flags_q[2][l].active;
      lane_old_q[0][l] <= lane_old_d[l];
    end
    for (int k = 1; k <= TreeStages; k++) begin
      lane_sign_q[k] <= lane_sign_q[k-1];
      lane_active_q[k] <= lane_active_q[k-1];
      lane_first_q[k] <= lane_first_q[k-1];
      lane_valid_q[k] <= lane_valid_q[k-1];
      lane_old_q[k] <= lane_old_q[k-1];
    end
  end

  // segmented min1 and min2 over the checks of the beat
  logic [Lanes-1:0][MagW-1:0] check_magnitude;
  logic [Lanes-1:0] check_message_parity;
  logic [Lanes-1:0] check_decision_parity;
  logic [Lanes-1:0] check_enable;

  fbp_bp_check_tree #(
      .CFG       (CFG),
      .LANE_COUNT(Lanes)
  ) u_check_tree (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (tree_valid_q),
      .first_i          (tree_first_q),
      .magnitude_i      (tree_magnitude_q),
      .message_parity_i (tree_message_parity_q),
      .decision_parity_i(tree_decision_parity_q),
      .enable_i         (tree_enable_q),
      .continued_i      (flags_q[3].beat_valid && flags_q[3].continued),
      .joined_i         (flags_q[3].beat_valid && flags_q[3].joined),
      .iteration_start_i(flags_q[3].slot_valid && flags_q[3].iter_start),
      .magnitude_o      (check_magnitude),
      .message_parity_o (check_message_parity),
      .decision_parity_o(check_decision_parity),
      .enable_o         (check_enable)
  );

  // A check is counted at its last lane, so a split check is counted once, by the beat that
  // closes it.
  logic [Lanes-1:0] lane_closes;

  always_comb begin
    for (int l = 0; l < Lanes - 1; l++) begin
      lane_closes[l] = lane_first_q[TreeStages][l+1] || !lane_valid_q[TreeStages][l+1];
    end
    lane_closes[Lanes-1] = !flags_q[CheckStage].continued;
  end

  // new messages and posterior deltas
  logic signed [DeltaW-1:0] lane_delta_d[Lanes];
  logic [Lanes-1:0][MsgW-1:0] message_write_d;
  logic [Lanes-1:0] lane_unsatisfied;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [MagW+fbp_pkg::ALPHA_W-1:0] product;
      logic [MagW-1:0] magnitude;
      logic signed [MsgW-1:0] c2v;
      product = (MagW + fbp_pkg::ALPHA_W)'(check_magnitude[l]) * (MagW + fbp_pkg::ALPHA_W)'(flags_q[CheckStage].alpha);
      magnitude = MagW'(product >> 4);
      if (!lane_active_q[TreeStages][l] || !check_enable[l]) begin
        c2v = '0;
      end else if (check_message_parity[l] ^ lane_sign_q[TreeStages][l]) begin
        c2v = -MsgW'(magnitude);
      end else begin
        c2v = MsgW'(magnitude);
      end
      message_write_d[l] = c2v;
      lane_delta_d[l] = DeltaW'(c2v) - DeltaW'(lane_old_q[TreeStages][l]);
      lane_unsatisfied[l] = lane_closes[l] && lane_valid_q[TreeStages][l]
          && check_enable[l] && check_decision_parity[l];
    end
  end

  logic signed [DeltaW-1:0] lane_delta_q[Lanes];

  always_ff @(posedge clk_i) begin
    message_write_q <= message_write_d;
    for (int l = 0; l < Lanes; l++) begin
      lane_delta_q[l] <= lane_delta_d[l];
    end
  end

  // write crossbar and padding to the pipeline depth
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      write_pad_valid_q[0][b] <= bank_write_q[CrossStage][b];
      write_pad_addr_q[0][b]  <= bank_entry_q[CrossStage][b];
      write_pad_delta_q[0][b] <= lane_delta_q[bank_lane_q[CrossStage][b]];
    end
    for (int k = 1; k < PadStages; k++) begin
      write_pad_valid_q[k] <= write_pad_valid_q[k-1];
      write_pad_addr_q[k]  <= write_pad_addr_q[k-1];
      write_pad_delta_q[k] <= write_pad_delta_q[k-1];
    end
  end

  // Observations for the convergence test. The sign changes of the banks are registered
  // before they leave, so the read mark that restarts their flags goes a stage late with them.
  // The write-stage flags go a stage early, to be registered in the control.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_q <= 1'b0;
    end else begin
      flip_q <= |bank_flip;
    end
  end

  assign read_mark_o = flags_q[1].slot_valid && flags_q[1].iter_start;
  assign read_parity_o = flags_q[1].parity;
  assign check_valid_o = flags_q[CheckStage].beat_valid;
  assign check_mark_o = flags_q[CheckStage].slot_valid && flags_q[CheckStage].iter_start;
  assign check_parity_o = flags_q[CheckStage].parity;
  assign check_fail_o = flags_q[CheckStage].beat_valid && |lane_unsatisfied;
  assign write_mark_o = flags_q[WriteStage-1].slot_valid && flags_q[WriteStage-1].iter_start;
  assign write_leg_first_o = flags_q[WriteStage-1].leg_first;
  assign write_leg_end_o = flags_q[WriteStage-1].leg_end;
  assign write_parity_o = flags_q[WriteStage-1].parity;
  assign flip_o = flip_q;

`ifndef SYNTHESIS
  // the profile gives the edges of a beat distinct keys, so no bank takes two lanes
  logic [Banks-1:0] bank_conflict;

  for (genvar b = 0; b < Banks; b++) begin : g_conflict
    assign bank_conflict[b] = !$onehot0(bank_match[b]);
  end

  bank_conflict_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid_i |-> bank_conflict == '0);
  beat_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_i |-> (lane_active_i | lane_history_i) == '0 || 32'(beat_slot_i) < Slots);
  entry_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && slot_valid_i |-> (lane_active_i & ~lane_valid_i) == '0);
  squash_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) squash_i |=> !flags_q[0].slot_valid);
  // the registered priors make a slot's initialisation land a cycle later, which must
  // still be before the first beat of the job or leg reads the banks
  init_before_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_select_q != '0 || init_write_q != '0 |-> !flags_q[0].slot_valid);
  // both beats of a split check are in flight together, next to each other, so that the end
  // of an iteration never falls between them
  split_pair_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flags_q[1].beat_valid && flags_q[1].continued |-> flags_q[0].beat_valid);
  split_iteration_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flags_q[0].joined |-> flags_q[0].beat_valid && !flags_q[0].iter_start && !flags_q[0].leg_end);
  // the message memory holds the rows of the longest window of the build
  message_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flags_q[1].beat_valid |-> 32'(flags_q[1].row) < Rows);
`endif

endmodule
