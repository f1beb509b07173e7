module fbp_graph_walker #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter type table_flit_t = fbp_pkg::fbp_table_flit_t,
    // fewer lanes serve the layout at a reduced size; the profiles assume the package's lanes
    parameter int unsigned LANE_COUNT = fbp_pkg::LANES,
    parameter int unsigned BANK_COUNT = fbp_pkg::BANKS,
    localparam int unsigned Lanes = LANE_COUNT,
    localparam int unsigned Banks = BANK_COUNT,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned QuotientW = $clog2(fbp_pkg::history_entries(Banks)) + 1,
    localparam int unsigned MaxSlots = fbp_pkg::MAX_WINDOW,
    localparam int unsigned SlotW = $clog2(MaxSlots),
    localparam int unsigned RowW = $clog2(fbp_pkg::MAX_WINDOW_BEATS),
    localparam int unsigned Mechs = fbp_pkg::MECHS_PER_ROUND,
    localparam int unsigned WindowDets = MaxSlots * fbp_pkg::DETS_PER_ROUND
) (
    input logic clk_i,
    // the beat issue runs on its own clock, which may stop while the walker is idle
    input logic issue_clk_i,
    input logic rst_ni,

    // table replica
    input  logic        table_valid_i,
    output logic        table_ready_o,
    input  table_flit_t table_flit_i,
    output logic        fence_ack_o,

    // window of the job
    input  logic                                          load_i,
    input  fbp_pkg::fbp_slot_tag_t [  MaxSlots-1:0]       tags_i,
    input  fbp_pkg::window_t                              window_rounds_i,
    input  logic                   [WindowDets-1:0]       syndrome_i,
    input  logic                   [WindowDets-1:0]       enable_i,
    output logic                   [  MaxSlots-1:0][15:0] slot_mechs_o,

    // prior reads, registered here and passed on to the datapath as its initialisation
    // request, a cycle ahead of the priors
    input  logic                                   prior_read_i,
    input  logic [SlotW-1:0]                       prior_slot_i,
    output logic                                   init_o,
    output logic [SlotW-1:0]                       init_slot_o,
    output logic [     15:0]                       init_mechs_o,
    output logic [Mechs-1:0][fbp_pkg::PRIOR_W-1:0] priors_o,

    // beat sequence
    input  logic                                  start_i,
    input  logic                                  stop_i,
    input  fbp_pkg::iter_t                        guaranteed_i,
    input  logic                                  resume_i,
    output logic           [fbp_pkg::GAMMA_W-1:0] gamma_o,

    output logic                                              slot_valid_o,
    output logic                                              beat_valid_o,
    output logic [            RowW-1:0]                       beat_row_o,
    output logic [fbp_pkg::ALPHA_W-1:0]                       beat_alpha_o,
    output logic                                              beat_iter_start_o,
    output logic                                              beat_parity_o,
    output logic                                              beat_leg_first_o,
    output logic                                              beat_leg_end_o,
    output logic                                              beat_continued_o,
    output logic [           SlotW-1:0]                       beat_slot_o,
    output logic [           Lanes-1:0]                       lane_valid_o,
    output logic [           Lanes-1:0]                       lane_first_o,
    output logic [           Lanes-1:0]                       lane_active_o,
    output logic [           Lanes-1:0]                       lane_history_o,
    output logic [           Lanes-1:0]                       lane_syndrome_o,
    output logic [           Lanes-1:0]                       lane_enable_o,
    output logic [           Lanes-1:0][    BankW-1:0]        lane_key_o,
    output logic [           Lanes-1:0][QuotientW-1:0]        lane_quotient_o
);

  import fbp_pkg::*;

  localparam int unsigned Profiles = PROFILES;
  localparam int unsigned Phases = PHASES;
  localparam int unsigned PhaseSlots = 1 << PHASE_W;
  localparam int unsigned BeatAddrW = PROFILE_W + PHASE_W + BEAT_W;
  localparam int unsigned PriorAddrW = PROFILE_W + PHASE_W;
  localparam int unsigned PriorWordW = PRIORS_PER_WORD * PRIOR_W;
  // the slot registers hold the longest window of the build, while slot numbers and
  // lookbacks wrap at the package's window
  localparam int unsigned Slots = CFG.window_rounds;
  localparam int unsigned SlotSpan = 1 << SlotW;
  localparam int unsigned WindowBeats = Slots * BEATS_PER_SLICE;
  localparam int unsigned Lookbacks = 1 << LOOKBACK_W;

  // lane of the beat tables, its key and quotient formed as it is written
  typedef struct packed {
    logic [QuotientW-1:0]  quotient;
    logic [BankW-1:0]      key;
    logic [DET_W-1:0]      det;
    logic                  valid;
    logic                  keep;
    logic                  first;
    logic [LOOKBACK_W-1:0] back;
    logic [MECH_W-1:0]     mech;
  } lane_store_t;

  // table replica
  fbp_slot_header_t [Profiles-1:0] slot_header_q;
  logic [Profiles-1:0][PhaseSlots-1:0][15:0] phase_mechs_q;
  logic [Profiles-1:0][PhaseSlots-1:0][BEAT_W:0] phase_beats_q;
  logic [Profiles-1:0][PhaseSlots-1:0][BEATS_PER_SLICE-1:0] phase_continued_q;
  logic beat_read;
  logic [BeatAddrW-1:0] beat_read_addr;
  lane_store_t [Lanes-1:0] beat_lanes;
  logic prior_read_q;
  logic [PriorAddrW-1:0] prior_addr;
  logic [PRIOR_WORDS-1:0][PriorWordW-1:0] prior_words;

  fbp_graph_walker_table #(
      .table_flit_t(table_flit_t),
      .LANE_COUNT  (Lanes),
      .BANK_COUNT  (Banks),
      .lane_store_t(lane_store_t)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .table_valid_i    (table_valid_i),
      .table_ready_o    (table_ready_o),
      .table_flit_i     (table_flit_i),
      .fence_ack_o      (fence_ack_o),
      .slot_header_o    (slot_header_q),
      .phase_mechs_o    (phase_mechs_q),
      .phase_beats_o    (phase_beats_q),
      .phase_continued_o(phase_continued_q),
      .beat_read_i      (beat_read),
      .beat_read_addr_i (beat_read_addr),
      .beat_lanes_o     (beat_lanes),
      .prior_read_i     (prior_read_q),
      .prior_addr_i     (prior_addr),
      .prior_words_o    (prior_words)
  );

  // The job's tags and window are copied here, so that only flops of the walker feed its
  // tables and slot search. They change only while the walker is idle.
  fbp_slot_tag_t [MaxSlots-1:0] tags_q;
  window_t window_rounds_q;
  logic load_q;

  always_ff @(posedge clk_i) begin
    tags_q <= tags_i;
    window_rounds_q <= window_rounds_i;
  end

  // prior reads, one window slot a cycle
  logic [SlotW-1:0] prior_slot_q;
  logic [PriorAddrW-1:0] prior_addr_q;
  logic prior_in_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_read_q <= 1'b0;
    end else begin
      prior_read_q <= prior_read_i;
    end
  end

  // The first read of a job, of slot 0, comes with the load, a cycle before the copy of the
  // tags holds the job's. It takes slot 0 of the copy in the next cycle, so that the tags
  // reach no logic ahead of their register. A phase past the profile's count reads a zero
  // mechanism count from the phase table.
  always_ff @(posedge clk_i) begin
    prior_slot_q <= prior_slot_i;
    prior_addr_q <= {tags_q[prior_slot_i].profile, tags_q[prior_slot_i].phase};
    prior_in_window_q <= load_i || 32'(prior_slot_i) < 32'(window_rounds_q);
  end

  assign prior_addr = load_q ? {tags_q[0].profile, tags_q[0].phase} : prior_addr_q;

  // The mechanism count comes from the phase table rather than the slot registers, which
  // the first prior read of a job overtakes.
  assign init_o = prior_read_q;
  assign init_slot_o = prior_slot_q;
  assign init_mechs_o = prior_in_window_q
      ? phase_mechs_q[prior_addr[PHASE_W+:PROFILE_W]][prior_addr[PHASE_W-1:0]] : '0;
  assign priors_o = prior_words;

  // window layout: counts a cycle after the load, slot bounds a cycle later, window and
  // iteration length in the cycle after that
  logic [Slots-1:0][BEAT_W:0] slot_beats_d;
  logic [Slots-1:0][BEAT_W:0] slot_beats_q;
  logic layout_q;
  logic length_q;
  logic [Slots-1:0][15:0] slot_mechs_d;
  logic [Slots-1:0][BEATS_PER_SLICE-1:0] slot_continued_d;
  logic [Slots-1:0][BEATS_PER_SLICE-1:0] slot_continued_q;
  logic [Slots-1:0][RowW:0] slot_end_d;
  logic [Slots-1:0][RowW:0] slot_end_q;
  logic [Slots-1:0][RowW:0] slot_start_q;
  logic [Slots-1:0][15:0] slot_mechs_q;
  logic [Slots-1:0][ALPHA_W-1:0] slot_alpha_q;
  logic [RowW:0] window_beats_q;
  logic [RowW:0] iteration_last_q;

  // slot registers widened to every slot number, so that no read leaves them
  logic [SlotSpan-1:0][RowW:0] slot_start;
  logic [SlotSpan-1:0][15:0] slot_mechs;
  logic [SlotSpan-1:0][ALPHA_W-1:0] slot_alpha;
  logic [SlotSpan-1:0][BEATS_PER_SLICE-1:0] slot_continued;

  always_comb begin
    slot_start = '0;
    slot_mechs = '0;
    slot_alpha = '0;
    slot_continued = '0;
    for (int s = 0; s < Slots; s++) begin
      slot_start[s] = slot_start_q[s];
      slot_mechs[s] = slot_mechs_q[s];
      slot_alpha[s] = slot_alpha_q[s];
      slot_continued[s] = slot_continued_q[s];
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      if (32'(s) < 32'(window_rounds_q)) begin
        slot_beats_d[s] = phase_beats_q[tags_q[s].profile][tags_q[s].phase];
        slot_mechs_d[s] = phase_mechs_q[tags_q[s].profile][tags_q[s].phase];
        slot_continued_d[s] = phase_continued_q[tags_q[s].profile][tags_q[s].phase];
      end else begin
        slot_beats_d[s] = '0;
        slot_mechs_d[s] = '0;
        slot_continued_d[s] = '0;
      end
      if (32'(tags_q[s].phase) >= Phases) begin
        slot_beats_d[s] = '0;
        slot_mechs_d[s] = '0;
        slot_continued_d[s] = '0;
      end
    end
  end

  always_comb begin
    logic [RowW:0] running;
    running = '0;
    for (int s = 0; s < Slots; s++) begin
      running = running + (RowW + 1)'(slot_beats_q[s]);
      slot_end_d[s] = running;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q   <= 1'b0;
      layout_q <= 1'b0;
      length_q <= 1'b0;
    end else begin
      load_q   <= load_i;
      layout_q <= load_q;
      length_q <= layout_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_q) begin
      for (int s = 0; s < Slots; s++) begin
        slot_beats_q[s] <= slot_beats_d[s];
        slot_mechs_q[s] <= slot_mechs_d[s];
        slot_continued_q[s] <= slot_continued_d[s];
        slot_alpha_q[s] <= slot_header_q[tags_q[s].profile].alpha;
      end
    end
    if (layout_q) begin
      for (int s = 0; s < Slots; s++) begin
        slot_end_q[s]   <= slot_end_d[s];
        slot_start_q[s] <= slot_end_d[s] - (RowW + 1)'(slot_beats_q[s]);
      end
      window_beats_q <= slot_end_d[Slots-1];
    end
    if (length_q) begin
      iteration_last_q <= ((window_beats_q > (RowW + 1)'(PIPE_DEPTH))
          ? window_beats_q : (RowW + 1)'(PIPE_DEPTH)) - 1'b1;
    end
  end

  assign slot_mechs_o = slot_mechs[MaxSlots-1:0];

  // Everything from the slot counter to the lane outputs is the issue side and runs on
  // issue_clk_i. The tables, the job's layout and the prior reads stay on clk_i, so that
  // table writes and a job's load and initialisation need no issue clock.

  // slot counter of the running iteration and the restart legs
  localparam int unsigned LegW = $clog2(RESTART_LEGS);

  fbp_leg_t [RESTART_LEGS-1:0] legs;
  logic resume_q;
  logic running_q;
  logic bubble_q;
  logic [RowW:0] position_q;
  logic parity_q;
  logic leg_first_q;
  logic [LegW-1:0] leg_q;
  iter_t leg_left_q;
  logic legs_done_q;
  logic wrap;
  logic [LegW-1:0] next_leg;
  logic switch_leg;

  // leg 0 has no header entry and reads as zero
  assign legs = {slot_header_q[tags_q[0].profile].legs, fbp_leg_t'('0)};
  assign wrap = running_q && position_q == iteration_last_q;
  assign next_leg = leg_q + 1'b1;
  assign switch_leg = !legs_done_q && leg_left_q == iter_t'(1) && leg_q != LegW'(RESTART_LEGS - 1)
      && legs[next_leg].iterations != '0;

  // the resume comes a cycle ahead from a register of the control and is registered again here
  always_ff @(posedge issue_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q <= 1'b0;
    end else begin
      resume_q <= resume_i;
    end
  end

  always_ff @(posedge issue_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      bubble_q    <= 1'b0;
      position_q  <= '0;
      parity_q    <= 1'b0;
      leg_first_q <= 1'b0;
      leg_q       <= '0;
      leg_left_q  <= '0;
      legs_done_q <= 1'b0;
    end else if (stop_i) begin
      running_q <= 1'b0;
      bubble_q  <= 1'b0;
    end else if (start_i) begin
      running_q   <= 1'b1;
      position_q  <= '0;
      parity_q    <= 1'b0;
      leg_first_q <= 1'b1;
      leg_q       <= '0;
      leg_left_q  <= (guaranteed_i == '0) ? iter_t'(1) : guaranteed_i;
      legs_done_q <= 1'b0;
    end else if (resume_q) begin
      running_q   <= 1'b1;
      position_q  <= '0;
      leg_first_q <= 1'b1;
    end else if (bubble_q) begin
      bubble_q <= 1'b0;
    end else if (running_q) begin
      if (wrap) begin
        position_q  <= '0;
        parity_q    <= !parity_q;
        leg_first_q <= 1'b0;
        if (switch_leg) begin
          running_q  <= 1'b0;
          bubble_q   <= 1'b1;
          leg_q      <= next_leg;
          leg_left_q <= legs[next_leg].iterations;
        end else if (leg_left_q == iter_t'(1)) begin
          legs_done_q <= 1'b1;
        end else if (!legs_done_q) begin
          leg_left_q <= leg_left_q - 1'b1;
        end
      end else begin
        position_q <= position_q + 1'b1;
      end
    end
  end

  // gamma leaves a register, and the banks need it only a slot switch later
  logic [GAMMA_W-1:0] gamma_q;

  always_ff @(posedge issue_clk_i) begin
    gamma_q <= legs[leg_q].gamma;
  end

  assign gamma_o = gamma_q;

  // Beat read of the position, registered a cycle ahead from the two positions the counter
  // can take next (zero or one step on), so that the 64 beat RAMs see no slot search.
  localparam int unsigned Steps = 2;

  logic [Steps-1:0][RowW:0] step_position;
  logic [Steps-1:0][SlotW-1:0] step_slot;
  logic [Steps-1:0][BeatAddrW-1:0] step_addr;
  logic [Steps-1:0] step_in_window;
  logic read_restart;
  logic read_advance;
  logic [SlotW-1:0] read_slot_q;
  logic [BeatAddrW-1:0] read_addr_q;
  logic read_in_window_q;

  assign step_position[0] = '0;
  assign step_position[1] = position_q + 1'b1;

  always_comb begin
    for (int c = 0; c < Steps; c++) begin
      logic [SlotW:0] count;
      logic [BEAT_W-1:0] index;
      count = '0;
      for (int s = 0; s < Slots; s++) begin
        if (slot_end_q[s] <= step_position[c]) begin
          count = count + 1'b1;
        end
      end
      step_slot[c] = count[SlotW-1:0];
      index = BEAT_W'(step_position[c] - slot_start[step_slot[c]]);
      step_addr[c] = {tags_q[step_slot[c]].profile, tags_q[step_slot[c]].phase, index};
      step_in_window[c] = step_position[c] < window_beats_q;
    end
  end

  // the same priority as the slot counter
  assign read_restart = !stop_i && (start_i || resume_q || (!bubble_q && wrap));
  assign read_advance = !stop_i && !start_i && !resume_q && !bubble_q && running_q && !wrap;

  always_ff @(posedge issue_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q      <= '0;
      read_addr_q      <= '0;
      read_in_window_q <= 1'b0;
    end else if (read_restart) begin
      read_slot_q      <= step_slot[0];
      read_addr_q      <= step_addr[0];
      read_in_window_q <= step_in_window[0];
    end else if (read_advance) begin
      read_slot_q      <= step_slot[1];
      read_addr_q      <= step_addr[1];
      read_in_window_q <= step_in_window[1];
    end
  end

  // A stop does not gate the RAM read, to keep it off the enable pins. The beat it reads
  // leaves the walker invalid. The beat RAMs read on clk_i, so while the issue clock is
  // stopped they go on reading with the enable it left, and nothing takes their output.
  logic issue_beat;
  logic issue_slot_valid;

  assign issue_beat = running_q && !stop_i && read_in_window_q;
  assign issue_slot_valid = (running_q || bubble_q) && !stop_i;
  assign beat_read = running_q && read_in_window_q;
  assign beat_read_addr = read_addr_q;

  typedef struct packed {
    logic             slot_valid;
    logic             beat_valid;
    logic [SlotW-1:0] slot;
    logic [RowW-1:0]  row;
    logic             iter_start;
    logic             parity;
    logic             leg_first;
    logic             leg_end;
    logic             continued;
  } issue_t;

  issue_t issue_q;

  // The continued flag of the beat being read comes from the slot's own flags and the slot
  // counter, because the read address register already drives every beat RAM.
  localparam int unsigned BeatSlots = 1 << BEAT_W;

  logic [BEAT_W-1:0] issue_index;
  logic [BeatSlots-1:0] issue_continued;

  assign issue_index = BEAT_W'(position_q - slot_start[read_slot_q]);
  assign issue_continued = BeatSlots'(slot_continued[read_slot_q]);

  always_ff @(posedge issue_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      issue_q.slot_valid <= issue_slot_valid;
      issue_q.beat_valid <= issue_beat;
      issue_q.slot <= read_slot_q;
      issue_q.row <= position_q[RowW-1:0];
      issue_q.iter_start <= position_q == '0;
      issue_q.parity <= parity_q;
      issue_q.leg_first <= leg_first_q;
      issue_q.leg_end <= bubble_q;
      issue_q.continued <= issue_beat && issue_continued[issue_index];
    end
  end

  // What a lane needs of its target slot depends only on its lookback, so it is formed
  // for every lookback with the issue and picked by the lane's own field.
  logic [Lookbacks-1:0] back_before_q;
  logic [Lookbacks-1:0] back_start_q;
  logic [Lookbacks-1:0] back_swap_q;
  logic [Lookbacks-1:0][15:0] back_mechs_q;

  always_ff @(posedge issue_clk_i) begin
    for (int k = 0; k < Lookbacks; k++) begin
      back_before_q[k] <= 32'(k) > 32'(read_slot_q);
      back_start_q[k]  <= LOOKBACK_W'(k) > tags_q[read_slot_q].since_start;
      back_swap_q[k]   <= LOOKBACK_W'(k) > tags_q[read_slot_q].since_swap;
      back_mechs_q[k]  <= slot_mechs[read_slot_q-SlotW'(k)];
    end
  end

  // lane classes, keys and quotients
  // the detector bits of a slot are widened to every value of a lane's detector field,
  // so that no read leaves them
  localparam int unsigned DetSlots = 1 << DET_W;

  logic [DetSlots-1:0] slot_syndrome;
  logic [DetSlots-1:0] slot_enable;

  // the slot's detector bits are registered with the beat read, beside issue_q.slot
  logic [DETS_PER_ROUND-1:0] slot_syndrome_q;
  logic [DETS_PER_ROUND-1:0] slot_enable_q;

  always_ff @(posedge issue_clk_i) begin
    slot_syndrome_q <= syndrome_i[DETS_PER_ROUND*read_slot_q+:DETS_PER_ROUND];
    slot_enable_q   <= enable_i[DETS_PER_ROUND*read_slot_q+:DETS_PER_ROUND];
  end

  assign slot_syndrome = DetSlots'(slot_syndrome_q);
  assign slot_enable   = DetSlots'(slot_enable_q);

  logic [Lanes-1:0] lane_valid_d;
  logic [Lanes-1:0] lane_first_d;
  logic [Lanes-1:0] lane_active_d;
  logic [Lanes-1:0] lane_history_d;
  logic [Lanes-1:0] lane_syndrome_d;
  logic [Lanes-1:0] lane_enable_d;
  logic [Lanes-1:0][BankW-1:0] lane_key_d;
  logic [Lanes-1:0][QuotientW-1:0] lane_quotient_d;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_store_t lane;
      logic before_window;
      logic masked;
      logic det_ok;
      lane = beat_lanes[l];
      before_window = back_before_q[lane.back];
      masked = back_start_q[lane.back]
          || (back_swap_q[lane.back] && !lane.keep)
          || 32'(lane.mech) >= Mechs
          || (!before_window && 16'(lane.mech) >= back_mechs_q[lane.back]);
      det_ok = 32'(lane.det) < DETS_PER_ROUND;
      lane_valid_d[l] = issue_q.beat_valid && lane.valid;
      lane_first_d[l] = lane.first;
      lane_active_d[l] = lane_valid_d[l] && !masked && !before_window;
      lane_history_d[l] = lane_valid_d[l] && !masked && before_window;
      lane_enable_d[l] = det_ok && lane.first && slot_enable[lane.det];
      lane_syndrome_d[l] = lane_enable_d[l] && slot_syndrome[lane.det];
      lane_key_d[l] = lane.key;
      lane_quotient_d[l] = lane.quotient;
    end
  end

  always_ff @(posedge issue_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_o <= 1'b0;
      beat_valid_o <= 1'b0;
      beat_continued_o <= 1'b0;
    end else begin
      slot_valid_o <= issue_q.slot_valid && !stop_i;
      beat_valid_o <= issue_q.beat_valid && !stop_i;
      beat_continued_o <= issue_q.continued && !stop_i;
    end
  end

  always_ff @(posedge issue_clk_i) begin
    beat_row_o <= issue_q.row;
    beat_alpha_o <= slot_alpha[issue_q.slot];
    beat_iter_start_o <= issue_q.iter_start;
    beat_parity_o <= issue_q.parity;
    beat_leg_first_o <= issue_q.leg_first;
    beat_leg_end_o <= issue_q.leg_end;
    beat_slot_o <= issue_q.slot;
    lane_valid_o <= lane_valid_d;
    lane_first_o <= lane_first_d;
    lane_active_o <= lane_active_d;
    lane_history_o <= lane_history_d;
    lane_syndrome_o <= lane_syndrome_d;
    lane_enable_o <= lane_enable_d;
    lane_key_o <= lane_key_d;
    lane_quotient_o <= lane_quotient_d;
  end

`ifndef SYNTHESIS
  initial begin
    if (CFG.window_rounds > MAX_WINDOW || CFG.window_rounds < 2) begin
      $fatal(1, "fbp_graph_walker: window length out of range");
    end
    if (Lanes > LANES || Lanes > Banks || Lanes % LANES_PER_WORD != 0) begin
      $fatal(1, "fbp_graph_walker: lane count out of range");
    end
  end

  logic slot_beats_ok;

  always_comb begin
    slot_beats_ok = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (slot_beats_q[s] > (BEAT_W + 1)'(BEATS_PER_SLICE)) slot_beats_ok = 1'b0;
    end
  end

  slot_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> slot_beats_ok);
  window_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q |-> window_beats_q <= (RowW + 1)'(WindowBeats));
  // every lane that reaches the banks carries k and q of mech - 289 back, with the key
  // below the banks and the quotient between the history rows and the top of a slot
  logic [Lanes-1:0] lane_layout_ok;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      lane_store_t lane;
      /* verilator lint_on UNUSEDSIGNAL */
      int quotient;
      lane = beat_lanes[l];
      quotient = int'($signed(lane.quotient));
      lane_layout_ok[l] = !(lane_active_d[l] || lane_history_d[l])
          || (32'(lane.key) < Banks
          && int'(lane.key) + int'(Banks) * quotient
             == int'(lane.mech) - int'(SLOT_STRIDE) * int'(lane.back)
          && quotient >= -int'(history_entries(Banks))
          && quotient <= int'((Mechs - 1) / Banks));
    end
  end

  lane_layout_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &lane_layout_ok);
  // lane layout of the profile: lane 0 starts a check unless the beat before was continued,
  // and a continued beat is full and followed by the next beat of its slice
  lane_zero_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_valid_d[0] && !(beat_valid_o && beat_continued_o) |-> lane_first_d[0]);
  lane_zero_joined_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_q.beat_valid && beat_valid_o && beat_continued_o |-> lane_valid_d[0] && !lane_first_d[0]);
  // the lanes a joined beat takes over belong to the detector of the continued check
  /* verilator lint_off UNUSEDSIGNAL */
  lane_store_t top_lane;
  lane_store_t bottom_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DET_W-1:0] top_det_q;

  assign top_lane = beat_lanes[Lanes-1];
  assign bottom_lane = beat_lanes[0];

  always_ff @(posedge issue_clk_i) begin
    top_det_q <= top_lane.det;
  end

  lane_zero_det_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_q.beat_valid && beat_valid_o && beat_continued_o |-> bottom_lane.det == top_det_q);
  continued_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_q.continued |-> &lane_valid_d);
  continued_followed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_q.continued |=> issue_q.beat_valid || $past(
      stop_i
  ));
  // the registered beat read follows the slot counter
  logic [SlotW:0] position_slots;

  always_comb begin
    position_slots = '0;
    for (int s = 0; s < Slots; s++) begin
      if (slot_end_q[s] <= position_q) begin
        position_slots = position_slots + 1'b1;
      end
    end
  end

  slot_detectors_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_q.beat_valid |->
      slot_syndrome_q == syndrome_i[DETS_PER_ROUND*issue_q.slot+:DETS_PER_ROUND]
      && slot_enable_q == enable_i[DETS_PER_ROUND*issue_q.slot+:DETS_PER_ROUND]);
  read_follows_position_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q |-> read_slot_q == position_slots[SlotW-1:0]
      && read_in_window_q == (position_q < window_beats_q)
      && read_addr_q[BEAT_W-1:0] == BEAT_W'(position_q - slot_start[read_slot_q]));
  // the first prior read of a job is that of slot 0 and comes with the load
  load_first_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> prior_read_i && prior_slot_i == '0);
  prior_phase_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prior_read_q && 32'(prior_addr[PHASE_W-1:0]) >= Phases |-> init_mechs_o == '0);
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q && !bubble_q);
  layout_before_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !load_i && !load_q && !layout_q && !length_q);
  // the registered beat read holds only while the layout and the tags stay put
  layout_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i || load_q || layout_q || length_q |-> !running_q && !bubble_q);
`endif

endmodule
