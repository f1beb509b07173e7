package tb_sched_store_pkg;

  import fbp_pkg::*;

  localparam int unsigned SLOTS = PROFILES;
  localparam int unsigned WORD_SPACE = 1 << 19;
  localparam int unsigned WORDS_PER_BEAT = 64;
  // posterior banks, and the bank stride of one round back
  localparam int unsigned BANK_COUNT = 160;
  localparam int unsigned ROUND_STRIDE = 289;
  localparam int unsigned KIND_SLOT_HEADER = 0;
  localparam int unsigned KIND_PHASE_HEADER = 1;
  localparam int unsigned KIND_DETECTORS = 2;
  localparam int unsigned KIND_BEATS = 3;
  localparam int unsigned KIND_PRIORS = 4;
  localparam int unsigned KIND_OBSERVABLES = 5;
  localparam int unsigned KIND_ACTIVATE = 7;

  // limits of a phase as the interface chapter gives them
  localparam int unsigned LIMIT_CHECKS = 288;
  localparam int unsigned LIMIT_DETS = 96;
  localparam int unsigned LIMIT_MECHS = 288;
  localparam int unsigned LIMIT_LANES = 864;
  localparam int unsigned LIMIT_BEATS = 7;
  localparam int unsigned LIMIT_CHECK_LANES = 12;
  // the beat table and the continued field keep room for eight beats
  localparam int unsigned IMAGE_BEAT_COUNT = 8;
  localparam int unsigned BEAT_TABLE_WORDS = LIMIT_BEATS * WORDS_PER_BEAT;
  localparam int unsigned BEAT_MAP_WORDS = IMAGE_BEAT_COUNT * WORDS_PER_BEAT;

  // one AXI write burst as the drivers send it
  class axi_burst;
    logic [AXI_ID_W-1:0] id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [63:0] data[$];
    logic [7:0] strb[$];
  endclass

  // random numbers, xorshift64* seeded from +seed
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'h2545_f491_4f6c_dd1d);
    if (rng_state == 0) begin
      rng_state = 64'h1;
    end
  endfunction

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return low + int'(rnd64() % span);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd_range(0, 99) < percent;
  endfunction

  // profile words addressed as AXI word addresses (awaddr >> 3)
  function automatic int unsigned word_addr(int unsigned slot, int unsigned phase,
                                            int unsigned kind, int unsigned index);
    return (slot << 17) | (phase << 14) | (kind << 11) | index;
  endfunction

  function automatic int unsigned table_words(int unsigned kind);
    case (kind)
      KIND_SLOT_HEADER, KIND_PHASE_HEADER, KIND_ACTIVATE: return 1;
      KIND_DETECTORS: return 288;
      KIND_BEATS: return BEAT_MAP_WORDS;
      KIND_PRIORS: return 24;
      KIND_OBSERVABLES: return 9;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned table_phase(int unsigned kind, int unsigned phase);
    return (kind == KIND_SLOT_HEADER || kind == KIND_ACTIVATE) ? 7 : phase;
  endfunction

  // golden images and the model of the store's own copy
  logic [63:0] gold[WORD_SPACE];
  logic [63:0] store[WORD_SPACE];
  bit slot_header_written[SLOTS];
  bit phase_header_written[SLOTS][PHASES];
  int unsigned continued_beats = 0;

  function automatic logic [31:0] lane_word(int unsigned mech, int unsigned back, bit first,
                                            bit keep, bit valid, int unsigned det);
    logic [31:0] word;
    word = '0;
    word[8:0] = mech[8:0];
    word[11:9] = back[2:0];
    word[12] = first;
    word[13] = keep;
    word[14] = valid;
    word[22:16] = det[6:0];
    return word;
  endfunction

  function automatic logic [15:0] term_word(int unsigned check, int unsigned offset, bit start_rule,
                                            int unsigned swap_rule, bit valid);
    logic [15:0] word;
    word = '0;
    word[8:0] = check[8:0];
    word[11:9] = offset[2:0];
    word[12] = start_rule;
    word[14:13] = swap_rule[1:0];
    word[15] = valid;
    return word;
  endfunction

  function automatic logic [63:0] phase_header_word(int unsigned checks, int unsigned dets,
                                                    int unsigned mechs, int unsigned beats,
                                                    logic [7:0] continued = '0);
    return {continued, beats[7:0], mechs[15:0], dets[15:0], checks[15:0]};
  endfunction

  function automatic int unsigned earlier(int unsigned phase, int unsigned steps,
                                          int unsigned phases);
    return int'(((int'(phase) - int'(steps)) % int'(phases) + int'(phases)) % int'(phases));
  endfunction

  // (mech - 289 back) mod 160
  function automatic int unsigned bank_key(int unsigned mech, int unsigned back);
    int key;
    key = (int'(mech) - int'(ROUND_STRIDE * back)) % int'(BANK_COUNT);
    return key < 0 ? int'(BANK_COUNT) + key : key;
  endfunction

  // the lowest mechanism of a key at a lookback
  function automatic int unsigned key_mech(int unsigned key, int unsigned back);
    return (key + ROUND_STRIDE * back) % BANK_COUNT;
  endfunction

  function automatic logic [31:0] garbage_lane();
    logic [31:0] word;
    word = 32'(rnd64());
    word[14] = 1'b0;
    return word;
  endfunction

  // a lane of a check, its bank key given and its mechanism and reach random
  function automatic logic [31:0] random_lane(int unsigned key, int unsigned read_mechs[7],
                                              bit first, int unsigned det);
    int unsigned back;
    int unsigned mech;
    back = rnd_range(0, MAX_LOOKBACK);
    mech = key_mech(key, back);
    if (mech + BANK_COUNT < read_mechs[back] && chance(50)) begin
      mech += BANK_COUNT;
    end
    return lane_word(mech, back, first, chance(50), 1'b1, det);
  endfunction

  function automatic void shuffle(ref int unsigned values[BANK_COUNT], input int unsigned count);
    for (int i = int'(count) - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned t;
      j = rnd_range(0, i);
      t = values[i];
      values[i] = values[j];
      values[j] = t;
    end
  endfunction

  // a golden image that passes every check; counts of zero pick random values
  function automatic void gen_image(int unsigned slot, int unsigned phases,
                                    int unsigned checks[PHASES], int unsigned dets[PHASES],
                                    int unsigned mechs[PHASES], int unsigned beats[PHASES],
                                    bit splits = 1);
    int unsigned c[PHASES];
    int unsigned d[PHASES];
    int unsigned m[PHASES];
    int unsigned b[PHASES];
    logic [63:0] header;
    if (phases == 0) begin
      phases = rnd_range(1, PHASES);
    end
    for (int p = 0; p < PHASES; p++) begin
      c[p] = checks[p] != 0 ? checks[p] : rnd_range(1, LIMIT_CHECKS);
      d[p] = dets[p] != 0 ? dets[p] : rnd_range(1, LIMIT_DETS);
      m[p] = mechs[p] != 0 ? mechs[p] : rnd_range(BANK_COUNT, LIMIT_MECHS);
      b[p] = beats[p] != 0 ? beats[p] : rnd_range(1, LIMIT_BEATS);
    end

    header = rnd64();
    header[3:0] = phases[3:0];
    gold[word_addr(slot, 7, KIND_SLOT_HEADER, 0)] = header;

    for (int p = 0; p < PHASES; p++) begin
      int unsigned det_order[BANK_COUNT];
      int unsigned det_next;
      int unsigned read_mechs[7];
      int unsigned lanes_left;
      int unsigned carry;
      int unsigned carry_det;
      logic [7:0] continued;

      for (int w = 0; w < 24; w++) begin
        gold[word_addr(slot, p, KIND_PRIORS, w)] = rnd64();
      end
      for (int w = 0; w < 9; w++) begin
        gold[word_addr(slot, p, KIND_OBSERVABLES, w)] = rnd64();
      end

      // beats: checks of 1 to 12 lanes, every valid lane of a beat in its own bank and every
      // check with a detector of its own, until the phase runs out of detectors or lanes; a full
      // beat before the last may continue its last check into the next beat
      for (int i = 0; i < int'(BANK_COUNT); i++) begin
        det_order[i] = i;
      end
      shuffle(det_order, d[p]);
      for (int k = 0; k <= MAX_LOOKBACK; k++) begin
        read_mechs[k] = p < int'(phases) ? m[earlier(p, k, phases)] : 0;
      end
      det_next = 0;
      lanes_left = LIMIT_LANES;
      carry = 0;
      carry_det = 0;
      continued = '0;
      for (int beat = 0; beat < LIMIT_BEATS; beat++) begin
        logic [31:0] lanes[LANES];
        if (p < int'(phases) && beat < int'(b[p])) begin
          int unsigned banks[BANK_COUNT];
          int unsigned filled;
          int unsigned count;
          bit split;
          for (int i = 0; i < int'(BANK_COUNT); i++) begin
            banks[i] = i;
          end
          for (int i = 0; i < LANES; i++) begin
            lanes[i] = garbage_lane();
          end
          shuffle(banks, BANK_COUNT);
          split = splits && beat + 1 < int'(b[p]) && chance(30) && lanes_left >= LANES + 1;
          count = chance(10) ? 0 : (chance(20) ? LANES : rnd_range(1, LANES));
          if (split) begin
            count = LANES;
          end
          if (count > carry + lanes_left) begin
            count = carry + lanes_left;
          end
          if (count < carry) begin
            count = carry;
          end
          filled = 0;
          for (int i = 0; i < int'(carry); i++) begin
            lanes[filled] = random_lane(banks[filled], read_mechs, 1'b0, carry_det);
            filled++;
          end
          carry = 0;
          while (filled < count && det_next < d[p]) begin
            int unsigned size;
            int unsigned det;
            det = det_order[det_next];
            det_next++;
            size = rnd_range(1, LIMIT_CHECK_LANES);
            if (split && count - filled < LIMIT_CHECK_LANES && lanes_left > count - filled) begin
              // this check crosses into the next beat
              size = count - filled;
              carry = rnd_range(1, LIMIT_CHECK_LANES - size);
              if (carry > lanes_left - size) begin
                carry = lanes_left - size;
              end
              carry_det = det;
            end else if (size > count - filled) begin
              size = count - filled;
            end
            for (int i = 0; i < int'(size); i++) begin
              lanes[filled] = random_lane(banks[filled], read_mechs, i == 0, det);
              filled++;
            end
            lanes_left -= size + carry;
          end
          if (carry != 0) begin
            continued[beat] = 1'b1;
            continued_beats++;
          end
        end else begin
          for (int l = 0; l < LANES; l++) begin
            lanes[l] = 32'(rnd64());
          end
        end
        for (int w = 0; w < WORDS_PER_BEAT; w++) begin
          gold[word_addr(slot, p, KIND_BEATS, WORDS_PER_BEAT*beat+w)] = {lanes[2*w+1], lanes[2*w]};
        end
      end
      for (int w = BEAT_TABLE_WORDS; w < BEAT_MAP_WORDS; w++) begin
        gold[word_addr(slot, p, KIND_BEATS, w)] = rnd64();
      end
      if (p < int'(phases)) begin
        gold[word_addr(slot, p, KIND_PHASE_HEADER, 0)] =
            phase_header_word(c[p], d[p], m[p], b[p], continued);
      end else begin
        gold[word_addr(slot, p, KIND_PHASE_HEADER, 0)] = rnd64();
      end

      // detector terms
      for (int w = 0; w < 288; w++) begin
        logic [63:0] word;
        word = rnd64();
        if (p < int'(phases) && w < 3 * int'(d[p])) begin
          for (int t = 0; t < TERMS_PER_WORD; t++) begin
            if (chance(70)) begin
              int unsigned offset;
              offset = rnd_range(0, MAX_LOOKBACK);
              word[16*t+:16] = term_word(
                  rnd_range(
                      0, c[earlier(p, offset, phases)] - 1
                  ),
                  offset,
                  chance(
                      50
                  ),
                  rnd_range(
                      0, 2
                  ),
                  1'b1
              );
            end else begin
              word[16*t+15] = 1'b0;
            end
          end
        end
        gold[word_addr(slot, p, KIND_DETECTORS, w)] = word;
      end
    end
  endfunction

  // an image at every limit of a phase: 288 checks, 96 detectors of nine lanes each, 288
  // mechanisms and 864 lanes in 7 beats, packed in lane order so that a check that crosses a
  // beat is split; term checks and lane mechanisms reach the last index
  function automatic void gen_limit_image(int unsigned slot, int unsigned phases);
    logic [63:0] header;
    header = rnd64();
    header[3:0] = phases[3:0];
    gold[word_addr(slot, 7, KIND_SLOT_HEADER, 0)] = header;
    for (int p = 0; p < PHASES; p++) begin
      logic [31:0] lanes[LIMIT_BEATS*LANES];
      logic [7:0] continued;
      for (int w = 0; w < 24; w++) begin
        gold[word_addr(slot, p, KIND_PRIORS, w)] = rnd64();
      end
      for (int w = 0; w < 9; w++) begin
        gold[word_addr(slot, p, KIND_OBSERVABLES, w)] = rnd64();
      end
      for (int i = 0; i < LIMIT_BEATS * LANES; i++) begin
        lanes[i] = garbage_lane();
      end
      continued = '0;
      for (int i = 0; i < LIMIT_LANES; i++) begin
        int unsigned det;
        int unsigned back;
        int unsigned mech;
        det = i / 9;
        back = i % LANES == LANES - 1 ? 0 : rnd_range(0, MAX_LOOKBACK);
        // the lane's position in its beat is its bank key
        mech = key_mech(i % LANES, back);
        if (mech + BANK_COUNT < LIMIT_MECHS && chance(50)) begin
          mech += BANK_COUNT;
        end
        if (i % LANES == LANES - 1) begin
          mech = LIMIT_MECHS - 1;
        end
        lanes[i] = lane_word(mech, back, i % 9 == 0, chance(50), 1'b1, det);
        if (i % LANES == LANES - 1 && (i + 1) % 9 != 0) begin
          continued[i/LANES] = 1'b1;
        end
      end
      for (int w = 0; w < int'(BEAT_TABLE_WORDS); w++) begin
        gold[word_addr(slot, p, KIND_BEATS, w)] = {lanes[2*w+1], lanes[2*w]};
      end
      for (int w = BEAT_TABLE_WORDS; w < BEAT_MAP_WORDS; w++) begin
        gold[word_addr(slot, p, KIND_BEATS, w)] = rnd64();
      end
      gold[word_addr(slot, p, KIND_PHASE_HEADER, 0)] =
          phase_header_word(LIMIT_CHECKS, LIMIT_DETS, LIMIT_MECHS, LIMIT_BEATS, continued);
      for (int w = 0; w < 288; w++) begin
        logic [63:0] word;
        word = '0;
        for (int t = 0; t < TERMS_PER_WORD; t++) begin
          word[16*t+:16] = term_word(chance(10) ? LIMIT_CHECKS - 1 : rnd_range(0, LIMIT_CHECKS - 1),
                                     rnd_range(0, MAX_LOOKBACK), chance(50), rnd_range(0, 2), 1'b1);
        end
        gold[word_addr(slot, p, KIND_DETECTORS, w)] = word;
      end
    end
  endfunction

  function automatic void gen_random_image(int unsigned slot);
    int unsigned zeros[PHASES];
    for (int p = 0; p < PHASES; p++) begin
      zeros[p] = 0;
    end
    gen_image(slot, 0, zeros, zeros, zeros, zeros);
  endfunction

  // the load-time checks, straight from the interface chapter
  function automatic int unsigned model_check(int unsigned slot);
    bit fault[7];
    int unsigned phases;
    int unsigned checks[PHASES];
    int unsigned dets[PHASES];
    int unsigned mechs[PHASES];
    int unsigned beats[PHASES];
    logic [7:0] continued[PHASES];
    logic [63:0] header;

    for (int i = 0; i < 7; i++) begin
      fault[i] = 0;
    end
    header = slot_header_written[slot] ? store[word_addr(slot, 7, KIND_SLOT_HEADER, 0)] : '0;
    phases = 32'(header[3:0]);
    if (phases < 1 || phases > PHASES) begin
      return 3;
    end
    for (int p = 0; p < PHASES; p++) begin
      header = phase_header_written[slot][p] ? store[word_addr(slot, p, KIND_PHASE_HEADER, 0)] : '0;
      checks[p] = 32'(header[15:0]);
      dets[p] = 32'(header[31:16]);
      mechs[p] = 32'(header[47:32]);
      beats[p] = 32'(header[55:48]);
      continued[p] = header[63:56];
    end

    for (int p = 0; p < int'(phases); p++) begin
      int unsigned term_words;
      int unsigned valid_lanes;
      int unsigned run;
      int unsigned open_det;
      bit det_used[128];
      for (int i = 0; i < 128; i++) begin
        det_used[i] = 0;
      end
      if (checks[p] > LIMIT_CHECKS || dets[p] > LIMIT_DETS || mechs[p] > LIMIT_MECHS) begin
        fault[6] = 1;
      end
      valid_lanes = 0;
      run = 0;
      open_det = 0;
      if (beats[p] < 1 || beats[p] > LIMIT_BEATS) begin
        fault[3] = 1;
      end else begin
        // a continued flag on the last beat or past it
        for (int beat = int'(beats[p]) - 1; beat < int'(IMAGE_BEAT_COUNT); beat++) begin
          if (continued[p][beat]) begin
            fault[5] = 1;
          end
        end
        for (int beat = 0; beat < int'(beats[p]); beat++) begin
          bit used[BANK_COUNT];
          bit seen_invalid;
          bit follows;
          follows = beat > 0 && continued[p][beat-1];
          for (int i = 0; i < int'(BANK_COUNT); i++) begin
            used[i] = 0;
          end
          seen_invalid = 0;
          if (!follows) begin
            run = 0;
          end
          for (int l = 0; l < LANES; l++) begin
            logic [63:0] word;
            logic [31:0] lane;
            int unsigned mech;
            int unsigned back;
            int unsigned det;
            bit first;
            bit valid;
            word  = store[word_addr(slot, p, KIND_BEATS, WORDS_PER_BEAT*beat+l/2)];
            lane  = (l % 2 == 1) ? word[63:32] : word[31:0];
            mech  = 32'(lane[8:0]);
            back  = 32'(lane[11:9]);
            first = lane[12];
            valid = lane[14];
            det   = 32'(lane[22:16]);
            if (l == 0 && follows && !(valid && !first && det == open_det)) begin
              fault[5] = 1;
            end
            if (!valid) begin
              // a continued beat is full
              if (continued[p][beat]) begin
                fault[5] = 1;
              end
              seen_invalid = 1;
              continue;
            end
            valid_lanes++;
            if (seen_invalid) begin
              fault[5] = 1;
            end
            if (l == 0 && !follows && !first) begin
              fault[5] = 1;
            end
            run = first ? 1 : run + 1;
            if (run > LIMIT_CHECK_LANES) begin
              fault[5] = 1;
            end
            if (first) begin
              open_det = det;
              if (det_used[det]) begin
                fault[5] = 1;
              end
              det_used[det] = 1;
            end
            if (det >= dets[p]) begin
              fault[2] = 1;
            end
            if (back > MAX_LOOKBACK) begin
              fault[4] = 1;
            end else begin
              int unsigned key;
              if (mech >= mechs[earlier(p, back, phases)]) begin
                fault[2] = 1;
              end
              key = bank_key(mech, back);
              if (used[key]) begin
                fault[1] = 1;
              end
              used[key] = 1;
            end
          end
        end
      end
      if (valid_lanes > LIMIT_LANES) begin
        fault[6] = 1;
      end

      term_words = dets[p] >= LIMIT_DETS ? 288 : 3 * dets[p];
      for (int w = 0; w < int'(term_words); w++) begin
        logic [63:0] word;
        word = store[word_addr(slot, p, KIND_DETECTORS, w)];
        for (int t = 0; t < TERMS_PER_WORD; t++) begin
          logic [15:0] term;
          term = word[16*t+:16];
          if (term[15]) begin
            if (term[11:9] > 3'(MAX_LOOKBACK)) begin
              fault[4] = 1;
            end else if (32'(term[8:0]) >= checks[earlier(p, 32'(term[11:9]), phases)]) begin
              fault[2] = 1;
            end
          end
        end
      end
    end

    for (int code = 1; code <= 6; code++) begin
      if (fault[code]) begin
        return code;
      end
    end
    return 0;
  endfunction

endpackage
