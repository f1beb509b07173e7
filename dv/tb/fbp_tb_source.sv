module fbp_tb_source
  import fbp_pkg::*;
  import fbp_tb_pkg::*;
(
    input  logic                   clk_i,
    output logic                   tvalid_o,
    input  logic                   tready_i,
    output logic [AXIS_DATA_W-1:0] tdata_o,
    output logic [ SYN_USER_W-1:0] tuser_o,
    output logic                   tlast_o
);

  localparam int Patches = MAX_PATCHES;
  localparam int MaxBeats = 8;

  round_packet_t stream[Patches][$];
  stream_beat_t direct[$];

  // per-patch timing, set by the test
  int unsigned period[Patches];
  longint next_due[Patches];
  bit running[Patches];
  int unsigned allowed[Patches];
  int unsigned skip_count[Patches];
  bit repeat_next[Patches];
  round_packet_t last_sent[Patches];
  bit have_last[Patches];
  int unsigned sent[Patches];

  // a patch with a cadence takes its gaps in turn instead of its period, after its lead gaps once
  int unsigned cadence[Patches][$];
  int unsigned cadence_step[Patches];
  int unsigned lead[Patches][$];

  int unsigned beat_gap_percent = 0;
  longint now = 0;

  stream_beat_t current[$];
  bit fire = 0;

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    tuser_o  = '0;
    tlast_o  = 1'b0;
    for (int p = 0; p < Patches; p++) begin
      period[p] = PERIOD_DEFAULT;
      running[p] = 0;
      allowed[p] = 32'hFFFF_FFFF;
      skip_count[p] = 0;
      repeat_next[p] = 0;
      have_last[p] = 0;
      sent[p] = 0;
      cadence_step[p] = 0;
    end
  end

  function automatic logic [23:0] user_of(int unsigned patch, int unsigned round, bit start,
                                          bit last_round);
    return {2'b00, last_round, start, 16'(round), 4'(patch)};
  endfunction

  function automatic void add(int unsigned patch, round_packet_t packet);
    stream[patch].push_back(packet);
  endfunction

  // the patch's first packet goes out offset cycles from now
  function automatic void begin_stream(int unsigned patch, int unsigned offset);
    running[patch]  = 1;
    next_due[patch] = now + longint'(offset);
  endfunction

  function automatic void stop_stream(int unsigned patch);
    running[patch] = 0;
  endfunction

  function automatic void clear();
    for (int p = 0; p < Patches; p++) begin
      stream[p].delete();
      running[p] = 0;
      allowed[p] = 32'hFFFF_FFFF;
      skip_count[p] = 0;
      repeat_next[p] = 0;
      have_last[p] = 0;
      sent[p] = 0;
      cadence[p].delete();
      cadence_step[p] = 0;
      lead[p].delete();
    end
    direct.delete();
    current.delete();
    tvalid_o = 1'b0;
    fire = 0;
  endfunction

  function automatic void send_beats(stream_beat_t beats[$]);
    foreach (beats[k]) direct.push_back(beats[k]);
  endfunction

  // a well-formed packet outside the stream
  function automatic void send_packet(int unsigned patch, int unsigned round, bit start,
                                      bit last_round, logic [63:0] data[ROUND_BEATS]);
    stream_beat_t b;
    for (int k = 0; k < ROUND_BEATS; k++) begin
      b.data = data[k];
      b.user = user_of(patch, round, start, last_round);
      b.last = (k == ROUND_BEATS - 1);
      direct.push_back(b);
    end
  endfunction

  // queued packets of an experiment that will not be sent
  function automatic void drop_experiment(int unsigned patch, int unsigned experiment);
    while (stream[patch].size() != 0 && stream[patch][0].experiment <= experiment)
    void'(stream[patch].pop_front());
  endfunction

  function automatic bit idle();
    if (direct.size() != 0 || current.size() != 0 || tvalid_o) return 0;
    for (int p = 0; p < Patches; p++) begin
      if (running[p] && stream[p].size() != 0 && stream[p][0].experiment <= allowed[p]) return 0;
      if (running[p] && repeat_next[p]) return 0;
    end
    return 1;
  endfunction

  function automatic int unsigned pending(int unsigned patch);
    return stream[patch].size();
  endfunction

  // the next due packet becomes the current beat list
  function automatic void pick();
    int best = -1;
    round_packet_t packet;
    if (direct.size() != 0) begin
      while (direct.size() != 0) begin
        stream_beat_t b;
        b = direct.pop_front();
        current.push_back(b);
        if (b.last) break;
      end
      return;
    end
    for (int p = 0; p < Patches; p++) begin
      if (!running[p] || next_due[p] > now) continue;
      if (!repeat_next[p] && (stream[p].size() == 0 || stream[p][0].experiment > allowed[p]))
        continue;
      if (best < 0 || next_due[p] < next_due[best]) best = p;
    end
    if (best < 0) return;
    if (lead[best].size() != 0) begin
      next_due[best] += longint'(lead[best].pop_front());
    end else if (cadence[best].size() != 0) begin
      next_due[best] += longint'(cadence[best][cadence_step[best] % cadence[best].size()]);
      cadence_step[best]++;
    end else begin
      next_due[best] += longint'(period[best]);
    end
    if (repeat_next[best] && have_last[best]) begin
      packet = last_sent[best];
      repeat_next[best] = 0;
    end else begin
      packet = stream[best].pop_front();
      while (skip_count[best] != 0 && stream[best].size() != 0) begin
        skip_count[best]--;
        packet = stream[best].pop_front();
      end
      last_sent[best] = packet;
      have_last[best] = 1;
    end
    sent[best]++;
    for (int k = 0; k < ROUND_BEATS; k++) begin
      stream_beat_t b;
      b.data = packet.data[k];
      b.user = user_of(best, packet.round, packet.start, packet.last_round);
      b.last = (k == ROUND_BEATS - 1);
      current.push_back(b);
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk_i);
      now++;
      if (fire) begin
        void'(current.pop_front());
        tvalid_o = 1'b0;
      end
      if (current.size() == 0) pick();
      if (!tvalid_o && current.size() != 0 && !rng_percent(beat_gap_percent)) begin
        tvalid_o = 1'b1;
        tdata_o  = current[0].data;
        tuser_o  = current[0].user;
        tlast_o  = current[0].last;
      end
      #1;
      fire = tvalid_o && tready_i;
    end
  end

endmodule
