module fbp_syndrome_check
  import fbp_pkg::*;
  import fbp_syndrome_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          [CFG.engines-1:0] job_valid_i,
    input logic          [CFG.engines-1:0] job_ready_i,
    input fbp_job_flit_t [CFG.engines-1:0] job_flit_i,

    input logic             commit_valid_i,
    input logic             commit_ready_i,
    input fbp_result_flit_t commit_flit_i
);

  localparam int unsigned SyndromeBits = MAX_WINDOW * DETS_PER_ROUND;
  localparam int unsigned DecisionBits = MAX_WINDOW * MECHS_PER_ROUND;
  localparam int unsigned HistoryBits = HISTORY_ROUNDS * MECHS_PER_ROUND;
  localparam int unsigned SinceSaturated = 7;

  typedef logic [FLIT_W-1:0] flit_t;

  // job packets on their way to the engines, by patch, epoch and window start
  flit_t job_packet[CFG.engines][$];
  logic [SyndromeBits-1:0] job_syndrome[longint];
  logic [SyndromeBits-1:0] job_enables[longint];
  logic [HistoryBits-1:0] job_history[longint];
  fbp_job_tags_t job_tags[longint];
  int unsigned job_window[longint];

  // committed decisions of each patch by round, from the checked results
  logic [MECHS_PER_ROUND-1:0] committed[MAX_PATCHES][longint];
  epoch_t committed_epoch[MAX_PATCHES];

  flit_t result_packet[$];
  bit mismatch_q = 1'b0;
  string mismatch_text;

  function automatic longint job_key(int unsigned patch, int unsigned epoch, int unsigned start);
    return (longint'(patch) << 24) | (longint'(epoch) << 16) | longint'(start);
  endfunction

  function automatic void fail(string text);
    if (!mismatch_q) mismatch_text = text;
    mismatch_q = 1'b1;
  endfunction

  function automatic int unsigned field_flits(int unsigned window);
    return (window * DETS_PER_ROUND + FLIT_W - 1) / FLIT_W;
  endfunction

  function automatic void take_job(int unsigned engine);
    fbp_job_header_t header = fbp_job_header_t'(job_packet[engine][0]);
    int unsigned window = header.window_rounds;
    int unsigned n = field_flits(window);
    logic [SyndromeBits-1:0] syndrome = '0;
    logic [SyndromeBits-1:0] enables = '0;
    logic [HistoryBits-1:0] history;
    logic [HISTORY_FLITS*FLIT_W-1:0] wide;
    longint key = job_key(header.patch, header.epoch, header.window_start);
    if (window == 0 || window > MAX_WINDOW || job_packet[engine].size() != job_flits(window)) begin
      fail($sformatf("job of patch %0d: W %0d with %0d flits", header.patch, window,
                     job_packet[engine].size()));
      return;
    end
    for (int k = 0; k < int'(n); k++) begin
      syndrome[FLIT_W*k+:FLIT_W] = job_packet[engine][2+k];
      enables[FLIT_W*k+:FLIT_W]  = job_packet[engine][2+n+k];
    end
    for (int k = 0; k < int'(HISTORY_FLITS); k++) wide[FLIT_W*k+:FLIT_W] = job_packet[engine][2+2*n+k];
    history = wide[HistoryBits-1:0];
    job_syndrome[key] = syndrome;
    job_enables[key] = enables;
    job_history[key] = history;
    job_tags[key] = fbp_job_tags_t'(job_packet[engine][1]);
    job_window[key] = window;
    check_history(header.patch, header.epoch, header.window_start, job_tags[key].tags[0], history);
  endfunction

  // Rounds of the experiment before the window carry their committed decisions and older ones zero.
  function automatic void check_history(int unsigned patch, epoch_t epoch, int unsigned start,
                                        fbp_slot_tag_t first, logic [HistoryBits-1:0] history);
    if (committed_epoch[patch] != epoch) begin
      committed[patch].delete();
      committed_epoch[patch] = epoch;
    end
    for (int h = 0; h < int'(HISTORY_ROUNDS); h++) begin
      int unsigned back = HISTORY_ROUNDS - h;
      int unsigned round = (start - back) & 16'hFFFF;
      logic [MECHS_PER_ROUND-1:0] expected = '0;
      if (first.since_start >= back) begin
        if (!committed[patch].exists(round)) begin
          fail($sformatf("job of patch %0d at %04h: round %04h of the history was never committed",
                         patch, start, round));
          continue;
        end
        expected = committed[patch][round];
      end
      if (history[MECHS_PER_ROUND*h+:MECHS_PER_ROUND] != expected)
        fail($sformatf("job of patch %0d at %04h: history of round %04h differs from its commit",
                       patch, start, round));
      histories_compared++;
    end
  endfunction

  function automatic fbp_phase_header_t header_of(fbp_slot_tag_t tag);
    return fbp_phase_header_t'(phase_header[tag.profile][tag.phase]);
  endfunction

  function automatic fbp_lane_t lane_of(fbp_slot_tag_t tag, int unsigned beat, int unsigned lane);
    logic [AXI_DATA_W-1:0] word = beat_word[tag.profile][tag.phase][LANES/LANES_PER_WORD*beat+lane/2];
    return fbp_lane_t'(lane % 2 ? word[63:32] : word[31:0]);
  endfunction

  // every enabled check of a committed slot against the decisions and the folded syndrome
  function automatic void check_result(fbp_result_header_t header, logic [DecisionBits-1:0] decision);
    longint key = job_key(header.patch, header.epoch, header.window_start);
    fbp_job_tags_t tags;
    logic [SyndromeBits-1:0] syndrome;
    logic [SyndromeBits-1:0] enables;
    logic [HistoryBits-1:0] history;
    int unsigned rounds = header.commit_rounds;
    if (!job_tags.exists(key)) begin
      fail($sformatf("result of patch %0d epoch %0d at %04h: no such job was sent", header.patch,
                     header.epoch, header.window_start));
      return;
    end
    tags = job_tags[key];
    syndrome = job_syndrome[key];
    enables = job_enables[key];
    history = job_history[key];
    if (rounds == 0 || rounds > job_window[key]) begin
      fail($sformatf("result of patch %0d at %04h commits %0d of %0d rounds", header.patch,
                     header.window_start, rounds, job_window[key]));
      return;
    end
    for (int s = 0; s < int'(rounds); s++) begin
      fbp_slot_tag_t tag = tags.tags[s];
      fbp_phase_header_t phase = header_of(tag);
      bit open = 0;
      bit enabled = 0;
      bit parity = 0;
      int unsigned det = 0;

      // decisions past the phase's mechanisms
      for (int m = int'(phase.mechanisms); m < int'(MECHS_PER_ROUND); m++)
      if (decision[MECHS_PER_ROUND*s+m])
        fail($sformatf("result of patch %0d at %04h: slot %0d mechanism %0d set past the phase's %0d",
                       header.patch, header.window_start, s, m, phase.mechanisms));

      for (int b = 0; b < int'(phase.beats); b++) begin
        for (int l = 0; l < int'(LANES); l++) begin
          fbp_lane_t lane = lane_of(tag, b, l);
          int t;
          if (!lane.valid) break;
          if (lane.first) begin
            if (open) close_check(header, s, det, enabled, parity);
            open = 1;
            det = lane.det;
            enabled = enables[DETS_PER_ROUND*s+det];
            parity = syndrome[DETS_PER_ROUND*s+det];
          end
          t = s - int'(lane.back);
          if (lane.back > tag.since_start) continue;
          if (lane.back > tag.since_swap && !lane.keep) continue;
          if (t >= 0 && lane.mech >= header_of(tags.tags[t]).mechanisms) continue;
          if (t < 0) parity ^= history[MECHS_PER_ROUND*(t+int'(HISTORY_ROUNDS))+lane.mech];
          else parity ^= decision[MECHS_PER_ROUND*t+lane.mech];
        end
      end
      if (open) close_check(header, s, det, enabled, parity);
    end
  endfunction

  function automatic void close_check(fbp_result_header_t header, int s, int unsigned det,
                                      bit enabled, bit parity);
    if (!enabled) return;
    checks_compared++;
    if (parity)
      fail($sformatf(
           "converged result of patch %0d epoch %0d at %04h: check of detector %0d in slot %0d unsatisfied",
           header.patch,
           header.epoch,
           header.window_start,
           det,
           s
           ));
  endfunction

  function automatic void take_result();
    fbp_result_header_t header = fbp_result_header_t'(result_packet[0]);
    logic [DecisionBits-1:0] decision = '0;
    longint key = job_key(header.patch, header.epoch, header.window_start);
    for (int k = 1; k < result_packet.size() && k <= int'(DecisionBits / FLIT_W); k++)
    decision[FLIT_W*(k-1)+:FLIT_W] = result_packet[k];
    if (header.converged) begin
      check_result(header, decision);
      converged_results++;
    end else begin
      failed_results++;
    end
    if (committed_epoch[header.patch] != header.epoch) begin
      committed[header.patch].delete();
      committed_epoch[header.patch] = header.epoch;
    end
    for (int s = 0; s < int'(header.commit_rounds) && s < int'(MAX_WINDOW); s++)
    committed[header.patch][(header.window_start+s)&16'hFFFF] =
        decision[MECHS_PER_ROUND*s+:MECHS_PER_ROUND];
    job_syndrome.delete(key);
    job_enables.delete(key);
    job_history.delete(key);
    job_tags.delete(key);
    job_window.delete(key);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < int'(CFG.engines); e++) job_packet[e].delete();
      result_packet.delete();
      job_syndrome.delete();
      job_enables.delete();
      job_history.delete();
      job_tags.delete();
      job_window.delete();
      for (int p = 0; p < int'(MAX_PATCHES); p++) begin
        committed[p].delete();
        committed_epoch[p] = '0;
      end
    end else begin
      for (int e = 0; e < int'(CFG.engines); e++) begin
        if (job_valid_i[e] && job_ready_i[e]) begin
          job_packet[e].push_back(job_flit_i[e].data);
          if (job_flit_i[e].last) begin
            take_job(e);
            job_packet[e].delete();
          end
        end
      end
      if (commit_valid_i && commit_ready_i) begin
        result_packet.push_back(commit_flit_i.data);
        if (commit_flit_i.last) begin
          take_result();
          result_packet.delete();
        end
      end
    end
  end

  initial bound = 1;

  final
    $display("syndrome check: %0d converged results, %0d enabled checks, %0d history rounds",
             converged_results, checks_compared, histories_compared);

  converged_reproduces_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mismatch_q)
  else $fatal(1, "syndrome check: %s", mismatch_text);

endmodule
