`timescale 1ns / 1ps

module tb_osd;
  import fbp_pkg::*;

  localparam fbp_cfg_t CFG = FBP_DEFAULT_CFG;
  localparam int PostW = CFG.msg_width + 2;
  localparam int RankW = OSD_RANK_W;
  localparam int M = OSD_CANDIDATES;
  localparam int R = OSD_ROWS;
  localparam int Entries = BANK_ENTRIES;
  localparam int EntryW = ENTRY_W;
  localparam int Mechs = Entries * BANKS;
  localparam int MaxBeats = MAX_WINDOW_BEATS;
  localparam int PoolSize = MaxBeats * LANES;
  localparam int Saturation = (1 << (CFG.msg_width + 1)) - 1;
  localparam int Never = 32'h7fff_ffff;
  localparam int PassLimit = 4000;
  localparam int ErrorLimit = 40;

  // lane kinds of a check
  localparam int Active = 0;
  localparam int History = 1;
  localparam int Masked = 2;

  // targets of an active edge
  localparam int AnyCandidate = 0;
  localparam int KeptCandidate = 1;
  localparam int DroppedCandidate = 2;

  // posterior patterns
  localparam int Uniform = 0;
  localparam int Narrow = 1;
  localparam int AllEqual = 2;
  localparam int BothEnds = 3;
  localparam int AllLow = 4;
  localparam int AllHigh = 5;

  // syndrome patterns
  localparam int ZeroSyndrome = 0;
  localparam int Consistent = 1;
  localparam int RandomSyndrome = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                                         start;
  logic                                         revoke;
  window_t                                      window_rounds;
  logic             [MAX_WINDOW-1:0][     15:0] slot_mechs;
  logic                                         busy;
  logic                                         row_read;
  logic             [    EntryW-1:0]            row_entry;
  logic                                         row_valid;
  logic             [     BANKS-1:0][PostW-1:0] row_value;
  logic             [     BANKS-1:0]            row_keep;
  logic                                         rank_write;
  logic             [    EntryW-1:0]            rank_entry;
  logic             [     BANKS-1:0][RankW-1:0] rank;
  logic             [     BANKS-1:0]            rank_keep;
  logic                                         gather_start;
  logic                                         gather_valid;
  logic                                         gather_last;
  logic                                         gather_continued;
  logic                                         gather_ready;
  logic             [     LANES-1:0]            lane_valid;
  logic             [     LANES-1:0]            lane_first;
  logic             [     LANES-1:0]            lane_active;
  logic             [     LANES-1:0]            lane_history;
  logic             [     LANES-1:0]            lane_syndrome;
  logic             [     LANES-1:0]            lane_enable;
  logic             [     LANES-1:0][RankW-1:0] lane_rank;
  logic             [     LANES-1:0]            lane_keep;
  logic             [     LANES-1:0]            lane_decision;
  logic                                         decision_write;
  logic             [    EntryW-1:0]            decision_entry;
  logic             [     BANKS-1:0]            decision;
  logic                                         done;
  fbp_osd_outcome_e                             outcome;
  logic             [ OSD_ROW_W-1:0]            rows;
  logic             [           7:0]            kept;

  fbp_osd #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_i           (start),
      .revoke_i          (revoke),
      .window_rounds_i   (window_rounds),
      .slot_mechs_i      (slot_mechs),
      .busy_o            (busy),
      .row_read_o        (row_read),
      .row_entry_o       (row_entry),
      .row_valid_i       (row_valid),
      .row_value_i       (row_value),
      .row_keep_i        (row_keep),
      .rank_write_o      (rank_write),
      .rank_entry_o      (rank_entry),
      .rank_o            (rank),
      .rank_keep_o       (rank_keep),
      .gather_start_o    (gather_start),
      .gather_valid_i    (gather_valid),
      .gather_last_i     (gather_last),
      .gather_continued_i(gather_continued),
      .gather_ready_o    (gather_ready),
      .lane_valid_i      (lane_valid),
      .lane_first_i      (lane_first),
      .lane_active_i     (lane_active),
      .lane_history_i    (lane_history),
      .lane_syndrome_i   (lane_syndrome),
      .lane_enable_i     (lane_enable),
      .lane_rank_i       (lane_rank),
      .lane_keep_i       (lane_keep),
      .lane_decision_i   (lane_decision),
      .decision_write_o  (decision_write),
      .decision_entry_o  (decision_entry),
      .decision_o        (decision),
      .done_o            (done),
      .outcome_o         (outcome),
      .rows_o            (rows),
      .kept_o            (kept)
  );

  // random numbers
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(rng_state >> 33);
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  function automatic logic chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // case under test
  string case_name;
  int window;
  int mech_count[MAX_WINDOW];
  int posterior[Mechs];
  logic initial_keep[Mechs];
  int read_latency;
  int walker_delay;
  int beat_gap[MaxBeats];
  logic noisy_lanes;
  logic keep_high_bits;
  int load_id;

  int check_count;
  int check_lane[PoolSize];
  int check_length[PoolSize];
  logic check_enable[PoolSize];
  logic check_syndrome[PoolSize];
  int lane_kind[PoolSize];
  int lane_target[PoolSize];
  int pool_used;
  logic solution[Mechs];

  int beat_count;
  logic [LANES-1:0] beat_valid[MaxBeats];
  logic [LANES-1:0] beat_first[MaxBeats];
  logic [LANES-1:0] beat_active[MaxBeats];
  logic [LANES-1:0] beat_history[MaxBeats];
  logic [LANES-1:0] beat_syndrome[MaxBeats];
  logic [LANES-1:0] beat_enable[MaxBeats];
  logic [LANES-1:0] beat_decision[MaxBeats];
  logic [LANES-1:0] beat_fill_keep[MaxBeats];
  logic [LANES-1:0][RankW-1:0] beat_fill_rank[MaxBeats];
  int beat_mech[MaxBeats][LANES];
  logic beat_continued[MaxBeats];

  // expected result
  int rank_of[Mechs];
  int order[M];
  int candidate_count;
  int kept_count;
  int row_count;
  logic [M:0] system_row[R];
  fbp_osd_outcome_e expected_outcome;
  logic expected_decision[Mechs];

  int errors;
  logic verbose;
  int dump;
  int cases;
  int outcome_seen[4];
  int worst_latency[MAX_WINDOW+1];
  int revokes;
  int resets;

  // failures
  function automatic void fail(string message);
    errors++;
    if (errors <= ErrorLimit) $display("ERROR %s: %s", case_name, message);
  endfunction

  function automatic logic is_candidate(int g);
    int slot;
    int index;
    slot  = g / int'(SLOT_STRIDE);
    index = g % int'(SLOT_STRIDE);
    return slot < window && index < mech_count[slot];
  endfunction

  // banks
  logic [PostW-1:0] bank_value[Entries][BANKS];
  logic bank_keep[Entries][BANKS];
  int bank_load_seen;
  int bank_errors;
  logic [2:0] read_pending;
  logic [EntryW-1:0] read_pending_entry[3];

  always @(posedge clk) begin
    if (load_id != bank_load_seen) begin
      bank_load_seen = load_id;
      for (int e = 0; e < Entries; e++)
      for (int b = 0; b < BANKS; b++) begin
        bank_value[e][b] = PostW'(posterior[e*BANKS+b]);
        bank_keep[e][b]  = initial_keep[e*BANKS+b];
      end
    end

    // read pipeline
    if (!rst_n) begin
      read_pending = '0;
      row_valid <= 1'b0;
    end else begin
      read_pending = {read_pending[1:0], row_read};
      read_pending_entry[2] = read_pending_entry[1];
      read_pending_entry[1] = read_pending_entry[0];
      read_pending_entry[0] = row_entry;
      if (row_read && int'(row_entry) >= Entries) begin
        bank_errors++;
        $display("ERROR bank: read of entry %0d, the banks hold %0d", row_entry, Entries);
      end
      row_valid <= read_pending[read_latency-1];
      if (read_pending[read_latency-1] && int'(read_pending_entry[read_latency-1]) < Entries)
        for (int b = 0; b < BANKS; b++) begin
          row_value[b] <= bank_value[read_pending_entry[read_latency-1]][b];
          row_keep[b]  <= bank_keep[read_pending_entry[read_latency-1]][b];
        end
      else begin
        row_value <= '0;
        row_keep  <= '0;
      end
    end

    // A write lands after the read of the same edge. Only the low bits of a ranked entry are
    // defined, so some cases leave the posterior's high bits in place.
    if (rst_n && rank_write && int'(rank_entry) < Entries)
      for (int b = 0; b < BANKS; b++) begin
        if (keep_high_bits) bank_value[rank_entry][b][RankW-1:0] = rank[b];
        else bank_value[rank_entry][b] = PostW'(rank[b]);
        bank_keep[rank_entry][b] = rank_keep[b];
      end
  end

  // walker
  logic walking;
  int   walk_next;
  int   walk_wait;
  int   walk_errors;
  int   beats_taken;
  int   beats_presented_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking = 1'b0;
      gather_valid <= 1'b0;
      gather_last <= 1'b0;
      gather_continued <= 1'b0;
    end else begin
      logic taken;
      taken = gather_valid && gather_ready;
      if (taken) beats_taken++;
      if (gather_start) begin
        if (walking) begin
          walk_errors++;
          $display("ERROR walker: gathering requested again before the last beat");
        end
        walking = 1'b1;
        walk_next = 0;
        walk_wait = walker_delay - 1;
        beats_taken = 0;
        beats_presented_at = Never;
      end

      if (revoke) begin
        walking = 1'b0;
        gather_valid <= 1'b0;
      end else if (walking && (!gather_valid || taken)) begin
        if (walk_wait > 0) begin
          walk_wait--;
          gather_valid <= 1'b0;
        end else if (walk_next < beat_count) begin
          gather_valid <= 1'b1;
          gather_last <= walk_next == beat_count - 1;
          gather_continued <= beat_continued[walk_next];
          lane_valid <= beat_valid[walk_next];
          lane_first <= beat_first[walk_next];
          lane_active <= beat_active[walk_next];
          lane_history <= beat_history[walk_next];
          lane_syndrome <= beat_syndrome[walk_next];
          lane_enable <= beat_enable[walk_next];
          lane_decision <= beat_decision[walk_next];
          for (int l = 0; l < LANES; l++) begin
            if (beat_valid[walk_next][l] && beat_active[walk_next][l]) begin
              int g;
              g = beat_mech[walk_next][l];
              lane_rank[l] <= bank_value[g/BANKS][g%BANKS][RankW-1:0];
              lane_keep[l] <= bank_keep[g/BANKS][g%BANKS];
            end else begin
              lane_rank[l] <= beat_fill_rank[walk_next][l];
              lane_keep[l] <= beat_fill_keep[walk_next][l];
            end
          end
          if (beats_presented_at == Never) beats_presented_at = cycle;
          walk_wait = beat_gap[walk_next];
          walk_next++;
        end else begin
          walking = 1'b0;
          gather_valid <= 1'b0;
        end
      end
    end
  end

  // monitor
  int cycle;
  int monitor_errors;
  logic expect_busy;
  int start_cycle;
  int done_cycle;
  int revoke_cycle;
  int gather_start_cycle;
  int gather_starts;
  int first_rank_cycle;
  int last_rank_cycle;
  int first_decision_cycle;
  int last_decision_cycle;
  int last_beat_cycle;
  int dones;
  int rank_write_count[Entries];
  int ranking_read_count[Entries];
  int decision_read_count[Entries];
  int decision_write_count[Entries];
  int stray_writes;
  logic [BANKS-1:0][RankW-1:0] written_rank[Entries];
  logic [BANKS-1:0] written_keep[Entries];
  logic [BANKS-1:0] written_decision[Entries];
  fbp_osd_outcome_e done_outcome;
  logic [OSD_ROW_W-1:0] done_rows;
  logic [7:0] done_kept;
  logic outcome_held;
  logic outcome_reported;
  logic counts_held;

  function automatic void monitor_fail(string message);
    monitor_errors++;
    if (monitor_errors <= ErrorLimit) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_busy = 1'b0;
      outcome_held = 1'b0;
      outcome_reported = 1'b0;
      counts_held = 1'b0;
    end else begin
      // quiet while idle
      if (!expect_busy && (rank_write || decision_write || gather_start || done))
        monitor_fail($sformatf(
                     "idle since cycle %0d, yet rank %b decision %b gather %b done %b",
                     revoke_cycle == Never ? done_cycle : revoke_cycle,
                     rank_write,
                     decision_write,
                     gather_start,
                     done
                     ));
      if (busy !== expect_busy)
        monitor_fail($sformatf("busy_o %b, expected %b", busy, expect_busy));

      // held results
      if (outcome_held && outcome !== done_outcome && !done && !outcome_reported) begin
        outcome_reported = 1'b1;
        monitor_fail(
            $sformatf(
            "outcome_o changed from %s to %s before done_o", done_outcome.name(), outcome.name()));
      end
      if (counts_held && (rows !== done_rows || kept !== done_kept))
        monitor_fail($sformatf(
                     "rows_o %0d kept_o %0d changed from %0d and %0d before a start",
                     rows,
                     kept,
                     done_rows,
                     done_kept
                     ));

      // pass events
      if (expect_busy && rank_write) begin
        if (int'(rank_entry) < Entries) begin
          rank_write_count[rank_entry]++;
          written_rank[rank_entry] = rank;
          written_keep[rank_entry] = rank_keep;
        end else stray_writes++;
        if (first_rank_cycle == Never) first_rank_cycle = cycle;
        last_rank_cycle = cycle;
      end
      if (expect_busy && decision_write) begin
        if (int'(decision_entry) < Entries) begin
          decision_write_count[decision_entry]++;
          written_decision[decision_entry] = decision;
        end else stray_writes++;
        if (first_decision_cycle == Never) first_decision_cycle = cycle;
        last_decision_cycle = cycle;
      end
      if (expect_busy && gather_start) begin
        gather_starts++;
        if (gather_start_cycle == Never) gather_start_cycle = cycle;
      end
      if (gather_valid && gather_ready && gather_last) last_beat_cycle = cycle;
      if (expect_busy && row_read && int'(row_entry) < Entries) begin
        if (gather_start_cycle == Never) ranking_read_count[row_entry]++;
        else decision_read_count[row_entry]++;
      end

      if (expect_busy && done) begin
        dones++;
        done_cycle = cycle;
        done_outcome = outcome;
        done_rows = rows;
        done_kept = kept;
        outcome_held = 1'b1;
        counts_held = 1'b1;
      end

      // busy state for the next cycle
      if (start && !expect_busy) begin
        expect_busy = 1'b1;
        counts_held = 1'b0;
        outcome_reported = 1'b0;
        start_cycle = cycle;
        done_cycle = Never;
        revoke_cycle = Never;
        gather_start_cycle = Never;
        gather_starts = 0;
        first_rank_cycle = Never;
        last_rank_cycle = Never;
        first_decision_cycle = Never;
        last_decision_cycle = Never;
        last_beat_cycle = Never;
        dones = 0;
        stray_writes = 0;
        for (int e = 0; e < Entries; e++) begin
          rank_write_count[e] = 0;
          ranking_read_count[e] = 0;
          decision_read_count[e] = 0;
          decision_write_count[e] = 0;
        end
      end else if (expect_busy && revoke) begin
        expect_busy  = 1'b0;
        revoke_cycle = cycle;
      end else if (expect_busy && done) begin
        expect_busy = 1'b0;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // outputs in reset
  int reset_errors;

  always @(posedge clk) begin
    if (!rst_n && (busy || rank_write || decision_write || gather_start || done || row_read)) begin
      reset_errors++;
      $display("ERROR cycle %0d: an output is high during reset", cycle);
    end
  end

  // ranking by counting, lowest posterior then lowest index first
  function automatic void rank_window();
    int count [2*Saturation+1];
    int next  [2*Saturation+1];
    int total;
    for (int v = 0; v <= 2 * Saturation; v++) count[v] = 0;
    for (int g = 0; g < Mechs; g++) if (is_candidate(g)) count[posterior[g]+Saturation]++;
    total = 0;
    for (int v = 0; v <= 2 * Saturation; v++) begin
      next[v] = total;
      total += count[v];
    end
    candidate_count = total;
    kept_count = total < M ? total : M;
    for (int g = 0; g < Mechs; g++) begin
      rank_of[g] = -1;
      if (is_candidate(g)) begin
        int position;
        position = next[posterior[g]+Saturation]++;
        if (position < M) begin
          rank_of[g] = position;
          order[position] = g;
        end
      end
    end
  endfunction

  // rows, outcome and decision of the placed checks
  function automatic void solve_system();
    logic unreached;
    logic pivoted[R];
    int pivot_of[M];
    logic unspanned;

    row_count = 0;
    unreached = 1'b0;
    for (int c = 0; c < check_count; c++) begin
      logic [M-1:0] bits;
      logic reached;
      logic folded;
      if (!check_enable[c]) continue;
      bits = '0;
      reached = 1'b0;
      folded = check_syndrome[c];
      for (int i = check_lane[c]; i < check_lane[c] + check_length[c]; i++) begin
        if (lane_kind[i] == Active && rank_of[lane_target[i]] >= 0) begin
          bits[rank_of[lane_target[i]]] ^= 1'b1;
          reached = 1'b1;
        end
        if (lane_kind[i] == History) folded ^= lane_target[i][0];
      end
      if (!reached) begin
        unreached |= folded;
        continue;
      end
      if (row_count < R) system_row[row_count] = {folded, bits};
      row_count++;
    end

    for (int g = 0; g < Mechs; g++) expected_decision[g] = 1'b0;
    if (unreached) begin
      expected_outcome = OSD_UNREACHED;
      return;
    end
    if (row_count > R) begin
      expected_outcome = OSD_ROWS_OVER;
      return;
    end

    // gauss-jordan, first eligible row as pivot
    for (int r = 0; r < row_count; r++) pivoted[r] = 1'b0;
    for (int k = 0; k < kept_count; k++) begin
      pivot_of[k] = -1;
      for (int r = 0; r < row_count; r++)
      if (!pivoted[r] && system_row[r][k]) begin
        pivot_of[k] = r;
        break;
      end
      if (pivot_of[k] < 0) continue;
      pivoted[pivot_of[k]] = 1'b1;
      for (int r = 0; r < row_count; r++)
      if (r != pivot_of[k] && system_row[r][k]) system_row[r] ^= system_row[pivot_of[k]];
    end
    unspanned = 1'b0;
    for (int r = 0; r < row_count; r++) if (!pivoted[r] && system_row[r][M]) unspanned = 1'b1;
    if (unspanned) begin
      expected_outcome = OSD_UNSPANNED;
      return;
    end
    expected_outcome = OSD_FOUND;
    for (int k = 0; k < kept_count; k++)
    if (pivot_of[k] >= 0) expected_decision[order[k]] = system_row[pivot_of[k]][M];
  endfunction

  // case building
  function automatic void new_window(int rounds, int low, int high);
    window = rounds;
    for (int t = 0; t < MAX_WINDOW; t++)
    mech_count[t] = t < rounds ? range(low, high) : range(0, 288);
    check_count = 0;
    pool_used = 0;
    read_latency = range(1, 2);
    walker_delay = chance(20) ? range(int'(PIPE_DEPTH) - 2, int'(PIPE_DEPTH) + 3) : range(1, 8);
    noisy_lanes = chance(50);
    keep_high_bits = chance(50);
    for (int b = 0; b < MaxBeats; b++) beat_gap[b] = chance(20) ? range(1, 3) : 0;
  endfunction

  // slowest sources within the timing bound
  function automatic void timed_case();
    read_latency = int'(OSD_READ_LATENCY);
    walker_delay = int'(PIPE_DEPTH);
    for (int b = 0; b < MaxBeats; b++) beat_gap[b] = 0;
  endfunction

  function automatic void fill_posteriors(int pattern);
    int level;
    level = range(-Saturation, Saturation);
    for (int g = 0; g < Mechs; g++) begin
      initial_keep[g] = chance(50);
      if (!is_candidate(g)) begin
        posterior[g] = chance(30) ? -Saturation : range(-Saturation, Saturation);
        continue;
      end
      case (pattern)
        Narrow:   posterior[g] = range(-2, 2);
        AllEqual: posterior[g] = level;
        BothEnds: posterior[g] = chance(50) ? -Saturation : Saturation;
        AllLow:   posterior[g] = -Saturation;
        AllHigh:  posterior[g] = Saturation;
        default:  posterior[g] = range(-Saturation, Saturation);
      endcase
    end
    rank_window();
  endfunction

  function automatic int pick(int target);
    int g;
    if (target == KeptCandidate || (target == DroppedCandidate && candidate_count <= M))
      return order[range(0, kept_count-1)];
    forever begin
      g = range(0, window * int'(SLOT_STRIDE) - 1);
      if (!is_candidate(g)) continue;
      if (target == DroppedCandidate && rank_of[g] >= 0) continue;
      return g;
    end
  endfunction

  function automatic void open_check(logic enable);
    check_lane[check_count] = pool_used;
    check_length[check_count] = 0;
    check_enable[check_count] = enable;
    check_syndrome[check_count] = 1'b0;
    check_count++;
  endfunction

  function automatic void add_lane(int kind, int target);
    lane_kind[pool_used]   = kind;
    lane_target[pool_used] = kind == Active ? target : (kind == History ? range(0, 1) : 0);
    pool_used++;
    check_length[check_count-1]++;
  endfunction

  // edges go to distinct mechanisms, as the keys of a beat must differ
  function automatic void add_edges(int count, int target);
    for (int i = 0; i < count; i++) begin
      int   g;
      logic repeated;
      do begin
        g = pick(target);
        repeated = 1'b0;
        for (int j = check_lane[check_count-1]; j < pool_used; j++)
        if (lane_kind[j] == Active && lane_target[j] == g) repeated = 1'b1;
      end while (repeated);
      add_lane(Active, g);
    end
  endfunction

  // a check of one to twelve lanes with some history and masked lanes
  function automatic void random_check(int target, int enable_percent);
    int length;
    length = chance(70) ? range(2, 4) : range(1, 12);
    open_check(chance(enable_percent));
    for (int i = 0; i < length; i++) begin
      int draw;
      draw = range(0, 99);
      if (draw < 12) add_lane(History, 0);
      else if (draw < 20) add_lane(Masked, 0);
      else add_edges(1, target);
    end
  endfunction

  // folded syndromes, then the raw syndrome at the first lane that folds into them
  function automatic void set_syndromes(int pattern, int density, logic last = 1'b0);
    for (int g = 0; g < Mechs; g++) solution[g] = 1'b0;
    for (int k = 0; k < kept_count; k++) solution[order[k]] = chance(density);
    if (last) solution[order[kept_count-1]] = 1'b1;
    for (int c = 0; c < check_count; c++) begin
      logic folded;
      logic history;
      folded  = 1'b0;
      history = 1'b0;
      for (int i = check_lane[c]; i < check_lane[c] + check_length[c]; i++) begin
        if (lane_kind[i] == Active) folded ^= solution[lane_target[i]];
        if (lane_kind[i] == History) history ^= lane_target[i][0];
      end
      if (pattern == ZeroSyndrome) folded = 1'b0;
      if (pattern == RandomSyndrome) folded = chance(50);
      check_syndrome[c] = folded ^ history;
    end
  endfunction

  function automatic void put_lane(int beat, int lane, int index, logic first, int check);
    beat_valid[beat][lane]   = 1'b1;
    beat_first[beat][lane]   = first;
    beat_active[beat][lane]  = lane_kind[index] == Active;
    beat_history[beat][lane] = lane_kind[index] == History;
    if (lane_kind[index] == Active) beat_mech[beat][lane] = lane_target[index];
    if (lane_kind[index] == History) beat_decision[beat][lane] = lane_target[index][0];
    if (first) begin
      beat_syndrome[beat][lane] = check_syndrome[check];
      beat_enable[beat][lane]   = check_enable[check];
    end
  endfunction

  function automatic void clear_beat(int beat);
    for (int l = 0; l < LANES; l++) begin
      beat_valid[beat][l] = 1'b0;
      beat_first[beat][l] = noisy_lanes && chance(10);
      beat_active[beat][l] = noisy_lanes && chance(30);
      beat_history[beat][l] = noisy_lanes && chance(10);
      beat_syndrome[beat][l] = chance(50);
      beat_enable[beat][l] = chance(50);
      beat_decision[beat][l] = chance(50);
      beat_fill_keep[beat][l] = chance(50);
      beat_fill_rank[beat][l] = RankW'(range(0, M - 1));
      beat_mech[beat][l] = 0;
    end
    beat_continued[beat] = 1'b0;
  endfunction

  // checks into beats in window order, returning the number left out
  function automatic int place_checks(int split_percent, int gap_percent);
    int   beat;
    int   lane;
    int   limit;
    logic gapped;
    limit  = int'(BEATS_PER_SLICE) * window;
    beat   = 0;
    lane   = 0;
    gapped = 1'b0;
    clear_beat(0);
    for (int c = 0; c < check_count; c++) begin
      int length;
      length = check_length[c];
      if (lane > 0 && lane + length + 1 <= LANES && chance(gap_percent)) begin
        lane += 1;
        gapped = 1'b1;
      end
      // a continued beat must be full, so a beat with a gap never splits a check
      if (lane + length > LANES) begin
        if (lane < LANES && !gapped && beat + 1 < limit && chance(split_percent)) begin
          for (int i = 0; i < length; i++) begin
            if (lane == LANES) begin
              beat_continued[beat] = 1'b1;
              beat++;
              clear_beat(beat);
              lane = 0;
            end
            put_lane(beat, lane, check_lane[c] + i, i == 0, c);
            lane++;
          end
          continue;
        end
        if (beat + 1 >= limit) begin
          int left;
          left = check_count - c;
          check_count = c;
          beat_count = beat + 1;
          return left;
        end
        beat++;
        clear_beat(beat);
        lane   = 0;
        gapped = 1'b0;
      end
      for (int i = 0; i < length; i++) put_lane(beat, lane + i, check_lane[c] + i, i == 0, c);
      lane += length;
    end
    beat_count = beat + 1;
    return 0;
  endfunction

  function automatic int reaching_check();
    forever begin
      int c;
      c = range(0, check_count - 1);
      for (int i = check_lane[c]; i < check_lane[c] + check_length[c]; i++)
      if (lane_kind[i] == Active && rank_of[lane_target[i]] >= 0) return c;
    end
  endfunction

  function automatic int ranking_limit();
    return
        int'((OSD_COUNT_SPLIT + OSD_RANK_SPLIT) * bank_entries(window, BANKS) + OSD_RANK_LATENCY);
  endfunction

  function automatic logic gapless();
    for (int b = 0; b < beat_count; b++) if (beat_gap[b] != 0) return 1'b0;
    return walker_delay <= int'(PIPE_DEPTH) && read_latency <= int'(OSD_READ_LATENCY);
  endfunction

  // passes
  task automatic load_and_start();
    solve_system();
    load_id++;
    window_rounds = window_t'(window);
    for (int t = 0; t < MAX_WINDOW; t++) slot_mechs[t] = 16'(mech_count[t]);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic wait_end();
    int waited;
    waited = 0;
    while (expect_busy && waited < PassLimit) begin
      @(negedge clk);
      waited++;
    end
    if (expect_busy) begin
      fail($sformatf("no done_o within %0d cycles of the start", PassLimit));
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  task automatic check_pass(logic timed);
    int latency;
    int limit;
    int entries;
    if (dones != 1) begin
      fail($sformatf("%0d done_o pulses", dones));
      return;
    end
    cases++;
    latency = done_cycle - start_cycle;
    if (dump != 0) dump_case();
    if (verbose) begin
      int ones;
      ones = 0;
      for (int g = 0; g < Mechs; g++) ones += int'(expected_decision[g]);
      $display(
          "%s: W=%0d start %0d done %0d (%0d cycles), %s, %0d rows, %0d kept, %0d beats, %0d ones",
          case_name, window, start_cycle, done_cycle, latency, expected_outcome.name(), row_count,
          kept_count, beat_count, ones);
    end
    limit = int'(osd_time(window));
    if (timed && latency > worst_latency[window]) worst_latency[window] = latency;
    if (timed && latency > limit)
      fail($sformatf(
           "done_o %0d cycles after start_i at W = %0d, T_OSD(W) is %0d", latency, window, limit));
    if (gather_start_cycle - start_cycle > ranking_limit())
      fail($sformatf(
           "gather_start_o %0d cycles after start_i, the ranking may take %0d",
           gather_start_cycle - start_cycle,
           ranking_limit()
           ));

    // outcome and counts
    outcome_seen[int'(expected_outcome)]++;
    if (done_outcome !== expected_outcome)
      fail($sformatf(
           "outcome %s, expected %s (%0d rows, %0d kept)",
           done_outcome.name(),
           expected_outcome.name(),
           row_count,
           kept_count
           ));
    if (int'(done_rows) != (row_count > R ? R + 1 : row_count))
      fail($sformatf("rows_o %0d, expected %0d", done_rows, row_count > R ? R + 1 : row_count));
    if (int'(done_kept) != kept_count)
      fail($sformatf("kept_o %0d, expected %0d", done_kept, kept_count));
    if (gather_starts != 1) fail($sformatf("%0d gathering requests", gather_starts));
    if (beats_taken != beat_count)
      fail($sformatf("%0d beats taken of %0d", beats_taken, beat_count));
    if (stray_writes != 0) fail($sformatf("%0d writes to entries past the banks", stray_writes));
    if (last_rank_cycle != Never && last_rank_cycle >= beats_presented_at)
      fail($sformatf(
           "rank write in cycle %0d, after the first beat in cycle %0d",
           last_rank_cycle,
           beats_presented_at
           ));

    // row reads, one in each ranking pass and one for a decision
    entries = int'(bank_entries(window, BANKS));
    for (int e = 0; e < Entries; e++) begin
      int ranking_reads;
      int decision_reads;
      ranking_reads  = e < entries ? 2 : 0;
      decision_reads = e < entries && expected_outcome == OSD_FOUND ? 1 : 0;
      if (ranking_read_count[e] != ranking_reads || decision_read_count[e] != decision_reads)
        fail($sformatf(
             "entry %0d read %0d times in the ranking and %0d after it, expected %0d and %0d",
             e,
             ranking_read_count[e],
             decision_read_count[e],
             ranking_reads,
             decision_reads
             ));
    end

    // ranks
    for (int e = 0; e < Entries; e++) begin
      int wrong;
      wrong = 0;
      if (e >= entries) begin
        if (rank_write_count[e] != 0) fail($sformatf("rank write to entry %0d past E(W)", e));
        continue;
      end
      if (rank_write_count[e] != 1) begin
        fail($sformatf("entry %0d: %0d rank writes", e, rank_write_count[e]));
        continue;
      end
      for (int b = 0; b < BANKS; b++) begin
        int g;
        logic keep_expected;
        logic [RankW-1:0] rank_expected;
        g = e * BANKS + b;
        keep_expected = rank_of[g] >= 0;
        rank_expected = keep_expected ? RankW'(rank_of[g]) : '0;
        if (written_keep[e][b] !== keep_expected || written_rank[e][b] !== rank_expected) begin
          if (wrong == 0)
            fail($sformatf(
                 "entry %0d bank %0d (slot %0d index %0d): rank %0d keep %b, expected %0d %b",
                 e,
                 b,
                 g / int'(SLOT_STRIDE),
                 g % int'(SLOT_STRIDE),
                 written_rank[e][b],
                 written_keep[e][b],
                 rank_expected,
                 keep_expected
                 ));
          wrong++;
        end
      end
      if (wrong > 1) fail($sformatf("entry %0d: %0d wrong ranks in all", e, wrong));
    end

    // decision, only for a solution
    for (int e = 0; e < Entries; e++) begin
      if (expected_outcome != OSD_FOUND || e >= entries) begin
        if (decision_write_count[e] != 0)
          fail($sformatf("decision write to entry %0d with outcome %s", e, expected_outcome.name()
               ));
        continue;
      end
      if (decision_write_count[e] != 1) begin
        fail($sformatf("entry %0d: %0d decision writes", e, decision_write_count[e]));
        continue;
      end
      for (int b = 0; b < BANKS; b++)
      if (written_decision[e][b] !== expected_decision[e*BANKS+b]) begin
        fail($sformatf(
             "entry %0d bank %0d: decision %b, expected %b",
             e,
             b,
             written_decision[e][b],
             expected_decision[e*BANKS+b]
             ));
        break;
      end
    end
    if (last_decision_cycle != Never && last_decision_cycle >= done_cycle)
      fail($sformatf("decision write in cycle %0d, done_o in %0d", last_decision_cycle, done_cycle
           ));
  endtask

  // the system and the expected result, for a replay through the reference model
  function automatic void dump_case();
    $fwrite(dump, "case %s\nwindow %0d", case_name, window);
    for (int t = 0; t < MAX_WINDOW; t++) $fwrite(dump, " %0d", mech_count[t]);
    $fwrite(dump, "\nposterior");
    for (int g = 0; g < Mechs; g++) $fwrite(dump, " %0d", posterior[g]);
    $fwrite(dump, "\n");
    for (int c = 0; c < check_count; c++) begin
      $fwrite(dump, "check %0d %0d", check_enable[c], check_syndrome[c]);
      for (int i = check_lane[c]; i < check_lane[c] + check_length[c]; i++)
      if (lane_kind[i] == Active) $fwrite(dump, " a%0d", lane_target[i]);
      else if (lane_kind[i] == History) $fwrite(dump, " h%0d", lane_target[i]);
      $fwrite(dump, "\n");
    end
    $fwrite(dump, "expect %s %0d %0d", expected_outcome.name(), row_count > R ? R + 1 : row_count,
            kept_count);
    for (int g = 0; g < Mechs; g++) if (expected_decision[g]) $fwrite(dump, " %0d", g);
    $fwrite(dump, "\n");
  endfunction

  // one pass from the start in this cycle to its check
  task automatic run(string name, logic timed);
    case_name = name;
    load_and_start();
    wait_end();
    check_pass(timed);
  endtask

  // case families
  function automatic void random_system(int rounds, int syndrome_pattern, int flip_percent);
    int checks;
    new_window(rounds, chance(20) ? 1 : 200, 288);
    fill_posteriors(range(0, 9) < 7 ? Uniform : range(Narrow, AllHigh));
    checks = range(rounds * 40, rounds * 160);
    for (int c = 0; c < checks; c++) random_check(chance(10) ? KeptCandidate : AnyCandidate, 92);
    set_syndromes(syndrome_pattern, range(5, 40));
    void'(place_checks(30, 10));
    if (syndrome_pattern == Consistent && chance(flip_percent)) begin
      int flipped;
      flipped = reaching_check();
      check_syndrome[flipped] = !check_syndrome[flipped];
      void'(place_checks(30, 10));
    end
  endfunction

  // a fixed number of rows in every beat up to R, which holds the beats longest at 8k + 1
  function automatic void worst_system(int rounds, int per_beat);
    int reaching;
    new_window(rounds, 280, 288);
    timed_case();
    noisy_lanes = 1'b1;
    fill_posteriors(Uniform);
    reaching = 0;
    for (int beat = 0; beat < int'(BEATS_PER_SLICE) * rounds; beat++) begin
      int lane;
      lane = 0;
      for (int c = 0; c < per_beat && reaching < R; c++) begin
        open_check(1'b1);
        add_edges(1, KeptCandidate);
        if (3 * per_beat <= LANES) begin
          add_edges(1, KeptCandidate);
          add_edges(1, AnyCandidate);
        end
        lane += check_length[check_count-1];
        reaching++;
      end
      while (lane < LANES) begin
        int length;
        length = range(1, 4);
        if (length > LANES - lane) length = LANES - lane;
        open_check(1'b1);
        if (candidate_count > M) add_edges(length, DroppedCandidate);
        else for (int i = 0; i < length; i++) add_lane(Masked, 0);
        lane += length;
      end
    end
    set_syndromes(Consistent, 50, 1'b1);
    if (place_checks(0, 0) != 0) fail("worst case: checks left out of the window");
  endfunction

  // reaching rows among checks that reach no kept candidate
  function automatic void counted_rows(int reaching, int syndrome_pattern);
    new_window(range(3, 8), 250, 288);
    fill_posteriors(Uniform);
    for (int c = 0; c < reaching; c++) begin
      open_check(1'b1);
      add_edges(1, KeptCandidate);
      if (chance(50)) add_edges(range(1, 3), DroppedCandidate);
      if (chance(10)) add_lane(History, 0);
      if (chance(30)) begin
        open_check(1'b1);
        add_edges(range(1, 4), DroppedCandidate);
      end
      if (chance(10)) begin
        open_check(1'b0);
        add_edges(range(1, 3), KeptCandidate);
      end
    end
    set_syndromes(syndrome_pattern, 40);
    if (place_checks(30, 5) != 0) fail("row count case: checks left out of the window");
  endfunction

  // revokes at cycles spread over the steps of a pass, the last one in the cycle of done_o
  task automatic revoke_sweep(string name, logic every);
    int offsets[$];
    int steps[$];
    int reference_done;
    case_name = {name, " reference"};
    load_and_start();
    wait_end();
    check_pass(1'b0);
    if (done_cycle == Never) return;
    reference_done = done_cycle - start_cycle;
    steps.push_back(start_cycle + 1);
    steps.push_back(start_cycle + 2);
    steps.push_back(first_rank_cycle);
    steps.push_back(last_rank_cycle);
    steps.push_back(gather_start_cycle);
    steps.push_back(gather_start_cycle + 1);
    steps.push_back(beats_presented_at);
    steps.push_back(beats_presented_at + (last_beat_cycle - beats_presented_at) / 2);
    steps.push_back(last_beat_cycle);
    steps.push_back(last_beat_cycle + 1);
    steps.push_back(first_decision_cycle);
    steps.push_back(last_decision_cycle);
    steps.push_back(done_cycle - 1);
    steps.push_back(done_cycle);
    steps.push_back(start_cycle + range(1, reference_done));
    if (every) begin
      steps.delete();
      for (int offset = 1; offset <= reference_done; offset++)
      steps.push_back(start_cycle + offset);
    end
    foreach (steps[i])
      if (steps[i] != Never && steps[i] - start_cycle > 0 && steps[i] - start_cycle <= reference_done)
        offsets.push_back(steps[i] - start_cycle);
    foreach (offsets[i]) begin
      case_name = $sformatf("%s revoke %0d of %0d", name, offsets[i], reference_done);
      load_and_start();
      repeat (offsets[i] - 1) @(negedge clk);
      revoke = 1'b1;
      @(negedge clk);
      revoke = 1'b0;
      revokes++;

      // a revoke in the cycle of done_o comes after a whole pass
      if (offsets[i] == reference_done) check_pass(1'b0);
      else begin
        wait_end();
        if (dones != 0) fail($sformatf("done_o after a revoke at %0d", offsets[i]));
      end

      // every other restart comes in the cycle after the revoke, with its rows still in flight
      if (i % 2 == 1) repeat (int'(OSD_READ_LATENCY) + 2) @(negedge clk);
    end
  endtask

  // reset in the middle of a pass and a start in the first cycle after it
  task automatic reset_and_restart(string name, int offset);
    case_name = {name, " before reset"};
    load_and_start();
    repeat (offset - 1) @(negedge clk);
    #0.5 rst_n = 1'b0;
    repeat (range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
    resets++;
    run({name, " after reset"}, 1'b1);
  endtask

  // starts while busy, one of them in the cycle of done_o
  task automatic ignored_starts(string name);
    int reference;
    run({name, " reference"}, 1'b1);
    reference = done_cycle - start_cycle;
    case_name = name;
    load_and_start();
    repeat (range(1, reference - 2)) @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (cycle < start_cycle + reference) @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_end();
    check_pass(1'b1);
    if (expect_busy) fail("a start in the cycle of done_o began a pass");
  endtask

  initial begin
    int seed;
    int family;
    int scale;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'(seed) * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
    scale = 1;
    verbose = $test$plusargs("verbose");
    dump = 0;
    begin
      string dump_name;
      if ($value$plusargs("dump=%s", dump_name)) dump = $fopen(dump_name, "w");
    end
    void'($value$plusargs("scale=%d", scale));
    errors = 0;
    cases = 0;
    revokes = 0;
    resets = 0;
    load_id = 0;
    bank_load_seen = -1;
    bank_errors = 0;
    walk_errors = 0;
    monitor_errors = 0;
    reset_errors = 0;
    cycle = 0;
    beats_taken = 0;
    beats_presented_at = Never;
    done_cycle = Never;
    revoke_cycle = Never;
    for (int w = 0; w <= MAX_WINDOW; w++) worst_latency[w] = 0;
    for (int o = 0; o < 4; o++) outcome_seen[o] = 0;
    start = 1'b0;
    revoke = 1'b0;
    window_rounds = window_t'(2);
    slot_mechs = '0;
    new_window(2, 1, 1);
    fill_posteriors(Uniform);
    // a falling edge at time 0.5 resets the flops before the first clock edge
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // the longest pass of every window length
    for (int w = 2; w <= int'(MAX_WINDOW); w++) begin
      int per_beat;
      worst_system(w, 9);
      run($sformatf("worst W=%0d, 9 rows a beat", w), 1'b1);
      per_beat = 8 * range(2, 15) + 1;
      worst_system(w, per_beat);
      run($sformatf("worst W=%0d, %0d rows a beat", w, per_beat), 1'b1);
    end

    // candidate counts at and around M
    for (int extra = -1; extra <= 1; extra++) begin
      new_window(2, 1, 1);
      mech_count[0] = M / 2;
      mech_count[1] = M / 2 + extra;
      fill_posteriors(chance(50) ? Uniform : Narrow);
      for (int c = 0; c < 150; c++) random_check(AnyCandidate, 95);
      set_syndromes(Consistent, 30);
      void'(place_checks(30, 10));
      run($sformatf("%0d candidates", M + extra), 1'b0);
    end
    new_window(2, 20, 40);
    fill_posteriors(Uniform);
    for (int c = 0; c < 60; c++) random_check(AnyCandidate, 90);
    set_syndromes(Consistent, 50);
    void'(place_checks(30, 10));
    run("few candidates", 1'b0);

    // row counts at and around R
    counted_rows(R, Consistent);
    run("R rows", 1'b0);
    counted_rows(R, RandomSyndrome);
    run("R rows, random syndrome", 1'b0);
    counted_rows(R + 1, Consistent);
    run("R + 1 rows", 1'b0);
    counted_rows(R + 40, ZeroSyndrome);
    run("R + 40 rows", 1'b0);

    // ties
    for (int pattern = AllEqual; pattern <= AllHigh; pattern++) begin
      new_window(range(2, 8), 200, 288);
      fill_posteriors(pattern);
      for (int c = 0; c < 300; c++) random_check(chance(40) ? KeptCandidate : AnyCandidate, 92);
      set_syndromes(Consistent, 20);
      void'(place_checks(30, 10));
      run($sformatf("posterior pattern %0d", pattern), 1'b1);
    end

    // zero folded syndrome
    new_window(range(2, 8), 200, 288);
    fill_posteriors(Uniform);
    for (int c = 0; c < 600; c++) random_check(AnyCandidate, 90);
    set_syndromes(ZeroSyndrome, 0);
    void'(place_checks(40, 10));
    run("zero syndrome", 1'b1);

    // a syndrome check that reaches no kept candidate
    for (int variant = 0; variant < 4; variant++) begin
      counted_rows(variant == 2 ? R + 5 : 200, Consistent);
      open_check(variant != 3);
      if (variant == 0) begin
        add_lane(Masked, 0);
        add_lane(History, 0);
      end else add_edges(range(1, 3), DroppedCandidate);
      check_syndrome[check_count-1] = 1'b1;
      for (int i = check_lane[check_count-1]; i < pool_used; i++)
      if (lane_kind[i] == History) check_syndrome[check_count-1] ^= lane_target[i][0];
      if (place_checks(30, 5) != 0) fail("unreached case: checks left out of the window");
      run($sformatf("unreached variant %0d", variant), 1'b0);
    end

    // a split check whose two edges to one kept candidate cancel
    for (int variant = 0; variant < 2; variant++) begin
      new_window(3, 250, 288);
      fill_posteriors(Uniform);
      for (int c = 0; c < 42; c++) begin
        open_check(1'b1);
        add_edges(3, DroppedCandidate);
      end
      open_check(1'b1);
      begin
        int twice;
        twice = pick(KeptCandidate);
        add_edges(1, DroppedCandidate);
        add_lane(Active, twice);
        add_lane(Active, twice);
        add_edges(1, DroppedCandidate);
      end
      for (int c = 0; c < 30; c++) random_check(KeptCandidate, 100);
      set_syndromes(Consistent, 30);
      check_syndrome[42] = variant[0];
      void'(place_checks(100, 0));
      if (!beat_continued[0]) fail("cancel case: the check is not split");
      run($sformatf("cancelling edges, syndrome %0d", variant), 1'b0);
    end

    // rank-deficient systems, copies of checks
    for (int variant = 0; variant < 2; variant++) begin
      int originals;
      new_window(range(2, 8), 200, 288);
      fill_posteriors(Uniform);
      originals = range(20, 100);
      for (int c = 0; c < originals; c++) random_check(KeptCandidate, 100);
      for (int c = 0; c < originals; c++) begin
        int source;
        source = range(0, originals - 1);
        open_check(1'b1);
        for (int i = 0; i < check_length[source]; i++) begin
          lane_kind[pool_used]   = lane_kind[check_lane[source]+i];
          lane_target[pool_used] = lane_target[check_lane[source]+i];
          pool_used++;
          check_length[check_count-1]++;
        end
      end
      set_syndromes(variant == 0 ? Consistent : RandomSyndrome, 30);
      void'(place_checks(30, 10));
      run($sformatf("rank-deficient, variant %0d", variant), 1'b0);
    end

    // a revoke in every cycle of one pass, then at the step boundaries of others
    random_system(2, Consistent, 0);
    timed_case();
    revoke_sweep("revoke sweep", 1'b1);
    for (int i = 0; i < 2 * scale; i++) begin
      random_system(range(2, 8), i == 0 ? Consistent : RandomSyndrome, 0);
      timed_case();
      revoke_sweep($sformatf("revoke steps %0d", i), 1'b0);
    end
    for (int i = 0; i < 4 * scale; i++) begin
      random_system(range(2, 8), Consistent, 30);
      reset_and_restart($sformatf("reset %0d", i), range(2, int'(osd_time(window))));
    end

    // random systems
    for (int i = 0; i < 100 * scale; i++) begin
      family = range(0, 9);
      random_system(range(2, 8),
                    family < 7 ? Consistent : (family < 9 ? RandomSyndrome : ZeroSyndrome), 30);
      if (chance(10)) begin
        revoke = 1'b1;
        @(negedge clk);
        revoke = 1'b0;
      end
      run($sformatf("random %0d", i), gapless());
    end

    $display("seed %0d: %0d passes checked, %0d revoked, %0d resets", seed, cases, revokes, resets);
    $display("outcomes: %0d found, %0d unreached, %0d rows over, %0d unspanned", outcome_seen[0],
             outcome_seen[1], outcome_seen[2], outcome_seen[3]);
    for (int w = 2; w <= int'(MAX_WINDOW); w++)
    $display(
        "W=%0d: longest timed pass %0d cycles, T_OSD(W) %0d", w, worst_latency[w], osd_time(w)
    );

    // last, because the unit may stop the run on a start while busy
    random_system(range(2, 8), Consistent, 0);
    timed_case();
    ignored_starts("ignored starts");

    @(negedge clk);
    errors += monitor_errors + bank_errors + walk_errors + reset_errors;
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_osd");
    $finish;
  end

endmodule
