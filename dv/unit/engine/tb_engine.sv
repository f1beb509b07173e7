module tb_engine #(
    parameter int unsigned MSG_WIDTH = 6
);

  import fbp_pkg::*;

  localparam fbp_cfg_t Cfg = '{
      patches: 8,
      window_rounds: 8,
      engines: 4,
      msg_width: MSG_WIDTH,
      job_stages: 4,
      table_stages: 4,
      result_stages: 4
  };
  localparam int unsigned EngineId = 2;
  localparam int MsgMax = (1 << (MSG_WIDTH - 1)) - 1;
  localparam int PostMax = (1 << (MSG_WIDTH + 1)) - 1;
  localparam int Depth = PIPE_DEPTH;
  localparam int Mechs = MECHS_PER_ROUND;
  localparam int Dets = DETS_PER_ROUND;
  localparam longint unsigned WatchdogCycles = 64'd20_000_000;

  logic clk;
  logic rst_n;

  logic job_valid;
  logic job_ready;
  fbp_job_flit_t job_flit;
  logic table_valid;
  logic table_ready;
  fbp_table_flit_t table_flit;
  logic fence_ack;
  fbp_sched_to_engine_t sched_to_engine;
  fbp_engine_to_sched_t engine_to_sched;
  logic result_valid;
  logic result_ready;
  fbp_result_flit_t result_flit;

  fbp_engine #(
      .CFG      (Cfg),
      .ENGINE_ID(EngineId)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_flit_i    (job_flit),
      .table_valid_i (table_valid),
      .table_ready_o (table_ready),
      .table_flit_i  (table_flit),
      .fence_ack_o   (fence_ack),
      .sched_i       (sched_to_engine),
      .sched_o       (engine_to_sched),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_flit_o (result_flit)
  );

  // clock and watchdog
  longint unsigned cycle;
  bit progress;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (progress && cycle % 1000 == 0) begin
      $display("cycle %0d", cycle);
      $fflush();
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // job watchdog, counted from the job's last flit without the cycles in which the result port
  // holds an offered flit, so that a deliberate hold cannot fire it; the longest job allowed
  // (63 iterations of 56 beats, three leg switches, the drain and the unload ahead) takes about
  // 4,400 cycles
  localparam longint unsigned JobCycles = 6000;
  longint unsigned counted_cycles;
  longint unsigned job_last_flit[$];
  int jobs_received;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_last_flit.delete();
    end else begin
      if (!(result_valid && !result_ready)) counted_cycles++;
      if (job_valid && job_ready && job_flit.last) begin
        job_last_flit.push_back(counted_cycles);
        jobs_received++;
      end
      if (result_valid && result_ready && result_flit.last && job_last_flit.size() != 0) begin
        void'(job_last_flit.pop_front());
      end
      if (job_last_flit.size() != 0 && counted_cycles - job_last_flit[0] > JobCycles) begin
        $fatal(1, "job watchdog: no result %0d cycles after the last flit of job %0d (cycle %0d)",
               JobCycles, jobs_received - job_last_flit.size() + 1, cycle);
      end
    end
  end

  // random numbers, xorshift on the test seed
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // profile image held by the testbench
  int prof_phases[PROFILES];
  int prof_alpha[PROFILES];
  int prof_leg_iterations[PROFILES][RESTART_LEGS];
  int prof_leg_gamma[PROFILES][RESTART_LEGS];
  int ph_mechs[PROFILES][PHASES];
  int ph_dets[PROFILES][PHASES];
  int ph_beats[PROFILES][PHASES];
  bit ph_continued[PROFILES][PHASES][IMAGE_BEATS];
  int ln_mech[PROFILES][PHASES][IMAGE_BEATS][LANES];
  int ln_back[PROFILES][PHASES][IMAGE_BEATS][LANES];
  int ln_det[PROFILES][PHASES][IMAGE_BEATS][LANES];
  bit ln_first[PROFILES][PHASES][IMAGE_BEATS][LANES];
  bit ln_keep[PROFILES][PHASES][IMAGE_BEATS][LANES];
  bit ln_valid[PROFILES][PHASES][IMAGE_BEATS][LANES];
  int prior[PROFILES][PHASES][Mechs];
  bit tables_reset;

  // One check of at most 12 lanes, every valid lane of a beat with its own key
  // (mech - 289 back) mod 160, so in its own bank whatever slot the beat lands in. A full beat
  // can pass its last check on to lane 0 of the next beat of the phase.
  localparam int CheckLanes = 12;
  localparam int Banks = 160;
  bit unique_dets;
  int split_percent;

  function automatic void make_phase(int p, int f, int fill_percent);
    int det_order [Dets];
    int next_det;
    int carry;
    int carry_det;
    ph_mechs[p][f] = chance(20) ? range(60, 288) : range(250, 288);
    ph_dets[p][f] = chance(20) ? range(20, 96) : 96;
    ph_beats[p][f] = chance(30) ? range(1, BEATS_PER_SLICE) :
        range(BEATS_PER_SLICE - 2, BEATS_PER_SLICE);
    for (int m = 0; m < Mechs; m++) begin
      prior[p][f][m] = chance(10) ? range(0, 3) : range(0, 31);
    end
    for (int d = 0; d < Dets; d++) det_order[d] = d;
    for (int d = ph_dets[p][f] - 1; d > 0; d--) begin
      int other;
      int swap;
      other = range(0, d);
      swap = det_order[d];
      det_order[d] = det_order[other];
      det_order[other] = swap;
    end
    next_det = 0;
    carry = 0;
    carry_det = 0;
    for (int b = 0; b < BEATS_PER_SLICE; b++) begin
      bit used[Banks];
      bit want_split;
      int lanes;
      int lane;
      int last_first;
      for (int k = 0; k < Banks; k++) used[k] = 0;
      for (int l = 0; l < LANES; l++) begin
        ln_valid[p][f][b][l] = 0;
        ln_first[p][f][b][l] = 0;
        ln_keep[p][f][b][l] = 0;
        ln_mech[p][f][b][l] = 0;
        ln_back[p][f][b][l] = 0;
        ln_det[p][f][b][l] = 0;
      end
      ph_continued[p][f][b] = 0;
      want_split = b + 1 < ph_beats[p][f] && chance(split_percent);
      lanes = (fill_percent * LANES) / 100;
      lanes = range(lanes / 2, lanes);
      if (lanes < 1) lanes = 1;
      if (want_split) lanes = LANES;
      if (lanes < carry) lanes = carry;
      lane = 0;
      last_first = 0;
      while (lane < lanes) begin
        int size;
        int det;
        bit continues;
        continues = lane == 0 && carry > 0;
        size = chance(15) ? 1 : range(2, CheckLanes);
        if (continues) begin
          size = carry;
          det  = carry_det;
        end else if (next_det < ph_dets[p][f]) begin
          det = det_order[next_det];
          next_det++;
        end else if (unique_dets) begin
          break;
        end else begin
          det = range(0, ph_dets[p][f] - 1);
        end
        if (want_split && !continues && lanes - lane < CheckLanes) size = lanes - lane;
        if (lane + size > lanes) size = lanes - lane;
        if (!continues) last_first = lane;
        for (int k = 0; k < size; k++) begin
          int back;
          int key;
          int base;
          back = chance(50) ? 0 : range(0, 6);
          do begin
            key = range(0, Banks - 1);
          end while (used[key]);
          used[key] = 1;
          base = (key + SLOT_STRIDE * back) % Banks;
          ln_mech[p][f][b][lane+k] = (base + Banks < Mechs && chance(50)) ? base + Banks : base;
          ln_back[p][f][b][lane+k]  = back;
          ln_det[p][f][b][lane+k]   = det;
          ln_first[p][f][b][lane+k] = (k == 0) && !continues;
          ln_keep[p][f][b][lane+k]  = chance(50);
          ln_valid[p][f][b][lane+k] = 1;
        end
        lane = lane + size;
      end
      carry = 0;
      if (want_split && lane == LANES && LANES - last_first < CheckLanes) begin
        ph_continued[p][f][b] = 1;
        carry = range(1, CheckLanes - (LANES - last_first));
        carry_det = ln_det[p][f][b][last_first];
      end
    end
  endfunction

  function automatic void make_profile(int p, int fill_percent);
    prof_phases[p] = range(1, PHASES);
    prof_alpha[p]  = chance(20) ? range(0, 15) : range(10, 15);
    for (int f = 0; f < PHASES; f++) begin
      make_phase(p, f, fill_percent);
    end
  endfunction

  // table port driver
  task automatic send_table(fbp_table_kind_e kind, int p, int f, int index, logic [63:0] data);
    table_flit.kind = kind;
    table_flit.profile = profile_t'(p);
    table_flit.phase = phase_t'(f);
    table_flit.index = TABLE_INDEX_W'(index);
    table_flit.data = data;
    table_valid = 1'b1;
    do @(negedge clk); while (!table_ready);
    @(posedge clk);
    #1;
    table_valid = 1'b0;
  endtask

  function automatic logic [31:0] lane_word(int p, int f, int b, int l);
    fbp_lane_t lane;
    lane = '0;
    lane.mech = MECH_W'(ln_mech[p][f][b][l]);
    lane.back = LOOKBACK_W'(ln_back[p][f][b][l]);
    lane.first = ln_first[p][f][b][l];
    lane.keep = ln_keep[p][f][b][l];
    lane.valid = ln_valid[p][f][b][l];
    lane.det = DET_W'(ln_det[p][f][b][l]);
    return lane;
  endfunction

  task automatic send_slot_header(int p);
    fbp_slot_header_t slot_header;
    slot_header = '0;
    slot_header.phases = 4'(prof_phases[p]);
    slot_header.alpha = ALPHA_W'(prof_alpha[p]);
    for (int k = 1; k < RESTART_LEGS; k++) begin
      slot_header.legs[k].iterations = ITER_W'(prof_leg_iterations[p][k]);
      slot_header.legs[k].gamma = GAMMA_W'(prof_leg_gamma[p][k]);
    end
    send_table(TABLE_SLOT_HEADER, p, 7, 0, 64'(slot_header));
  endtask

  task automatic load_profile(int p);
    send_slot_header(p);
    for (int f = 0; f < PHASES; f++) begin
      fbp_phase_header_t header;
      header = '0;
      header.checks = 16'(ph_dets[p][f]);
      header.detectors = 16'(ph_dets[p][f]);
      header.mechanisms = 16'(ph_mechs[p][f]);
      header.beats = 8'(ph_beats[p][f]);
      for (int b = 0; b < BEATS_PER_SLICE; b++) header.continued[b] = ph_continued[p][f][b];
      send_table(TABLE_PHASE_HEADER, p, f, 0, 64'(header));
      for (int b = 0; b < ph_beats[p][f]; b++) begin
        for (int w = 0; w < LANES / 2; w++) begin
          send_table(TABLE_BEATS, p, f, 64 * b + w, {
                     lane_word(p, f, b, 2 * w + 1), lane_word(p, f, b, 2 * w)});
        end
      end
      for (int w = 0; w < PRIOR_WORDS; w++) begin
        logic [63:0] word;
        word = '0;
        for (int k = 0; k < PRIORS_PER_WORD; k++) begin
          word[5*k+:5] = 5'(prior[p][f][12*w+k]);
        end
        send_table(TABLE_PRIORS, p, f, w, word);
      end
    end
    send_table(TABLE_FENCE, p, 7, 0, '0);
  endtask

  // jobs
  class job_c;
    int w;
    int n;
    bit final_job;
    int patch;
    int epoch;
    int window_start;
    int deadline;
    int guaranteed;
    int extras;
    bit grants_on_start;
    bit revoke_test;
    bit revoked_expected;
    int revoke_pulses;
    int profile[MAX_WINDOW];
    int phase[MAX_WINDOW];
    int since_start[MAX_WINDOW];
    int since_swap[MAX_WINDOW];
    bit syndrome[MAX_WINDOW*Dets];
    bit enable[MAX_WINDOW*Dets];
    bit history[HISTORY_ROUNDS*Mechs];
    bit decision[MAX_WINDOW*Mechs];
    int iterations;
    bit converged;
  endclass

  job_c expected[$];

  // layout of a slot, zero after a reset of the replica
  function automatic int slot_mechs(job_c job, int s);
    if (tables_reset) return 0;
    return ph_mechs[job.profile[s]][job.phase[s]];
  endfunction

  function automatic int slot_beats(job_c job, int s);
    if (tables_reset) return 0;
    return ph_beats[job.profile[s]][job.phase[s]];
  endfunction

  function automatic int sat(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // behavioural decoder, slot by slot as the decoding algorithm states it
  function automatic void model_decode(job_c job);
    int beat_slot[MAX_WINDOW_BEATS];
    int beat_index[MAX_WINDOW_BEATS];
    int total;
    int length;
    int post[MAX_WINDOW*Mechs];
    int message[MAX_WINDOW_BEATS][LANES];
    int pending_index[Depth][LANES];
    int pending_delta[Depth][LANES];
    int pending_count[Depth];
    bit flipped[];
    bit unsatisfied[];
    int limit;
    int start_post[MAX_WINDOW*Mechs];
    int legs;
    int leg_length[RESTART_LEGS];
    int leg_gamma[RESTART_LEGS];
    int base;
    // the check being gathered, which a continued beat leaves open for the next beat
    bit split_open;
    bit check_enabled;
    bit check_folded;
    bit check_decision;
    int check_lanes;
    int check_edges;
    int edge_row[2*CheckLanes];
    int edge_lane[2*CheckLanes];
    int edge_bucket[2*CheckLanes];
    int edge_index[2*CheckLanes];
    int edge_old[2*CheckLanes];
    int edge_v2c[2*CheckLanes];
    split_open = 0;
    total = 0;
    for (int s = 0; s < job.w; s++) begin
      for (int b = 0; b < slot_beats(job, s); b++) begin
        beat_slot[total]  = s;
        beat_index[total] = b;
        total++;
      end
    end
    length = (total > Depth) ? total : Depth;
    limit  = job.guaranteed + job.extras;
    if (limit < 1) limit = 1;
    if (limit > 63) limit = 63;
    for (int g = 0; g < MAX_WINDOW * Mechs; g++) begin
      int s;
      int m;
      s = g / Mechs;
      m = g % Mechs;
      start_post[g] = (s < job.w && m < slot_mechs(job, s)) ?
          prior[job.profile[s]][job.phase[s]][m] : 0;
      post[g] = start_post[g];
    end
    // leg plan from window slot 0, the last leg runs on
    legs = 1;
    leg_length[0] = job.guaranteed < 1 ? 1 : job.guaranteed;
    for (int k = 1; k < RESTART_LEGS; k++) begin
      if (tables_reset || prof_leg_iterations[job.profile[0]][k] == 0) break;
      leg_length[legs] = prof_leg_iterations[job.profile[0]][k];
      leg_gamma[legs]  = prof_leg_gamma[job.profile[0]][k];
      legs++;
    end
    leg_length[legs-1] = limit + 1;
    base = 0;
    for (int leg = 0; leg < legs; leg++) begin
      if (leg > 0) begin
        for (int g = 0; g < MAX_WINDOW * Mechs; g++) begin
          int scaled;
          scaled  = leg_gamma[leg] * (post[g] - start_post[g]);
          // floor division by 16 towards minus infinity
          scaled  = (scaled >= 0) ? scaled / 16 : -((-scaled + 15) / 16);
          post[g] = sat(start_post[g] + scaled, PostMax);
        end
      end
      flipped = new[(limit + 2) * length + Depth];
      unsatisfied = new[limit + 3];
      for (int k = 0; k < Depth; k++) pending_count[k] = 0;
      for (int slot = 0;; slot++) begin
        int iteration;
        int position;
        // updates of the beat issued D slots earlier
        if (slot >= Depth) begin
          int k;
          k = slot % Depth;
          for (int e = 0; e < pending_count[k]; e++) begin
            int old;
            int updated;
            old = post[pending_index[k][e]];
            updated = sat(old + pending_delta[k][e], PostMax);
            if ((old < 0) != (updated < 0)) flipped[slot-Depth] = 1;
            post[pending_index[k][e]] = updated;
          end
          pending_count[k] = 0;
          // an iteration whose last update has just landed
          if ((slot - Depth + 1) % length == 0) begin
            int done;
            int first_slot;
            bit conv;
            done = (slot - Depth + 1) / length;
            first_slot = (done - 1) * length;
            conv = !unsatisfied[done];
            for (int t = first_slot - Depth + 1; t <= first_slot + length - 1; t++) begin
              if (t >= 0 && flipped[t]) conv = 0;
            end
            if (conv || base + done >= limit) begin
              job.iterations = base + done;
              job.converged  = conv;
              for (int g = 0; g < MAX_WINDOW * Mechs; g++) begin
                job.decision[g] = (g < job.n * Mechs) && (post[g] < 0);
              end
              return;
            end
            if (done == leg_length[leg]) break;
          end
        end
        // beat of this slot
        iteration = slot / length + 1;
        position  = slot % length;
        if (position < total && iteration <= leg_length[leg]) begin
          int s;
          int p;
          int f;
          int b;
          int lane;
          s = beat_slot[position];
          p = job.profile[s];
          f = job.phase[s];
          b = beat_index[position];
          lane = 0;
          while (lane < LANES) begin
            int last;
            if (!ln_valid[p][f][b][lane]) begin
              lane++;
              continue;
            end
            last = lane;
            while (last + 1 < LANES && ln_valid[p][f][b][last+1] && !ln_first[p][f][b][last+1]) begin
              last++;
            end
            // a check left open by the beat before goes on with this beat's first lanes
            if (!(lane == 0 && split_open)) begin
              int det;
              det = ln_det[p][f][b][lane];
              check_enabled = job.enable[Dets*s+det];
              check_folded = check_enabled && job.syndrome[Dets*s+det];
              check_decision = 0;
              check_lanes = 0;
              check_edges = 0;
            end
            split_open = 0;
            for (int l = lane; l <= last; l++) begin
              int back;
              int mech;
              int target;
              back   = ln_back[p][f][b][l];
              mech   = ln_mech[p][f][b][l];
              target = s - back;
              check_lanes++;
              if (back > job.since_start[s] || (back > job.since_swap[s] && !ln_keep[p][f][b][l])
                || (target >= 0 && mech >= slot_mechs(
                      job, target
                  ))) begin
                continue;
              end else if (target < 0) begin
                check_folded ^= job.history[Mechs*(target+6)+mech];
              end else begin
                int e;
                e = check_edges;
                edge_row[e] = position;
                edge_lane[e] = l;
                edge_bucket[e] = slot % Depth;
                edge_index[e] = Mechs * target + mech;
                edge_old[e] = (iteration == 1) ? 0 : message[position][l];
                edge_v2c[e] = sat(post[edge_index[e]] - edge_old[e], MsgMax);
                check_decision ^= post[edge_index[e]] < 0;
                check_edges++;
              end
            end
            if (check_lanes > CheckLanes) $fatal(1, "model: a check of %0d lanes", check_lanes);
            if (last == LANES - 1 && ph_continued[p][f][b]) begin
              split_open = 1;
            end else begin
              int min1;
              int min2;
              int index;
              min1  = MsgMax + 1;
              min2  = MsgMax + 1;
              index = -1;
              for (int e = 0; e < check_edges; e++) begin
                int magnitude;
                magnitude = edge_v2c[e] < 0 ? -edge_v2c[e] : edge_v2c[e];
                if (magnitude < min1) begin
                  min2  = min1;
                  min1  = magnitude;
                  index = e;
                end else if (magnitude < min2) begin
                  min2 = magnitude;
                end
              end
              if (check_edges == 1) min2 = MsgMax;
              if (check_enabled && (check_decision ^ check_folded)) unsatisfied[iteration] = 1;
              if (check_edges > 0) begin
                bit parity;
                parity = check_folded;
                for (int e = 0; e < check_edges; e++) parity ^= edge_v2c[e] < 0;
                for (int e = 0; e < check_edges; e++) begin
                  int magnitude;
                  int c2v;
                  int k;
                  magnitude = (prof_alpha[job.profile[s]] * ((e == index) ? min2 : min1)) / 16;
                  c2v = (parity ^ (edge_v2c[e] < 0)) ? -magnitude : magnitude;
                  if (!check_enabled) c2v = 0;
                  message[edge_row[e]][edge_lane[e]] = c2v;
                  k = edge_bucket[e];
                  pending_index[k][pending_count[k]] = edge_index[e];
                  pending_delta[k][pending_count[k]] = c2v - edge_old[e];
                  pending_count[k]++;
                end
              end
            end
            lane = last + 1;
          end
        end
        if (split_open && (position + 1 >= total || beat_index[position+1] == 0)) begin
          $fatal(1, "model: a check continues past the last beat of slot %0d", beat_slot[position]);
        end
      end
      base += leg_length[leg];
    end
  endfunction

  // job packet driver
  int job_gap_percent;

  task automatic send_flit(logic [FLIT_W-1:0] data, bit last);
    while (chance(
        job_gap_percent
    )) begin
      @(posedge clk);
      #1;
    end
    job_flit.dest = engine_t'(EngineId);
    job_flit.last = last;
    job_flit.data = data;
    job_valid = 1'b1;
    do @(negedge clk); while (!job_ready);
    @(posedge clk);
    #1;
    job_valid = 1'b0;
  endtask

  // as the scheduler, every start carries the complement of the previous start's tag, and grants
  // and revokes carry the tag of the latest start
  bit sched_tag;

  task automatic sched_start(int guaranteed, int extra, bit revoke = 0);
    sched_tag = !sched_tag;
    sched_to_engine.tag = sched_tag;
    sched_to_engine.start = 1'b1;
    sched_to_engine.guaranteed = iter_t'(guaranteed);
    sched_to_engine.extra = iter_t'(extra);
    sched_to_engine.revoke = revoke;
    @(posedge clk);
    #1;
    sched_to_engine.start  = 1'b0;
    sched_to_engine.revoke = 1'b0;
  endtask

  function automatic logic [FLIT_W-1:0] header_flit(job_c job);
    fbp_job_header_t header;
    header = '0;
    header.patch = patch_t'(job.patch);
    header.epoch = epoch_t'(job.epoch);
    header.window_start = round_t'(job.window_start);
    header.window_rounds = window_t'(job.w);
    header.commit_rounds = window_t'(job.n);
    header.final_job = job.final_job;
    header.deadline = stamp_t'(job.deadline);
    return header;
  endfunction

  function automatic logic [FLIT_W-1:0] tags_flit(job_c job);
    fbp_job_tags_t tags;
    tags = '0;
    for (int s = 0; s < MAX_WINDOW; s++) begin
      tags.tags[s].profile = profile_t'(job.profile[s]);
      tags.tags[s].phase = phase_t'(job.phase[s]);
      tags.tags[s].since_start = SINCE_W'(job.since_start[s]);
      tags.tags[s].since_swap = SINCE_W'(job.since_swap[s]);
    end
    return tags;
  endfunction

  task automatic send_job(job_c job, bit first_cycle);
    int words;
    logic [FLIT_W-1:0] data;
    jobs_sent++;
    words = (Dets * job.w + FLIT_W - 1) / FLIT_W;
    if (!first_cycle) sched_start(job.guaranteed, job.grants_on_start ? job.extras : 0);
    for (int k = 0; k < (job.grants_on_start ? 0 : job.extras); k++) begin
      sched_to_engine.grant_extra = 1'b1;
      @(posedge clk);
      #1;
      sched_to_engine.grant_extra = 1'b0;
    end
    send_flit(header_flit(job), 0);
    send_flit(tags_flit(job), 0);
    for (int k = 0; k < words; k++) begin
      for (int i = 0; i < FLIT_W; i++)
      data[i] = (FLIT_W * k + i < Dets * job.w) && job.syndrome[FLIT_W*k+i];
      send_flit(data, 0);
    end
    for (int k = 0; k < words; k++) begin
      for (int i = 0; i < FLIT_W; i++)
      data[i] = (FLIT_W * k + i < Dets * job.w) && job.enable[FLIT_W*k+i];
      send_flit(data, 0);
    end
    for (int k = 0; k < HISTORY_FLITS; k++) begin
      for (int i = 0; i < FLIT_W; i++) begin
        data[i] = (FLIT_W * k + i < HISTORY_ROUNDS * Mechs) && job.history[FLIT_W*k+i];
      end
      send_flit(data, k == HISTORY_FLITS - 1);
    end
  endtask

  // random job of the loaded profiles
  function automatic job_c random_job(int w, int syndrome_percent, int history_percent);
    job_c job;
    int   p;
    int   f;
    int   swap;
    job = new;
    job.w = w;
    job.final_job = chance(20);
    job.n = job.final_job ? w : range(1, w - 1);
    job.patch = range(0, 7);
    job.epoch = range(0, 255);
    job.window_start = range(0, 65535);
    job.deadline = range(0, 65535);
    job.guaranteed = chance(70) ? 12 : range(1, 12);
    job.extras = chance(30) ? range(1, 8) : 0;
    job.grants_on_start = chance(50);
    p = range(0, PROFILES - 1);
    f = range(0, prof_phases[p] - 1);
    swap = chance(25) ? range(1, w - 1) : w;
    for (int s = 0; s < MAX_WINDOW; s++) begin
      if (s == swap) begin
        p = range(0, PROFILES - 1);
        f = range(0, prof_phases[p] - 1);
      end
      job.profile[s] = (s < w) ? p : 0;
      job.phase[s]   = (s < w) ? f : 0;
      if (chance(20)) begin
        job.since_start[s] = range(0, 7);
        job.since_swap[s]  = range(0, 7);
      end else begin
        job.since_start[s] = 7;
        job.since_swap[s]  = (s >= swap) ? s - swap : 7;
      end
      f = (f + 1) % prof_phases[p];
    end
    for (int d = 0; d < MAX_WINDOW * Dets; d++) begin
      job.enable[d]   = (d < Dets * w) && !chance(5);
      job.syndrome[d] = (d < Dets * w) && job.enable[d] && chance(syndrome_percent);
    end
    for (int h = 0; h < HISTORY_ROUNDS * Mechs; h++) job.history[h] = chance(history_percent);
    return job;
  endfunction

  // result packet monitor
  int results_checked;
  int result_ready_percent;
  longint unsigned last_result_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      result_ready <= chance(result_ready_percent);
    end
  end

  logic [FLIT_W-1:0] packet[$];
  int revokes_checked;
  int revokes_held;
  bit revoked_at_once;

  // a converged result must satisfy every enabled check of a committed slot; such a check reaches
  // no uncommitted slot, so the result rows decide it, with parities from the profile and the job
  // and not from the behavioural decoder
  int converged_results;
  int syndrome_checks;

  function automatic void check_syndrome(job_c job, logic [FLIT_W-1:0] flits[$]);
    bit decided[MAX_WINDOW*Mechs];
    for (int g = 0; g < MAX_WINDOW * Mechs; g++) begin
      decided[g] = (g < FLIT_W * (flits.size() - 1)) && flits[1+g/FLIT_W][g%FLIT_W];
    end
    converged_results++;
    for (int s = 0; s < job.n; s++) begin
      int p;
      int f;
      bit open;
      bit parity;
      int det;
      int first;
      p = job.profile[s];
      f = job.phase[s];
      open = 0;
      parity = 0;
      det = 0;
      first = 0;
      for (int b = 0; b < slot_beats(job, s); b++) begin
        for (int l = 0; l <= LANES; l++) begin
          // a continued beat leaves its last check open for the next beat
          if (l == LANES && ph_continued[p][f][b]) break;
          if (open && (l == LANES || !ln_valid[p][f][b][l] || ln_first[p][f][b][l])) begin
            if (job.enable[Dets*s+det] && parity != job.syndrome[Dets*s+det]) begin
              $fatal(1, "converged result misses slot %0d detector %0d (beat %0d lane %0d)", s,
                     det, b, first);
            end
            syndrome_checks++;
            open = 0;
          end
          if (l < LANES && ln_valid[p][f][b][l]) begin
            int back;
            int mech;
            int target;
            if (!open) begin
              open = 1;
              parity = 0;
              det = ln_det[p][f][b][l];
              first = l;
            end
            back   = ln_back[p][f][b][l];
            mech   = ln_mech[p][f][b][l];
            target = s - back;
            if (back > job.since_start[s] || (back > job.since_swap[s] && !ln_keep[p][f][b][l])
                || (target >= 0 && mech >= slot_mechs(
                    job, target
                ))) begin
              continue;
            end
            if (target < 0) begin
              parity ^= job.history[Mechs*(target+HISTORY_ROUNDS)+mech];
            end else begin
              parity ^= decided[Mechs*target+mech];
            end
          end
        end
      end
    end
  endfunction

  function automatic void check_packet();
    job_c job;
    fbp_result_header_t header;
    int rows;
    if (expected.size() == 0) $fatal(1, "result packet without a job");
    job = expected.pop_front();
    header = fbp_result_header_t'(packet[0]);
    // a revoked job reports its last completed iteration
    if (job.revoke_test && header.revoked) begin
      int low;
      int high;
      // guaranteed iterations are never revoked
      low  = (job.revoke_pulses > job.guaranteed) ? job.revoke_pulses : job.guaranteed;
      high = (job.revoke_pulses + 1 > job.guaranteed) ? job.revoke_pulses + 1 : job.guaranteed;
      if (int'(header.iterations) < low || int'(header.iterations) > high) begin
        $fatal(1, "revoked after %0d iterations with %0d guaranteed, reported %0d",
               job.revoke_pulses, job.guaranteed, header.iterations);
      end
      revoked_at_once = int'(header.iterations) == job.revoke_pulses;
      if (job.revoke_pulses + 1 < job.guaranteed) revokes_held++;
      job.extras = int'(header.iterations) - job.guaranteed;
      model_decode(job);
      if (job.converged) $fatal(1, "revoked job had converged");
      revokes_checked++;
    end
    rows = (Mechs * job.n + FLIT_W - 1) / FLIT_W;
    if (packet.size() != rows + 1) begin
      $fatal(1, "result of %0d flits, expected %0d", packet.size(), rows + 1);
    end
    if (header.converged) check_syndrome(job, packet);
    if (header.patch != patch_t'(job.patch) || header.epoch != epoch_t'(job.epoch)
        || header.window_start != round_t'(job.window_start)
        || header.commit_rounds != window_t'(job.n) || header.final_job != job.final_job
        || header.engine != engine_t'(EngineId) || header.deadline != stamp_t'(job.deadline)) begin
      $fatal(1, "result header fields differ: %h", packet[0]);
    end
    if (!job.revoke_test && header.revoked != job.revoked_expected) begin
      $fatal(1, "revoked %0d after %0d iterations (converged %0d), expected %0d", header.revoked,
             header.iterations, header.converged, job.revoked_expected);
    end
    for (int s = 0; s < MAX_WINDOW; s++) begin
      if (header.profile_phase[s] != {profile_t'(job.profile[s]), phase_t'(job.phase[s])}) begin
        $fatal(1, "profile and phase of slot %0d differ", s);
      end
    end
    if (header.iterations != iter_t'(job.iterations) || header.converged != job.converged) begin
      $fatal(1, "iterations %0d converged %0d, expected %0d and %0d (W %0d)", header.iterations,
             header.converged, job.iterations, job.converged, job.w);
    end
    for (int r = 0; r < rows; r++) begin
      for (int i = 0; i < FLIT_W; i++) begin
        if (packet[r+1][i] != job.decision[FLIT_W*r+i]) begin
          $fatal(1, "decision bit %0d (slot %0d mechanism %0d) is %0d, expected %0d",
                 FLIT_W * r + i, (FLIT_W * r + i) / Mechs, (FLIT_W * r + i) % Mechs,
                 packet[r+1][i], job.decision[FLIT_W*r+i]);
        end
      end
    end
    results_checked++;
    if (progress) $display("cycle %0d result %0d checked", cycle, results_checked);
  endfunction

  // reference model vectors: expected flits with masks of bits not compared
  bit vector_mode;
  logic [FLIT_W:0] vector_expected[$];
  logic [FLIT_W:0] vector_expected_all[$];
  logic [FLIT_W-1:0] vector_mask[$];
  int vector_packets;
  logic [FLIT_W-1:0] vector_packet[$];
  job_c vector_jobs[$];

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready && vector_mode) begin
      logic [  FLIT_W:0] flit;
      logic [FLIT_W-1:0] mask;
      if (vector_expected.size() == 0) $fatal(1, "result flit beyond the vectors");
      flit = vector_expected.pop_front();
      mask = vector_mask.pop_front();
      if (result_flit.last != flit[FLIT_W] || ((result_flit.data ^ flit[FLIT_W-1:0]) & ~mask) != '0) begin
        $fatal(1, "vector result %0d flit differs: %0d %h, expected %0d %h mask %h", vector_packets,
               result_flit.last, result_flit.data, flit[FLIT_W], flit[FLIT_W-1:0], mask);
      end
      vector_packet.push_back(result_flit.data);
      if (result_flit.last) begin
        fbp_result_header_t header;
        job_c job;
        header = fbp_result_header_t'(vector_packet[0]);
        if (vector_jobs.size() == 0) $fatal(1, "vector result without a job");
        job = vector_jobs.pop_front();
        if (header.converged) check_syndrome(job, vector_packet);
        vector_packet.delete();
        vector_packets++;
        results_checked++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready && !vector_mode) begin
      if (result_flit.source != engine_t'(EngineId)) $fatal(1, "result source differs");
      packet.push_back(result_flit.data);
      if (result_flit.last) begin
        check_packet();
        packet.delete();
      end
    end
  end

  always @(posedge clk) begin
    if (progress && (u_dut.u_conv.start || u_dut.u_conv.stop || u_dut.u_conv.complete)) begin
      $display("cycle %0d start %0d stop %0d complete %0d completed %0d conv %0d flip %b unsat %b",
               cycle, u_dut.u_conv.start, u_dut.u_conv.stop, u_dut.u_conv.complete,
               u_dut.u_conv.completed_q, u_dut.u_conv.converged, u_dut.u_conv.flip_seen_q,
               u_dut.u_conv.unsatisfied_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready && result_flit.last) last_result_cycle <= cycle;
  end

  // sideband checks, each job raises ending once when its decoding ends
  int   iteration_pulses;
  int   jobs_sent;
  int   jobs_ended;
  logic ending_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ending_q <= 1'b0;
    end else begin
      ending_q <= engine_to_sched.ending;
      if (engine_to_sched.ending && !ending_q) jobs_ended <= jobs_ended + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && engine_to_sched.iteration_done) iteration_pulses++;
  end

  // a job that ends as an iteration completes raises ending with that iteration_done pulse, and a
  // revoke past the guaranteed iterations raises it two cycles after the pulse was driven
  longint unsigned revoke_sent_cycle;

  always @(posedge clk) begin
    if (rst_n && engine_to_sched.ending && !ending_q && !engine_to_sched.iteration_done
        && cycle != revoke_sent_cycle + 2) begin
      $fatal(1, "ending rose at cycle %0d without an iteration_done pulse or a revoke", cycle);
    end
  end

  task automatic wait_results();
    while (expected.size() != 0) @(posedge clk);
    while (!engine_to_sched.idle) @(posedge clk);
    #1;
  endtask

  // as the scheduler: a new job only for an idle engine or one ending its last job
  task automatic wait_eligible();
    forever begin
      @(negedge clk);
      if (jobs_sent == jobs_ended && (engine_to_sched.idle || engine_to_sched.ending)
          && !engine_to_sched.stored) begin
        break;
      end
    end
  endtask

  task automatic dispatch(job_c job);
    wait_eligible();
    expected.push_back(job);
    send_job(job, 0);
  endtask

  task automatic run_job(job_c job);
    model_decode(job);
    if (progress)
      $display(
          "cycle %0d job W %0d n %0d expects %0d iterations converged %0d",
          cycle,
          job.w,
          job.n,
          job.iterations,
          job.converged
      );
    dispatch(job);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    job_valid = 1'b0;
    table_valid = 1'b0;
    sched_to_engine = '0;
    sched_tag = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic load_all(int fill_percent);
    for (int p = 0; p < PROFILES; p++) begin
      make_profile(p, fill_percent);
      load_profile(p);
    end
    tables_reset = 0;
  endtask

  // tests
  task automatic test_random(int jobs);
    for (int k = 0; k < jobs; k++) begin
      run_job(random_job(
              range(2, MAX_WINDOW), chance(50) ? range(1, 10) : range(0, 50), range(0, 30)));
    end
    wait_results();
  endtask

  task automatic test_zero_syndrome();
    for (int k = 0; k < 6; k++) begin
      job_c job;
      job = random_job(range(2, MAX_WINDOW), 0, 0);
      model_decode(job);
      if (job.iterations != 1 || !job.converged)
        $fatal(1, "model: zero syndrome took %0d", job.iterations);
      dispatch(job);
    end
    wait_results();
  endtask

  task automatic test_saturated();
    for (int k = 0; k < 6; k++) begin
      job_c job;
      job = random_job(range(2, MAX_WINDOW), 100, 100);
      for (int d = 0; d < Dets * job.w; d++) job.enable[d] = 1'b1;
      for (int d = 0; d < Dets * job.w; d++) job.syndrome[d] = 1'b1;
      run_job(job);
    end
    wait_results();
  endtask

  // syndrome equal to the fold of the history, so the all-zero decision satisfies every check
  task automatic test_r1_history_fold();
    unique_dets = 1;
    load_all(100);
    unique_dets = 0;
    for (int k = 0; k < 8; k++) begin
      job_c job;
      job = random_job(range(2, MAX_WINDOW), 0, 40);
      for (int s = 0; s < job.w; s++) begin
        job.since_start[s] = 7;
        job.since_swap[s]  = 7;
      end
      for (int d = 0; d < MAX_WINDOW * Dets; d++) job.syndrome[d] = 0;
      for (int s = 0; s < job.w; s++) begin
        int p;
        int f;
        p = job.profile[s];
        f = job.phase[s];
        for (int b = 0; b < ph_beats[p][f]; b++) begin
          for (int l = 0; l < LANES; l++) begin
            if (ln_valid[p][f][b][l] && s - ln_back[p][f][b][l] < 0) begin
              int d;
              // every lane of a check, split or not, carries its detector
              d = Dets * s + ln_det[p][f][b][l];
              if (job.enable[d]) begin
                job.syndrome[d] ^= job.history[Mechs*(s-ln_back[p][f][b][l]+6)+ln_mech[p][f][b][l]];
              end
            end
          end
        end
      end
      model_decode(job);
      if (job.iterations != 1 || !job.converged) $fatal(1, "model: folded history did not cancel");
      for (int g = 0; g < MAX_WINDOW * Mechs; g++) begin
        if (job.decision[g]) $fatal(1, "model: folded history left a correction");
      end
      dispatch(job);
      // the same window with the fold removed must not converge at once
      job = random_job(job.w, 0, 0);
      run_job(job);
    end
    wait_results();
  endtask

  // Every lane of every issued beat with the key and quotient of mech - 289 back, which in the
  // beat's slot s must give the bank and entry of g = 289 (s - back) + mech, and no two lanes in
  // one bank.
  int bank_beats_checked;
  bit bank_check_on;
  job_c bank_job;
  int bank_slot_of_row[MAX_WINDOW_BEATS];
  int bank_beat_of_row[MAX_WINDOW_BEATS];

  always @(posedge clk) begin
    if (rst_n && bank_check_on && u_dut.u_walker.beat_valid_o) begin
      int row;
      int s;
      int p;
      int f;
      int b;
      int slot_bank;
      int slot_entry;
      bit used[Banks];
      row = int'(u_dut.u_walker.beat_row_o);
      s   = bank_slot_of_row[row];
      p   = bank_job.profile[s];
      f   = bank_job.phase[s];
      b   = bank_beat_of_row[row];
      slot_bank = (SLOT_STRIDE * s) % Banks;
      slot_entry = (SLOT_STRIDE * s) / Banks;
      if (int'(u_dut.u_walker.beat_slot_o) != s) begin
        $fatal(1, "row %0d issued for slot %0d, expected %0d", row, u_dut.u_walker.beat_slot_o, s);
      end
      for (int k = 0; k < Banks; k++) used[k] = 0;
      for (int l = 0; l < LANES; l++) begin
        if (u_dut.u_walker.lane_active_o[l] || u_dut.u_walker.lane_history_o[l]) begin
          int target;
          int linear;
          int bank;
          int entry;
          int relative;
          int key;
          int quotient;
          int placed;
          target = s - ln_back[p][f][b][l];
          linear = SLOT_STRIDE * target + ln_mech[p][f][b][l];
          // floor division and its remainder, also below zero
          bank = ((linear % Banks) + Banks) % Banks;
          entry = (linear - bank) / Banks;
          relative = ln_mech[p][f][b][l] - SLOT_STRIDE * ln_back[p][f][b][l];
          key = int'(u_dut.u_walker.lane_key_o[l]);
          quotient = int'($signed(u_dut.u_walker.lane_quotient_o[l]));
          if (u_dut.u_walker.lane_active_o[l] != (target >= 0)) $fatal(1, "lane %0d class", l);
          if (key + Banks * quotient != relative || key >= Banks) begin
            $fatal(1, "slot %0d beat %0d lane %0d has key %0d quotient %0d for %0d", s, b, l, key,
                   quotient, relative);
          end
          placed = key + slot_bank;
          if (placed % Banks != bank || quotient + slot_entry + placed / Banks != entry) begin
            $fatal(1, "slot %0d beat %0d lane %0d lands in bank %0d entry %0d, expected %0d and %0d",
                   s, b, l, placed % Banks, quotient + slot_entry + placed / Banks, bank, entry);
          end
          if (used[bank]) $fatal(1, "bank %0d used twice", bank);
          used[bank] = 1;
        end
      end
      bank_beats_checked++;
    end
  end

  task automatic test_r8_bank_map();
    bank_check_on = 1;
    for (int p = 0; p < PROFILES; p++) begin
      for (int start = 0; start < prof_phases[p]; start++) begin
        job_c job;
        int   row;
        job = random_job(MAX_WINDOW, 5, 20);
        for (int s = 0; s < MAX_WINDOW; s++) begin
          job.profile[s] = p;
          job.phase[s] = (start + s) % prof_phases[p];
          job.since_start[s] = 7;
          job.since_swap[s] = 7;
        end
        job.guaranteed = 2;
        row = 0;
        for (int s = 0; s < MAX_WINDOW; s++) begin
          for (int b = 0; b < ph_beats[p][job.phase[s]]; b++) begin
            bank_slot_of_row[row] = s;
            bank_beat_of_row[row] = b;
            row++;
          end
        end
        bank_job = job;
        run_job(job);
        wait_results();
      end
    end
    bank_check_on = 0;
    if (bank_beats_checked == 0) $fatal(1, "no beat was checked");
  endtask

  task automatic test_table_writes();
    job_c job;
    int   spare;
    spare = PROFILES - 1;
    for (int k = 0; k < 4; k++) begin
      job = random_job(range(2, MAX_WINDOW), range(2, 20), 10);
      for (int s = 0; s < MAX_WINDOW; s++) begin
        if (job.profile[s] == spare) job.profile[s] = 0;
        job.phase[s] = (s < job.w) ? job.phase[s] % prof_phases[job.profile[s]] : 0;
      end
      job.guaranteed = 12;
      run_job(job);
      // rewrite the spare slot while the engine decodes
      make_profile(spare, range(40, 100));
      load_profile(spare);
      wait_results();
      job = random_job(range(2, MAX_WINDOW), range(2, 20), 10);
      for (int s = 0; s < MAX_WINDOW; s++) begin
        job.profile[s] = spare;
        job.phase[s]   = (s < job.w) ? s % prof_phases[spare] : 0;
      end
      run_job(job);
      wait_results();
    end
  endtask

  task automatic test_reset_mid_job();
    job_c job;
    int   wait_cycles;
    job = random_job(MAX_WINDOW, 30, 10);
    job.guaranteed = 12;
    model_decode(job);
    fork
      send_job(job, 0);
    join_none
    wait_cycles = range(20, 500);
    repeat (wait_cycles) @(posedge clk);
    disable fork;
    rst_n = 1'b0;
    job_valid = 1'b0;
    table_valid = 1'b0;
    sched_to_engine = '0;
    expected.delete();
    jobs_sent  = 0;
    jobs_ended = 0;
    packet.delete();
    repeat (2) @(posedge clk);
    #1;
    tables_reset = 1;
    // the first job after reset, offered in the first cycle, meets an empty replica
    job = random_job(range(2, MAX_WINDOW), 20, 10);
    job.guaranteed = 12;
    job.extras = 0;
    model_decode(job);
    expected.push_back(job);
    sched_tag = 1'b1;
    sched_to_engine.tag = sched_tag;
    sched_to_engine.start = 1'b1;
    sched_to_engine.guaranteed = iter_t'(job.guaranteed);
    sched_to_engine.extra = '0;
    job_gap_percent = 0;
    rst_n = 1'b1;
    fork
      begin
        @(posedge clk);
        #1;
        sched_to_engine.start = 1'b0;
      end
    join_none
    send_job(job, 1);
    job_gap_percent = 20;
    wait_results();
    for (int p = 0; p < PROFILES; p++) load_profile(p);
    tables_reset = 0;
    test_random(4);
  endtask

  // decoding time, from the first posterior read of a job to the completion of its last iteration
  longint unsigned first_read_cycle;
  longint unsigned last_complete_cycle;
  bit read_seen;

  always @(posedge clk) begin
    if (u_dut.u_conv.start) read_seen <= 0;
    if (!read_seen && u_dut.u_bp.flags_q[0].slot_valid) begin
      read_seen <= 1;
      first_read_cycle <= cycle;
    end
    if (u_dut.u_conv.complete) last_complete_cycle <= cycle;
  end

  // leg switches, from the last slot of a leg to the first slot of the next
  longint unsigned last_slot_cycle;
  longint unsigned switch_cycles;
  int leg_switches;
  bit switching;

  always @(posedge clk) begin
    if (!rst_n) begin
      switching <= 0;
    end else if (u_dut.u_walker.slot_valid_o) begin
      if (u_dut.u_walker.beat_leg_end_o) begin
        switching <= 1;
      end else begin
        last_slot_cycle <= cycle;
        if (switching && u_dut.u_walker.beat_leg_first_o) begin
          switching <= 0;
          leg_switches++;
          if (cycle - last_slot_cycle > switch_cycles) switch_cycles = cycle - last_slot_cycle;
          if (cycle - last_slot_cycle - 1 > 64'(LEG_SWITCH_CYCLES)) begin
            $fatal(1, "a leg switch took %0d cycles", cycle - last_slot_cycle);
          end
        end
      end
    end
    if (u_dut.u_conv.start) switching <= 0;
  end

  // beats that went down the pipeline continued
  int continued_beats;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_bp.flags_q[0].beat_valid && u_dut.u_bp.flags_q[0].continued) begin
      continued_beats++;
    end
  end

  // The stored 12x18 honeycomb image, seven beats a slice and split checks, as a full window at
  // 12 iterations. With extras, restart legs of one iteration each put a leg switch before each of
  // the first three.
  string image_path;

  task automatic run_occupancy(int extras);
    job_c job;
    longint unsigned first_flit_cycle;
    longint unsigned decoding;
    longint unsigned occupancy;
    int total;
    int length;
    int saved_gap;
    int saved_ready;
    int charged;
    int continued;
    int p;
    saved_gap = job_gap_percent;
    saved_ready = result_ready_percent;
    job_gap_percent = 0;
    result_ready_percent = 100;
    if (image_path == "") $fatal(1, "the occupancy test needs +image=<profile image>");
    load_image(image_path, p);
    for (int k = 1; k < RESTART_LEGS; k++) begin
      prof_leg_iterations[p][k] = (extras != 0) ? 1 : 0;
      prof_leg_gamma[p][k] = range(0, 15);
    end
    send_slot_header(p);
    send_table(TABLE_FENCE, p, 7, 0, '0);
    job = random_job(MAX_WINDOW, 45, 30);
    for (int s = 0; s < MAX_WINDOW; s++) begin
      job.profile[s] = p;
      job.phase[s]   = s % prof_phases[p];
    end
    job.guaranteed = 12;
    job.extras = extras;
    job.grants_on_start = 1;
    total = 0;
    for (int s = 0; s < MAX_WINDOW; s++) total += ph_beats[p][job.phase[s]];
    length = (total > Depth) ? total : Depth;
    model_decode(job);
    if (total != 7 * MAX_WINDOW) $fatal(1, "the image gives a window of %0d beats", total);
    if (job.iterations != 12 + extras)
      $fatal(1, "occupancy job ends after %0d iterations", job.iterations);
    expected.push_back(job);
    iteration_pulses = 0;
    leg_switches = 0;
    continued = continued_beats;
    sched_start(job.guaranteed, extras);
    first_flit_cycle = cycle;
    send_job(job, 1);
    wait_results();
    decoding  = last_complete_cycle - first_read_cycle + 1;
    occupancy = last_result_cycle - first_flit_cycle + 1;
    $display(
        "occupancy: W 8, %0d beats, L %0d, %0d iterations (%0d pulses), %0d leg switches, %0d continued beats, %0d cycles from the first posterior read to the last completion, %0d cycles from the first job flit to the last result flit",
        total, length, job.iterations, iteration_pulses, leg_switches,
        continued_beats - continued, decoding, occupancy);
    if (iteration_pulses != job.iterations) $fatal(1, "%0d iteration pulses", iteration_pulses);

    // the scheduling chapter's charge from the first job flit: 28 flits, G + x iterations of
    // L_max(8) = max(7 W, D) = 56, a 32-cycle leg switch before each of the first three extras,
    // D and UNLOAD 37
    charged = 28 + (12 + extras) * 56 + ((extras < 3) ? extras : 3) * 32 + Depth + 37;
    if (occupancy > 64'(charged))
      $fatal(1, "the job took %0d cycles of its %0d-cycle charge", occupancy, charged);
    if (extras != 0) begin
      if (leg_switches != ((extras < 3) ? extras : 3))
        $fatal(1, "%0d leg switches with %0d extras", leg_switches, extras);
    end else if (decoding != 64'(job.iterations * length + Depth)) begin
      $fatal(1, "%0d iterations took %0d cycles, expected %0d", job.iterations, decoding,
             job.iterations * length + Depth);
    end
    if (extras == 0 && decoding > 64'(12 * 56 + Depth)) begin
      $fatal(1, "12 iterations of a full window took %0d cycles", decoding);
    end
    for (int k = 1; k < RESTART_LEGS; k++) prof_leg_iterations[p][k] = 0;
    send_slot_header(p);
    send_table(TABLE_FENCE, p, 7, 0, '0);
    job_gap_percent = saved_gap;
    result_ready_percent = saved_ready;
  endtask

  task automatic test_occupancy();
    run_occupancy(0);
    run_occupancy(3);
    run_occupancy(5);
  endtask

  // Split checks in every beat that can pass one on, with every beat full. The test counts the
  // beats that went down the pipeline continued, so that it cannot pass without them.

  task automatic test_split_checks();
    int saved_split;
    saved_split   = split_percent;
    split_percent = 100;
    load_all(100);
    continued_beats = 0;
    test_random(8);
    for (int k = 0; k < 4; k++) begin
      job_c job;
      job = random_job(range(2, MAX_WINDOW), 0, 30);
      run_job(job);
    end
    wait_results();
    if (continued_beats == 0) $fatal(1, "no continued beat was issued");

    // restart legs over split checks, every job past its guaranteed iterations
    for (int p = 0; p < PROFILES; p++) begin
      prof_leg_iterations[p][1] = range(1, 3);
      prof_leg_gamma[p][1] = range(0, 15);
      prof_leg_iterations[p][2] = range(1, 2);
      prof_leg_gamma[p][2] = range(0, 15);
      prof_leg_iterations[p][3] = 0;
      load_profile(p);
    end
    leg_switches = 0;
    for (int k = 0; k < 6; k++) begin
      job_c job;
      job = random_job(range(2, MAX_WINDOW), 45, 30);
      job.guaranteed = range(1, 3);
      job.extras = range(3, 6);
      run_job(job);
    end
    wait_results();
    if (leg_switches == 0) $fatal(1, "no leg switch was seen");
    for (int p = 0; p < PROFILES; p++) begin
      for (int k = 1; k < RESTART_LEGS; k++) prof_leg_iterations[p][k] = 0;
    end
    $display("split checks: %0d continued beats issued, %0d leg switches, the longest %0d cycles",
             continued_beats, leg_switches, switch_cycles);
    split_percent = saved_split;
    load_all(chance(50) ? 100 : 60);
  endtask

  // the image words also fill the testbench's own profile arrays
  function automatic void image_word(int p, int f, int kind, int index, logic [63:0] word);
    case (kind)
      0: begin
        prof_phases[p] = int'(word[3:0]);
        prof_alpha[p]  = int'(word[11:8]);
        for (int k = 1; k < RESTART_LEGS; k++) begin
          prof_leg_iterations[p][k] = int'(word[16*k+:6]);
          prof_leg_gamma[p][k] = int'(word[16*k+8+:4]);
        end
      end
      1: begin
        ph_dets[p][f]  = int'(word[31:16]);
        ph_mechs[p][f] = int'(word[47:32]);
        ph_beats[p][f] = int'(word[55:48]);
        for (int b = 0; b < IMAGE_BEATS; b++) ph_continued[p][f][b] = word[56+b];
      end
      3: begin
        for (int h = 0; h < 2; h++) begin
          fbp_lane_t lane;
          int b;
          int l;
          lane = word[32*h+:32];
          b = index / 64;
          l = 2 * (index % 64) + h;
          ln_mech[p][f][b][l] = int'(lane.mech);
          ln_back[p][f][b][l] = int'(lane.back);
          ln_det[p][f][b][l] = int'(lane.det);
          ln_first[p][f][b][l] = lane.first;
          ln_keep[p][f][b][l] = lane.keep;
          ln_valid[p][f][b][l] = lane.valid;
        end
      end
      4: begin
        for (int k = 0; k < PRIORS_PER_WORD; k++) begin
          if (12 * index + k < Mechs) prior[p][f][12*index+k] = int'(word[5*k+:5]);
        end
      end
      default: ;
    endcase
  endfunction

  // A profile image through the table port, an activate word as a fence. The profile is that of
  // the image's slot header.
  task automatic load_image(string path, output int profile);
    int file;
    string line;
    logic [31:0] address;
    logic [63:0] word;
    profile = -1;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h %h", address, word) != 2) continue;
      // the schedule store sends no beat word past the image's beat blocks
      if (address[16:14] == 3'd3 && int'(address[13:3]) >= IMAGE_BEATS * LANES / 2) continue;
      if (address[16:14] == 3'd0) profile = int'(address[21:20]);
      image_word(int'(address[21:20]), int'(address[19:17]), int'(address[16:14]),
                 int'(address[13:3]), word);
      if (address[16:14] == 3'd7) begin
        send_table(TABLE_FENCE, int'(address[21:20]), 7, 0, '0);
      end else begin
        send_table(fbp_table_kind_e'(address[16:14]), int'(address[21:20]), int'(address[19:17]),
                   int'(address[13:3]), word);
      end
    end
    $fclose(file);
    if (profile < 0) $fatal(1, "%s holds no slot header", path);
  endtask

  // a job of the vectors as the testbench model sees it
  function automatic job_c vector_job(logic [FLIT_W:0] flits[$], int guaranteed);
    job_c job;
    fbp_job_header_t header;
    fbp_job_tags_t tags;
    int words;
    job = new;
    header = flits[0][FLIT_W-1:0];
    tags = flits[1][FLIT_W-1:0];
    job.w = int'(header.window_rounds);
    job.n = int'(header.commit_rounds);
    job.final_job = header.final_job;
    job.patch = int'(header.patch);
    job.epoch = int'(header.epoch);
    job.window_start = int'(header.window_start);
    job.deadline = int'(header.deadline);
    job.guaranteed = guaranteed;
    for (int s = 0; s < MAX_WINDOW; s++) begin
      job.profile[s] = int'(tags.tags[s].profile);
      job.phase[s] = int'(tags.tags[s].phase);
      job.since_start[s] = int'(tags.tags[s].since_start);
      job.since_swap[s] = int'(tags.tags[s].since_swap);
    end
    words = (Dets * job.w + FLIT_W - 1) / FLIT_W;
    for (int d = 0; d < MAX_WINDOW * Dets; d++) begin
      job.syndrome[d] = (d < FLIT_W * words) && flits[2+d/FLIT_W][d%FLIT_W];
      job.enable[d]   = (d < FLIT_W * words) && flits[2+words+d/FLIT_W][d%FLIT_W];
    end
    for (int h = 0; h < HISTORY_ROUNDS * Mechs; h++) begin
      job.history[h] = flits[2+2*words+h/FLIT_W][h%FLIT_W];
    end
    return job;
  endfunction

  task automatic test_vectors(string dir);
    int file;
    int count;
    int guaranteed;
    int extra;
    int revoke;
    int jobs;
    int width;
    string line;
    string name;
    int image_profile;
    logic [FLIT_W-1:0] data;
    logic [FLIT_W-1:0] mask;
    int last;
    logic [FLIT_W:0] packets[$];
    int sent;
    guaranteed = 12;
    extra = 0;
    revoke = 0;
    jobs = 0;
    width = 0;
    file = $fopen({dir, "/config.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/config.txt", dir);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.substr(0, 0) == "#") continue;
      for (int i = 0; i + 1 < line.len(); i++) begin
        if (line.substr(i, i + 10) == "guaranteed ")
          count = $sscanf(line.substr(i + 11, line.len() - 1), "%d", guaranteed);
        if (line.substr(i, i + 5) == "extra ")
          count = $sscanf(line.substr(i + 6, line.len() - 1), "%d", extra);
        if (line.substr(i, i + 6) == "revoke ")
          count = $sscanf(line.substr(i + 7, line.len() - 1), "%d", revoke);
        if (line.substr(i, i + 4) == "jobs ")
          count = $sscanf(line.substr(i + 5, line.len() - 1), "%d", jobs);
        if (line.substr(i, i + 9) == "msg_width ")
          count = $sscanf(line.substr(i + 10, line.len() - 1), "%d", width);
      end
    end
    $fclose(file);
    if (width != int'(MSG_WIDTH))
      $fatal(1, "vectors in %s are for msg_width %0d, the build has %0d", dir, width, MSG_WIDTH);
    load_image({dir, "/profile.txt"}, image_profile);
    file = $fopen({dir, "/results.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/results.txt", dir);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %h %h", last, data, mask) != 3) continue;
      vector_expected.push_back({last[0], data});
      vector_expected_all.push_back({last[0], data});
      vector_mask.push_back(mask);
    end
    $fclose(file);
    file = $fopen({dir, "/jobs.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/jobs.txt", dir);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %h", last, data) != 2) continue;
      packets.push_back({last[0], data});
    end
    $fclose(file);
    vector_mode = 1;
    vector_packets = 0;
    sent = 0;
    while (packets.size() != 0) begin
      logic [FLIT_W:0] flit;
      // one job at a time as the scheduler would dispatch it
      wait_eligible();
      // a revoke sent with the start leaves the job its guaranteed iterations
      sched_start(guaranteed, extra, revoke != 0);
      begin
        logic [FLIT_W:0] packet_flits[$];
        job_c job;
        int index;
        jobs_sent++;
        do begin
          flit = packets.pop_front();
          packet_flits.push_back(flit);
        end while (!flit[FLIT_W]);
        // cross-check of the testbench model against the reference model
        begin
          job = vector_job(packet_flits, guaranteed);
          job.extras = (revoke != 0) ? 0 : extra;
          vector_jobs.push_back(job);
          model_decode(job);
          index = 0;
          for (int k = 0; k < sent; k++) begin
            while (!vector_expected_all[index][FLIT_W]) index++;
            index++;
          end
          begin
            fbp_result_header_t header;
            header = vector_expected_all[index][FLIT_W-1:0];
            if (header.iterations != iter_t'(job.iterations) || header.converged != job.converged) begin
              $fatal(1, "model differs from the vectors in job %0d: %0d %0d against %0d %0d", sent,
                     job.iterations, job.converged, header.iterations, header.converged);
            end
            for (int g = 0; g < Mechs * job.n; g++) begin
              if (vector_expected_all[index+1+g/FLIT_W][g%FLIT_W] != job.decision[g]) begin
                $fatal(1, "model differs from the vectors in job %0d at bit %0d", sent, g);
              end
            end
          end
        end
        foreach (packet_flits[k]) send_flit(packet_flits[k][FLIT_W-1:0], packet_flits[k][FLIT_W]);
      end
      sent++;
    end
    while (vector_packets != sent) @(posedge clk);
    vector_mode = 0;
    if (jobs != 0 && sent != jobs)
      $fatal(1, "%0d jobs in the vectors, %0d in the config", sent, jobs);
    $display("vectors %s: %0d jobs matched", dir, sent);
  endtask

  task automatic test_extras_revoke();
    int saved_ready;
    int revokes_timed = 0;
    for (int k = 0; k < 6; k++) begin
      job_c job;
      job = random_job(range(2, MAX_WINDOW), range(1, 30), 10);
      job.guaranteed = range(1, 12);
      job.extras = range(1, 12);
      job.grants_on_start = chance(50);
      run_job(job);
    end
    wait_results();
    revokes_checked = 0;
    revokes_held = 0;
    saved_ready = result_ready_percent;
    result_ready_percent = 100;
    for (int k = 0; k < 12; k++) begin
      job_c job;
      int delay;
      longint unsigned revoke_cycle;
      int took;
      int flits;
      job = random_job(range(2, MAX_WINDOW), 50, 30);
      job.guaranteed = range(1, 6);
      job.extras = 40;
      job.grants_on_start = 1;
      job.revoke_test = 1;
      model_decode(job);
      wait_eligible();
      expected.push_back(job);
      send_job(job, 0);
      iteration_pulses = 0;
      delay = range(0, 600);
      repeat (delay) @(posedge clk);
      #1;
      job.revoke_pulses = iteration_pulses;
      revoke_cycle = cycle;
      revoke_sent_cycle = cycle;
      revoked_at_once = 0;
      sched_to_engine.revoke = 1'b1;
      @(posedge clk);
      #1;
      sched_to_engine.revoke = 1'b0;
      wait_results();

      // an engine past its guaranteed iterations is free a fixed time after the pulse
      if (revoked_at_once && job.revoke_pulses >= job.guaranteed) begin
        flits = 1 + (Mechs * job.n + FLIT_W - 1) / FLIT_W;
        took  = int'(last_result_cycle - revoke_cycle);
        if (took != 2 + flits) begin
          $fatal(1, "revoked job's last flit %0d cycles after the pulse, expected %0d", took,
                 2 + flits);
        end
        revokes_timed++;
      end
    end

    // revokes within the guaranteed iterations, held until iteration guaranteed completes
    for (int k = 0; k < 3; k++) begin
      job_c job;
      job = random_job(range(2, MAX_WINDOW), 50, 30);
      job.guaranteed = range(3, 6);
      job.extras = 40;
      job.grants_on_start = 1;
      job.revoke_test = 1;
      model_decode(job);
      wait_eligible();
      expected.push_back(job);
      send_job(job, 0);
      iteration_pulses = 0;
      while (iteration_pulses == 0) @(posedge clk);
      #1;
      job.revoke_pulses = iteration_pulses;
      revoke_sent_cycle = cycle;
      sched_to_engine.revoke = 1'b1;
      @(posedge clk);
      #1;
      sched_to_engine.revoke = 1'b0;
      wait_results();
    end
    result_ready_percent = saved_ready;
    if (revokes_checked == 0) $fatal(1, "no job was revoked");
    if (revokes_held == 0) $fatal(1, "no revoke was held for the guaranteed iterations");
    if (revokes_timed == 0) $fatal(1, "no revoked job was timed");
    $display("%0d revoked jobs checked, %0d timed, %0d held", revokes_checked, revokes_timed,
             revokes_held);
  endtask

  task automatic sched_pulse(bit grant, bit revoke, bit tag);
    sched_to_engine.tag = tag;
    sched_to_engine.grant_extra = grant;
    sched_to_engine.revoke = revoke;
    @(posedge clk);
    #1;
    sched_to_engine.grant_extra = 1'b0;
    sched_to_engine.revoke = 1'b0;
    sched_to_engine.tag = sched_tag;
  endtask

  // second job started while the first decodes and stored behind the first result, held for
  // longer than a job
  task automatic test_stored_budget();
    int saved_ready;
    int revokes_in_decode;
    int stale_pulses;
    revokes_in_decode = 0;
    stale_pulses = 0;
    saved_ready = result_ready_percent;
    for (int k = 0; k < 6; k++) begin
      job_c first;
      job_c second;
      int   first_extra;
      int   first_grants;
      int   first_late_grants;
      int   second_extra;
      int   second_grants;
      bit   second_revoked;
      bit   first_tag;
      int   pulses;

      first = random_job(range(2, MAX_WINDOW), 50, 30);
      first.guaranteed = range(2, 6);
      first.grants_on_start = 1;
      first_extra = range(0, 4);
      first_grants = range(0, 2);
      first_late_grants = range(1, 2);
      first.extras = first_extra + first_grants + first_late_grants;
      model_decode(first);

      second = random_job(range(2, MAX_WINDOW), chance(30) ? 5 : 50, 30);
      second.guaranteed = range(1, 6);
      second.grants_on_start = 1;
      second_extra = range(0, 4);
      second_grants = range(0, 2);
      second_revoked = (k % 2 == 0);
      if (second_revoked) begin
        second.extras = 0;
        model_decode(second);
        second.revoked_expected = !second.converged && second_extra + second_grants > 0;
      end else begin
        second.extras = second_extra + second_grants;
        model_decode(second);
      end

      // first job, its budget raised while stored and again while decoding
      wait_eligible();
      result_ready_percent = 0;
      expected.push_back(first);
      sched_start(first.guaranteed, first_extra);
      first_tag = sched_tag;
      repeat (first_grants) sched_pulse(1'b1, 1'b0, first_tag);
      send_job(first, 1);
      iteration_pulses = 0;
      while (iteration_pulses == 0) @(posedge clk);
      #1;
      repeat (first_late_grants) sched_pulse(1'b1, 1'b0, first_tag);

      // second job started while the first decodes
      expected.push_back(second);
      sched_start(second.guaranteed, second_extra);
      repeat (second_grants) sched_pulse(1'b1, 1'b0, sched_tag);
      if (second_revoked) begin
        if (!engine_to_sched.ending && !result_valid) revokes_in_decode++;
        sched_pulse(1'b0, 1'b1, sched_tag);
      end
      if (!engine_to_sched.stored) $fatal(1, "a started job is not reported stored");

      // pulses for the first job after it has stopped are dropped
      while (!result_valid) @(posedge clk);
      #1;
      if (chance(70)) begin
        sched_pulse(1'b0, 1'b1, first_tag);
        sched_pulse(1'b1, 1'b0, first_tag);
        stale_pulses++;
      end
      send_job(second, 1);

      // hold the first result for longer than a job, the second job stays stored
      pulses = iteration_pulses;
      repeat (1000) begin
        @(posedge clk);
        if (!engine_to_sched.stored)
          $fatal(1, "stored job no longer reported behind a held result");
      end
      if (iteration_pulses != pulses) $fatal(1, "the stored job decoded behind a held result");
      result_ready_percent = 100;
      while (iteration_pulses == pulses) @(posedge clk);
      if (engine_to_sched.stored) $fatal(1, "a decoding job is still reported stored");
      wait_results();
    end
    result_ready_percent = saved_ready;
    if (revokes_in_decode == 0)
      $fatal(1, "no revoke reached the engine while the first job decoded");
    if (stale_pulses == 0) $fatal(1, "no stale pulse was sent");
    $display("stored budgets: %0d revokes while the first job decoded, %0d stale pulses",
             revokes_in_decode, stale_pulses);
  endtask

  // Datapath clock. Its edges are counted here and compared with the engine's idle report: no
  // edge once the engine has reported idle for 16 cycles, and an edge in the cycle after the one
  // that takes a job's first flit.
  localparam int GateOffCycles = 16;
  longint unsigned gated_edges;

  initial gated_edges = 0;

  always @(posedge u_dut.datapath_clk) gated_edges++;

  // Every job's first flit, in every test. The count is read at falling edges, between the
  // rising edges of both clocks, so an edge is never half counted.
  bit in_packet;
  int first_flit_wait;
  longint unsigned first_flit_edges;

  always @(negedge clk) begin
    if (!rst_n) begin
      in_packet = 1'b0;
      first_flit_wait = 0;
    end else begin
      if (first_flit_wait == 1 && gated_edges == first_flit_edges) begin
        $fatal(1, "no datapath clock edge in the cycle after a first flit was taken (cycle %0d)",
               cycle);
      end
      if (first_flit_wait != 0) first_flit_wait--;
      if (job_valid && job_ready && !in_packet) begin
        first_flit_wait  = 2;
        first_flit_edges = gated_edges;
      end
      if (job_valid && job_ready) in_packet = !job_flit.last;
    end
  end

  task automatic idle_stretch(int cycles, bit write_tables, bit reset_engine);
    longint unsigned edges;
    for (int k = 0; k < GateOffCycles; k++) begin
      @(posedge clk);
      #1;
      if (!engine_to_sched.idle) $fatal(1, "engine not idle %0d cycles after its result", k);
    end
    edges = gated_edges;
    if (reset_engine) begin
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #1;
      rst_n = 1'b1;
      sched_tag = 1'b0;
      tables_reset = 1;
      for (int p = 0; p < PROFILES; p++) load_profile(p);
      tables_reset = 0;
    end else if (write_tables) begin
      load_all(chance(50) ? 100 : 60);
    end
    repeat (cycles) @(posedge clk);
    #1;
    if (gated_edges != edges) begin
      $fatal(1, "%0d datapath clock edges in an idle stretch of %0d cycles (cycle %0d)",
             gated_edges - edges, cycles, cycle);
    end
  endtask

  task automatic test_clock_gate();
    int saved_gap;
    saved_gap = job_gap_percent;
    wait_results();
    for (int k = 0; k < 8; k++) begin
      job_c job;
      job_gap_percent = (k % 2 == 0) ? 0 : 20;
      if (k % 2 == 0) idle_stretch(range(2000, 5000), k == 2, k == 4);
      else idle_stretch(range(0, 20), 0, 0);
      job = random_job(range(2, MAX_WINDOW), range(0, 50), range(0, 30));
      run_job(job);
      // the next job follows at once, while the clock is still held on
      run_job(random_job(range(2, MAX_WINDOW), range(0, 20), range(0, 30)));
      wait_results();
    end
    job_gap_percent = saved_gap;
    $display("clock gate: 8 idle stretches without a datapath clock edge, %0d edges in all",
             gated_edges);
  endtask

  // main sequence
  int seed;
  string test_name;
  string vector_dir;

  initial begin
    cycle = 0;
    counted_cycles = 0;
    jobs_received = 0;
    converged_results = 0;
    syndrome_checks = 0;
    sched_tag = 0;
    jobs_sent = 0;
    jobs_ended = 0;
    results_checked = 0;
    bank_beats_checked = 0;
    bank_check_on = 0;
    iteration_pulses = 0;
    tables_reset = 0;
    job_valid = 1'b0;
    job_flit = '0;
    table_valid = 1'b0;
    table_flit = '0;
    sched_to_engine = '0;
    progress = $test$plusargs("progress");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("image=%s", image_path)) image_path = "";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    void'(rnd());
    job_gap_percent = 20;
    result_ready_percent = 70;
    split_percent = 30;
    // an edge on the reset at time zero, whatever its initial value
    rst_n = 1'b1;
    #1;
    reset_dut();
    load_all(chance(50) ? 100 : 60);

    if (test_name == "all" || test_name == "zero_syndrome") test_zero_syndrome();
    if (test_name == "all" || test_name == "random") test_random(30);
    if (test_name == "all" || test_name == "saturated") test_saturated();
    if (test_name == "all" || test_name == "r1_history_fold") test_r1_history_fold();
    if (test_name == "all" || test_name == "r8_bank_map") test_r8_bank_map();
    if (test_name == "all" || test_name == "backpressure") begin
      result_ready_percent = 10;
      test_random(6);
      result_ready_percent = 70;
    end
    if (test_name == "all" || test_name == "table_writes") test_table_writes();
    if (test_name == "all" || test_name == "extras_revoke") test_extras_revoke();
    if (test_name == "all" || test_name == "stored_budget") test_stored_budget();
    if (test_name == "all" || test_name == "reset_mid_job") test_reset_mid_job();
    if (test_name == "all" || test_name == "split_checks") test_split_checks();
    if (test_name == "all" || test_name == "occupancy") test_occupancy();
    if (test_name == "all" || test_name == "clock_gate") test_clock_gate();
    if ($value$plusargs("vectors=%s", vector_dir)) test_vectors(vector_dir);

    if (results_checked == 0) $fatal(1, "no result was checked");
    if (test_name == "all" && syndrome_checks == 0) begin
      $fatal(1, "no check of a converged result was evaluated");
    end
    if (leg_switches != 0) begin
      $display(
          "%0d leg switches, the longest %0d cycles from the last slot of a leg to the first of the next",
          leg_switches, switch_cycles);
    end
    $display("%0d converged results reproduce their syndrome, %0d checks", converged_results,
             syndrome_checks);
    $display("%0d results checked, msg_width %0d", results_checked, MSG_WIDTH);
    $display("PASS tb_engine");
    $finish;
  end

endmodule
