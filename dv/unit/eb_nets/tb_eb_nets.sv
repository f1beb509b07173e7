module tb_eb_nets;
  import fbp_pkg::*;

  localparam int unsigned CONFIGS = 2;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned SINKS = MAX_ENGINES + 2;
  localparam int unsigned FORMER = MAX_ENGINES;
  localparam int unsigned COMMIT = MAX_ENGINES + 1;

  // three engines with short channels, so absent ports are covered
  localparam fbp_cfg_t SMALL_CFG = '{
      patches: 8,
      window_rounds: 8,
      engines: 3,
      msg_width: 6,
      job_stages: 1,
      table_stages: 2,
      result_stages: 2
  };

  logic clk;
  logic rst_n;
  int unsigned cycle;

  // reset falls after time zero, so flops that start from random values see its edge
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    cycle = 0;
    #1 rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_eb_nets: watchdog expired at cycle %0d", cycle);
    end
  end

  // stimulus knobs
  int unsigned send_percent;
  int unsigned take_percent;
  logic offer_in_reset;
  logic stop_new;
  logic [MAX_ENGINES-1:0] engine_blocked;
  logic [SINKS-1:0] sink_blocked;

  initial begin
    send_percent   = 0;
    take_percent   = 0;
    offer_in_reset = 1'b0;
    stop_new       = 1'b0;
    engine_blocked = '0;
    sink_blocked   = '0;
  end

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // status gathered from every configuration
  logic [CONFIGS-1:0] idle;
  logic [CONFIGS-1:0] job_full_seen;
  wire [31:0] job_packets[CONFIGS];
  wire [31:0] job_dropped[CONFIGS];
  wire [31:0] result_packets[CONFIGS];
  wire [31:0] table_flits[CONFIGS];
  wire [31:0] store_accepts[CONFIGS];
  wire [31:0] sink_deliveries[CONFIGS][SINKS];
  wire [31:0] table_stages[CONFIGS];

  for (genvar c = 0; c < CONFIGS; c++) begin : g_config
    localparam fbp_cfg_t CFG = (c == 0) ? FBP_DEFAULT_CFG : SMALL_CFG;
    localparam int unsigned ENGINES = CFG.engines;
    localparam int unsigned JOB_CAPACITY = 2 * CFG.job_stages;
    localparam int unsigned PIPE = CFG.job_stages;

    // job subnetwork
    logic          [MAX_ENGINES-1:0] job_valid;
    logic          [MAX_ENGINES-1:0] job_ready;
    fbp_job_flit_t [MAX_ENGINES-1:0] job_flit;
    logic          [MAX_ENGINES-1:0] engine_valid;
    logic          [MAX_ENGINES-1:0] engine_ready;
    fbp_job_flit_t [MAX_ENGINES-1:0] engine_flit;
    logic          [MAX_ENGINES-1:0] drain;

    fbp_eb_job_net #(
        .CFG(CFG)
    ) u_job_net (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .job_valid_i   (job_valid),
        .job_ready_o   (job_ready),
        .job_flit_i    (job_flit),
        .engine_valid_o(engine_valid),
        .engine_ready_i(engine_ready),
        .engine_flit_o (engine_flit),
        .drain_o       (drain)
    );

    // one packet stream per engine, engine receivers and model
    fbp_job_flit_t                             job_expected     [MAX_ENGINES] [$];
    int unsigned                               job_left         [MAX_ENGINES];
    int unsigned                               job_index        [MAX_ENGINES];
    int unsigned                               job_length       [MAX_ENGINES];
    int unsigned                               job_packet_count;
    int unsigned                               job_drop_count;
    int unsigned                               occupancy        [MAX_ENGINES];
    int unsigned                               unsent           [MAX_ENGINES];
    logic          [MAX_ENGINES-1:0][PIPE-1:0] drain_pipe;
    logic                                      full_seen;

    function automatic fbp_job_flit_t job_make(input int unsigned index, input int unsigned length,
                                               input engine_t dest);
      fbp_job_flit_t flit;
      flit.data = {$urandom, $urandom, 16'(job_packet_count), 8'(index), 8'(length), $urandom};
      flit.last = index + 1 == length;
      flit.dest = dest;
      return flit;
    endfunction

    function automatic int unsigned popcount(input logic [PIPE-1:0] bits);
      int unsigned total = 0;
      for (int i = 0; i < PIPE; i++) begin
        total += int'(bits[i]);
      end
      return total;
    endfunction

    // a new packet for engine e, offered from the next edge
    task automatic job_start(input int e);
      job_length[e] = 1 + $urandom % MAX_JOB_FLITS;
      job_index[e]  = 0;
      job_left[e]   = job_length[e];
      job_flit[e]  <= job_make(0, job_length[e], engine_t'(e));
      job_valid[e] <= 1'b1;
      if (e < ENGINES) begin
        occupancy[e] += job_length[e];
        unsent[e] += job_length[e];
      end
    endtask

    initial begin
      forever begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          for (int e = 0; e < MAX_ENGINES; e++) begin
            job_expected[e].delete();
            occupancy[e] = 0;
            unsent[e]    = 0;
            job_left[e]  = 0;
            job_valid[e] <= 1'b0;
            if (offer_in_reset) begin
              job_start(e);
            end
          end
          drain_pipe   <= '0;
          engine_ready <= '0;
        end else begin
          // engine ports
          for (int e = 0; e < MAX_ENGINES; e++) begin
            if (e >= ENGINES && (engine_valid[e] || drain[e] || job_ready[e])) begin
              $fatal(1, "tb_eb_nets: absent engine %0d is active", e);
            end
            if (drain[e] != (engine_valid[e] && engine_ready[e])) begin
              $fatal(1, "tb_eb_nets: drain pulse of engine %0d does not match its handshake", e);
            end
            if (engine_valid[e] && engine_ready[e]) begin
              if (job_expected[e].size() == 0) begin
                $fatal(1, "tb_eb_nets: engine %0d received a job flit nobody sent", e);
              end
              if (engine_flit[e] != job_expected[e][0]) begin
                $fatal(1, "tb_eb_nets: engine %0d received %h, expected %h", e, engine_flit[e],
                       job_expected[e][0]);
              end
              void'(job_expected[e].pop_front());
            end
          end

          // window manager side, flits offered to an absent engine are never taken
          for (int e = 0; e < MAX_ENGINES; e++) begin
            if (job_valid[e] && job_ready[e]) begin
              job_expected[e].push_back(job_flit[e]);
              unsent[e] -= 1;
              if (job_flit[e].last) begin
                job_packet_count <= job_packet_count + 1;
              end
              job_left[e] -= 1;
              job_index[e] += 1;
            end

            if (e >= ENGINES) begin
              if (job_valid[e] && job_left[e] != 0) begin
                job_drop_count <= job_drop_count + 1;
              end
              job_left[e] = 0;
              if (!stop_new && chance(send_percent)) begin
                job_start(e);
              end else begin
                job_valid[e] <= 1'b0;
              end
            end else if (!job_valid[e] || job_ready[e]) begin
              if (job_left[e] == 0) begin
                if (!stop_new && chance(send_percent)) begin
                  job_start(e);
                end else begin
                  job_valid[e] <= 1'b0;
                end
              end else if (chance(send_percent) || stop_new) begin
                job_flit[e]  <= job_make(job_index[e], job_length[e], engine_t'(e));
                job_valid[e] <= 1'b1;
              end else begin
                job_valid[e] <= 1'b0;
              end
            end
          end

          // occupancy as the scheduler keeps it: up by the length, down by delayed drain pulses
          for (int e = 0; e < ENGINES; e++) begin
            occupancy[e] -= int'(drain_pipe[e][PIPE-1]);
            if (job_expected[e].size() > JOB_CAPACITY) begin
              $fatal(1, "tb_eb_nets: %0d flits in the channel of engine %0d",
                     job_expected[e].size(), e);
            end
            if (job_expected[e].size() == JOB_CAPACITY) begin
              full_seen <= 1'b1;
            end
          end

          for (int e = 0; e < MAX_ENGINES; e++) begin
            for (int i = PIPE - 1; i > 0; i--) begin
              drain_pipe[e][i] <= drain_pipe[e][i-1];
            end
            drain_pipe[e][0] <= drain[e];
            engine_ready[e] <= !engine_blocked[e] && chance(
                e == 1 ? take_percent / 3 : take_percent
            );
          end
        end
      end
    end

    initial begin
      job_packet_count = 0;
      job_drop_count   = 0;
      full_seen        = 1'b0;
    end

    // count equals flits in the channel, flits not yet sent and drain pulses in the pipe
    task automatic test_r7_occupancy();
      for (int e = 0; e < ENGINES; e++) begin
        if (occupancy[e] != job_expected[e].size() + unsent[e] + popcount(drain_pipe[e])) begin
          $fatal(
              1,
              "tb_eb_nets: occupancy of engine %0d is %0d, %0d in flight, %0d unsent, %0d in the pipe",
              e, occupancy[e], job_expected[e].size(), unsent[e], popcount(drain_pipe[e]));
        end
      end
    endtask

    always @(negedge clk) begin
      if (rst_n && cycle != 0) begin
        test_r7_occupancy();
      end
    end

    // result subnetwork
    logic             [MAX_ENGINES-1:0] result_valid;
    logic             [MAX_ENGINES-1:0] result_ready;
    fbp_result_flit_t [MAX_ENGINES-1:0] result_flit;
    logic                               commit_valid;
    logic                               commit_ready;
    fbp_result_flit_t                   commit_flit;

    fbp_eb_result_net #(
        .CFG(CFG)
    ) u_result_net (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .engine_valid_i(result_valid),
        .engine_ready_o(result_ready),
        .engine_flit_i (result_flit),
        .commit_valid_o(commit_valid),
        .commit_ready_i(commit_ready),
        .commit_flit_o (commit_flit)
    );

    fbp_result_flit_t result_expected     [MAX_ENGINES] [$];
    int unsigned      result_left         [MAX_ENGINES];
    int unsigned      result_index        [MAX_ENGINES];
    int unsigned      result_length       [MAX_ENGINES];
    int unsigned      result_serial       [MAX_ENGINES];
    int unsigned      result_packet_count;
    logic             packet_open;
    engine_t          packet_source;

    function automatic fbp_result_flit_t result_make(input engine_t engine);
      fbp_result_flit_t flit;
      flit.data = {
        $urandom,
        $urandom,
        16'(result_serial[engine]),
        8'(engine),
        8'(result_index[engine]),
        $urandom
      };
      flit.last = result_index[engine] + 1 == result_length[engine];
      // the subnetwork writes the source, so the sender leaves noise there
      flit.source = engine_t'($urandom);
      return flit;
    endfunction

    initial begin
      forever begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          for (int e = 0; e < MAX_ENGINES; e++) begin
            result_expected[e].delete();
            result_left[e]   = 0;
            result_index[e]  = 0;
            result_serial[e] = 0;
            result_valid[e] <= 1'b0;
            if (offer_in_reset && e < ENGINES) begin
              result_length[e] = 1 + $urandom % MAX_RESULT_FLITS;
              result_left[e]   = result_length[e];
              result_flit[e]  <= result_make(engine_t'(e));
              result_valid[e] <= 1'b1;
            end
          end
          commit_ready <= 1'b0;
          packet_open = 1'b0;
        end else begin
          // commit side
          if (commit_valid && commit_ready) begin
            if (int'(commit_flit.source) >= ENGINES) begin
              $fatal(1, "tb_eb_nets: result flit from absent engine %0d", commit_flit.source);
            end
            if (packet_open && commit_flit.source != packet_source) begin
              $fatal(1, "tb_eb_nets: engine %0d's packet interleaved with engine %0d's",
                     commit_flit.source, packet_source);
            end
            if (result_expected[commit_flit.source].size() == 0) begin
              $fatal(1, "tb_eb_nets: result flit from engine %0d that it never sent",
                     commit_flit.source);
            end
            if (commit_flit.data != result_expected[commit_flit.source][0].data ||
                  commit_flit.last != result_expected[commit_flit.source][0].last) begin
              $fatal(1, "tb_eb_nets: result flit %h from engine %0d, expected %h", commit_flit.data,
                     commit_flit.source, result_expected[commit_flit.source][0].data);
            end
            void'(result_expected[commit_flit.source].pop_front());
            packet_open   = !commit_flit.last;
            packet_source = commit_flit.source;
            if (commit_flit.last) begin
              result_packet_count <= result_packet_count + 1;
            end
          end
          commit_ready <= chance(take_percent);

          // engine side
          for (int e = 0; e < MAX_ENGINES; e++) begin
            if (e >= ENGINES) begin
              if (result_ready[e]) begin
                $fatal(1, "tb_eb_nets: absent engine %0d is ready for results", e);
              end
            end else begin
              if (result_valid[e] && result_ready[e]) begin
                result_expected[e].push_back(result_flit[e]);
                result_left[e] -= 1;
                result_index[e] += 1;
                if (result_left[e] == 0) begin
                  result_serial[e] += 1;
                end
              end
              if (!result_valid[e] || result_ready[e]) begin
                if (result_left[e] == 0 && !stop_new && chance(send_percent)) begin
                  result_length[e] = 1 + $urandom % MAX_RESULT_FLITS;
                  result_left[e]   = result_length[e];
                  result_index[e]  = 0;
                end
                if (result_left[e] != 0 && (stop_new || chance(send_percent))) begin
                  result_flit[e]  <= result_make(engine_t'(e));
                  result_valid[e] <= 1'b1;
                end else begin
                  result_valid[e] <= 1'b0;
                end
              end
            end
          end
        end
      end
    end

    initial result_packet_count = 0;

    // table subnetwork
    logic                        store_valid;
    logic                        store_ready;
    fbp_table_flit_t             store_flit;
    logic            [SINKS-1:0] sink_valid;
    logic            [SINKS-1:0] sink_ready;
    fbp_table_flit_t [SINKS-1:0] sink_flit;

    fbp_eb_table_net #(
        .CFG(CFG)
    ) u_table_net (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .store_valid_i (store_valid),
        .store_ready_o (store_ready),
        .store_flit_i  (store_flit),
        .walker_valid_o(sink_valid[MAX_ENGINES-1:0]),
        .walker_ready_i(sink_ready[MAX_ENGINES-1:0]),
        .walker_flit_o (sink_flit[MAX_ENGINES-1:0]),
        .former_valid_o(sink_valid[FORMER]),
        .former_ready_i(sink_ready[FORMER]),
        .former_flit_o (sink_flit[FORMER]),
        .commit_valid_o(sink_valid[COMMIT]),
        .commit_ready_i(sink_ready[COMMIT]),
        .commit_flit_o (sink_flit[COMMIT])
    );

    // every flit the store offers is owed to every live sink, in order
    fbp_table_flit_t table_expected[SINKS] [$];
    int unsigned     table_count;
    int unsigned     accept_count;
    int unsigned     delivery_count[SINKS];

    function automatic logic sink_live(input int unsigned sink);
      return sink >= MAX_ENGINES || sink < ENGINES;
    endfunction

    function automatic fbp_table_flit_t table_make();
      fbp_table_flit_t flit;
      flit.kind    = fbp_table_kind_e'($urandom % 8);
      flit.profile = profile_t'($urandom);
      flit.phase   = phase_t'($urandom);
      flit.index   = TABLE_INDEX_W'(table_count);
      flit.data    = {$urandom, $urandom};
      return flit;
    endfunction

    task automatic table_offer();
      fbp_table_flit_t flit;
      flit = table_make();
      store_flit  <= flit;
      store_valid <= 1'b1;
      table_count += 1;
      for (int s = 0; s < SINKS; s++) begin
        if (sink_live(s)) begin
          table_expected[s].push_back(flit);
        end
      end
    endtask

    initial begin
      forever begin
        @(posedge clk or negedge rst_n);
        if (!rst_n) begin
          for (int s = 0; s < SINKS; s++) begin
            table_expected[s].delete();
          end
          sink_ready  <= '0;
          store_valid <= 1'b0;
          if (offer_in_reset) begin
            table_offer();
          end
        end else begin
          for (int s = 0; s < SINKS; s++) begin
            if (!sink_live(s) && sink_valid[s]) begin
              $fatal(1, "tb_eb_nets: absent walker %0d is offered a table flit", s);
            end
            if (sink_valid[s] && sink_ready[s]) begin
              if (table_expected[s].size() == 0) begin
                $fatal(1, "tb_eb_nets: table sink %0d received a flit nobody sent", s);
              end
              if (sink_flit[s] != table_expected[s][0]) begin
                $fatal(1, "tb_eb_nets: table sink %0d received %h, expected %h", s, sink_flit[s],
                       table_expected[s][0]);
              end
              void'(table_expected[s].pop_front());
              delivery_count[s] += 1;
            end
            sink_ready[s] <= !sink_blocked[s] && chance(s == 0 ? take_percent / 4 : take_percent);
          end

          if (store_valid && store_ready) begin
            accept_count += 1;
          end
          if (!store_valid || store_ready) begin
            if (!stop_new && chance(send_percent)) begin
              table_offer();
            end else begin
              store_valid <= 1'b0;
            end
          end
        end
      end
    end

    initial begin
      table_count  = 0;
      accept_count = 0;
      for (int s = 0; s < SINKS; s++) begin
        delivery_count[s] = 0;
      end
    end

    // nothing offered or accepted while reset is asserted
    always @(negedge clk) begin
      if (!rst_n && (job_ready != '0 || engine_valid != '0 || result_ready != '0 || commit_valid ||
                     store_ready || sink_valid != '0)) begin
        $fatal(1, "tb_eb_nets: configuration %0d active in reset (%b %b %b %b %b %b)", c,
               job_ready, engine_valid, result_ready, commit_valid, store_ready, sink_valid);
      end
    end

    always_comb begin
      idle[c] = result_valid == '0 && !store_valid && !commit_valid &&
          engine_valid == '0 && sink_valid == '0;
      for (int e = 0; e < MAX_ENGINES; e++) begin
        idle[c] &= job_expected[e].size() == 0 && result_expected[e].size() == 0 &&
            occupancy[e] == 0 && (e >= ENGINES || !job_valid[e]);
      end
      for (int s = 0; s < SINKS; s++) begin
        idle[c] &= table_expected[s].size() == 0;
      end
    end

    assign job_full_seen[c]  = full_seen;
    assign job_packets[c]    = job_packet_count;
    assign job_dropped[c]    = job_drop_count;
    assign result_packets[c] = result_packet_count;
    assign table_flits[c]    = table_count;
    assign store_accepts[c]  = accept_count;
    assign table_stages[c]   = CFG.table_stages;
    for (genvar s = 0; s < SINKS; s++) begin : g_sink
      assign sink_deliveries[c][s] = delivery_count[s];
    end
  end

  // the fairness and channel checkers watch every arbiter and channel inside the subnetworks
  bind fbp_eb_arbiter fbp_eb_arbiter_check #(
      .flit_t (flit_t),
      .INPUTS (INPUTS),
      .INDEX_W(INDEX_W)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_i  (in_ready_o),
      .in_flit_i   (in_flit_i),
      .in_last_i   (in_last_i),
      .out_valid_i (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_flit_i  (out_flit_o),
      .out_source_i(out_source_o)
  );

  bind fbp_eb_channel fbp_eb_channel_check #(
      .flit_t(flit_t),
      .STAGES(STAGES)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .watch_i    ('0),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready_o),
      .in_flit_i  (in_flit_i),
      .out_valid_i(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_flit_i (out_flit_o),
      .drain_i    (drain_o)
  );

  task automatic run(input int unsigned cycles, input int unsigned send_p,
                     input int unsigned take_p);
    send_percent = send_p;
    take_percent = take_p;
    repeat (cycles) @(posedge clk);
  endtask

  // reset asserted between clock edges
  task automatic reset_mid_cycle();
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain_all(input string name);
    stop_new       = 1'b1;
    engine_blocked = '0;
    sink_blocked   = '0;
    take_percent   = 100;
    for (int wait_cycles = 0; idle != '1; wait_cycles++) begin
      if (wait_cycles > 2000) begin
        $fatal(1, "tb_eb_nets: %s left traffic in the subnetworks (idle %b)", name, idle);
      end
      @(posedge clk);
    end
    stop_new = 1'b0;
  endtask

  // a blocked engine fills its own channel, and the count still matches
  task automatic test_r7_channel_full();
    engine_blocked = 4'b0001;
    run(600, 90, 70);
    if (job_full_seen != '1) begin
      $fatal(1, "tb_eb_nets: a blocked job channel never filled (%b)", job_full_seen);
    end
    drain_all("r7 occupancy");
  endtask

  // a stalled replica holds the store back by its buffers only, and the others keep going
  task automatic test_slow_replica();
    int unsigned accepted [CONFIGS];
    int unsigned delivered[CONFIGS] [SINKS];
    int unsigned depth;
    drain_all("slow replica setup");
    for (int c = 0; c < CONFIGS; c++) begin
      accepted[c] = store_accepts[c];
      for (int s = 0; s < SINKS; s++) begin
        delivered[c][s] = sink_deliveries[c][s];
      end
    end
    sink_blocked = '0;
    sink_blocked[0] = 1'b1;
    run(200, 100, 100);
    for (int c = 0; c < CONFIGS; c++) begin
      depth = 2 * table_stages[c] + 2;
      if (store_accepts[c] - accepted[c] != depth) begin
        $fatal(1, "tb_eb_nets: store moved %0d flits past a stalled replica, expected %0d",
               store_accepts[c] - accepted[c], depth);
      end
      if (sink_deliveries[c][0] != delivered[c][0]) begin
        $fatal(1, "tb_eb_nets: the stalled replica received a flit");
      end
      if (sink_deliveries[c][FORMER] - delivered[c][FORMER] < depth) begin
        $fatal(1, "tb_eb_nets: the former received %0d flits beside a stalled replica",
               sink_deliveries[c][FORMER] - delivered[c][FORMER]);
      end
    end
    drain_all("slow replica");
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    // senders offer from the first cycle after reset
    offer_in_reset = 1'b1;
    send_percent   = 100;
    take_percent   = 100;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // random traffic and backpressure on every port
    run(3000, 60, 60);
    run(3000, 90, 25);
    run(3000, 25, 90);
    run(3000, 100, 100);

    test_r7_channel_full();
    test_slow_replica();

    // reset in mid-traffic
    run(500, 80, 40);
    reset_mid_cycle();
    run(3000, 70, 60);
    offer_in_reset = 1'b0;
    run(200, 90, 30);
    reset_mid_cycle();
    run(3000, 60, 70);

    drain_all("final drain");
    for (int c = 0; c < CONFIGS; c++) begin
      $display(
          "configuration %0d: %0d job packets (%0d offered at absent engines), %0d result packets, %0d table flits",
          c, job_packets[c], job_dropped[c], result_packets[c], table_flits[c]);
      if (job_packets[c] < 200 || result_packets[c] < 200 || table_flits[c] < 2000) begin
        $fatal(1, "tb_eb_nets: too little traffic (%0d jobs, %0d results, %0d table flits)",
               job_packets[c], result_packets[c], table_flits[c]);
      end
    end
    if (job_dropped[1] == 0) begin
      $fatal(1, "tb_eb_nets: no job packet was offered at an absent engine");
    end

    $display("PASS tb_eb_nets");
    $finish;
  end

endmodule
