module fbp_fair_sched
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input logic   clk_i,
    input logic   rst_ni,
    input stamp_t stamp_i,

    input  fbp_job_request_t [CFG.patches-1:0] request_i,
    output fbp_job_grant_t                     grant_o,

    input logic [CFG.engines-1:0] drain_i,

    input  fbp_engine_to_sched_t [CFG.engines-1:0] engine_i,
    output fbp_sched_to_engine_t [CFG.engines-1:0] engine_o,

    input iter_t                   guaranteed_i,
    input iter_t                   maximum_i,
    input iter_t [CFG.patches-1:0] weight_i,

    output logic [CFG.engines-1:0][JOB_LEN_W+1:0] occupancy_o
);

  localparam int unsigned PATCH_INDEX_W = (CFG.patches > 1) ? $clog2(CFG.patches) : 1;
  localparam int unsigned ENGINE_INDEX_W = (CFG.engines > 1) ? $clog2(CFG.engines) : 1;
  localparam int unsigned OCCUPANCY_W = JOB_LEN_W + 2;
  localparam int unsigned CREDIT_W = $clog2(MAX_EXTRA + 1);
  localparam int unsigned SLOTS_W = 7;
  localparam int unsigned CHARGE_W = 13;
  localparam int unsigned PIPE_MARGIN = 2;
  localparam int unsigned FIXED_CHARGE = CHARGE_LOAD + PIPE_DEPTH + CHARGE_UNLOAD;

  typedef logic signed [STAMP_W-1:0] distance_t;

  // stage a: earliest deadline first, patch round-robin on equal deadlines
  logic [CFG.patches-1:0] granted_q;
  logic [CFG.patches-1:0] candidate;
  logic [PATCH_INDEX_W-1:0] round_robin_q;
  logic best_valid;
  logic [PATCH_INDEX_W-1:0] best_patch;
  distance_t best_slack;
  logic [PATCH_INDEX_W-1:0] best_rank;
  logic [CFG.patches-1:0] others_waiting;

  always_comb begin
    for (int patch = 0; patch < CFG.patches; patch++) begin
      candidate[patch] = request_i[patch].valid && !granted_q[patch];
    end
  end

  always_comb begin
    best_valid = 1'b0;
    best_patch = '0;
    best_slack = '0;
    best_rank  = '0;
    for (int patch = 0; patch < CFG.patches; patch++) begin
      distance_t slack;
      logic [PATCH_INDEX_W-1:0] rank;
      slack = distance_t'(request_i[patch].deadline - stamp_i);
      rank  = PATCH_INDEX_W'(patch) - round_robin_q;
      if (candidate[patch] &&
          (!best_valid || (slack < best_slack) || ((slack == best_slack) && (rank < best_rank)))) begin
        best_valid = 1'b1;
        best_patch = PATCH_INDEX_W'(patch);
        best_slack = slack;
        best_rank  = rank;
      end
    end
  end

  always_comb begin
    for (int patch = 0; patch < CFG.patches; patch++) begin
      others_waiting[patch] = |(candidate & ~(CFG.patches'(1) << patch));
    end
  end

  logic a_valid_q;
  logic [PATCH_INDEX_W-1:0] a_patch_q;
  distance_t a_slack_q;
  window_t a_window_q;
  logic [JOB_LEN_W-1:0] a_flits_q;
  stamp_t a_deadline_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_patch_q <= '0;
      a_slack_q <= '0;
      a_window_q <= '0;
      a_flits_q <= '0;
      a_deadline_q <= '0;
    end else begin
      a_valid_q <= best_valid;
      a_patch_q <= best_patch;
      a_slack_q <= best_slack;
      a_window_q <= request_i[best_patch].window;
      a_deadline_q <= request_i[best_patch].deadline;
      a_flits_q <= request_i[best_patch].flits;
    end
  end

  // stage b: charge and reserved extras of the chosen job
  logic [SLOTS_W-1:0] slots_per_iteration;
  logic [CHARGE_W-1:0] guaranteed_time;
  logic [STAMP_W:0] extra_room;
  logic [CREDIT_W-1:0] credit_q[CFG.patches];
  logic [CREDIT_W:0] refilled;
  logic [CREDIT_W-1:0] available;
  iter_t headroom;
  logic [MAX_EXTRA:1] fits;
  iter_t extra;

  assign slots_per_iteration = (a_window_q < window_t'(2)) ? SLOTS_W'(PIPE_DEPTH) :
      SLOTS_W'({a_window_q, 3'b000});
  assign guaranteed_time = CHARGE_W'(guaranteed_i * slots_per_iteration);
  // one bit wider than the stamp, so a passed deadline stays negative
  assign extra_room = {a_slack_q[STAMP_W-1], a_slack_q} - (STAMP_W + 1)'(guaranteed_time) -
      (STAMP_W + 1)'(FIXED_CHARGE + WIND_DOWN + PIPE_MARGIN);
  assign refilled = {1'b0, credit_q[a_patch_q]} + (CREDIT_W + 1)'(weight_i[a_patch_q]);
  assign available = (refilled > (CREDIT_W + 1)'(MAX_EXTRA)) ? CREDIT_W'(MAX_EXTRA) :
      CREDIT_W'(refilled);
  assign headroom = (maximum_i > guaranteed_i) ? maximum_i - guaranteed_i : '0;

  // x extra iterations fit when x times the iteration length fits in the room left
  always_comb begin
    for (int unsigned count = 1; count <= MAX_EXTRA; count++) begin
      fits[count] = !extra_room[STAMP_W] &&
          ((STAMP_W + 1)'(count) * (STAMP_W + 1)'(slots_per_iteration) <= extra_room);
    end
  end

  always_comb begin
    extra = '0;
    for (int unsigned count = 1; count <= MAX_EXTRA; count++) begin
      if (fits[count] && (iter_t'(count) <= headroom) && (CREDIT_W'(count) <= available)) begin
        extra = iter_t'(count);
      end
    end
  end

  logic b_valid_q;
  logic [PATCH_INDEX_W-1:0] b_patch_q;
  stamp_t b_deadline_q;
  window_t b_window_q;
  logic [JOB_LEN_W-1:0] b_flits_q;
  iter_t b_extra_q;
  logic [CHARGE_W-1:0] b_charge_q;
  logic [CHARGE_W-1:0] b_extra_time_q;
  logic [CREDIT_W-1:0] b_available_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q      <= 1'b0;
      b_patch_q      <= '0;
      b_deadline_q   <= '0;
      b_window_q     <= '0;
      b_flits_q      <= '0;
      b_extra_q      <= '0;
      b_charge_q     <= '0;
      b_extra_time_q <= '0;
      b_available_q  <= '0;
    end else begin
      b_valid_q      <= a_valid_q;
      b_patch_q      <= a_patch_q;
      b_deadline_q   <= a_deadline_q;
      b_window_q     <= a_window_q;
      b_flits_q      <= a_flits_q;
      b_extra_q      <= extra;
      b_charge_q     <= CHARGE_W'(FIXED_CHARGE) + guaranteed_time;
      b_extra_time_q <= CHARGE_W'(extra * slots_per_iteration);
      b_available_q  <= available;
    end
  end

  // stage c: eligible engine with the lowest occupancy
  stamp_t reserved_q[CFG.engines];

  // an ended reservation stays ended, so an idle spell longer than half the stamp range is harmless
  logic [CFG.engines-1:0] ended_q;
  logic [CFG.engines-1:0] pending_q;
  logic [CFG.engines-1:0][OCCUPANCY_W-1:0] occupancy_q;
  logic [CFG.engines-1:0] eligible;
  logic [CFG.engines-1:0] still_running;
  logic engine_found;
  logic [ENGINE_INDEX_W-1:0] engine_pick;
  logic grant;

  always_comb begin
    for (int engine = 0; engine < CFG.engines; engine++) begin
      stamp_t since_reserved;
      since_reserved = stamp_i - reserved_q[engine];
      still_running[engine] = since_reserved[STAMP_W-1];
      eligible[engine] = !pending_q[engine] && (ended_q[engine] || !still_running[engine]);
    end
  end

  always_comb begin
    engine_found = 1'b0;
    engine_pick  = '0;
    for (int engine = 0; engine < CFG.engines; engine++) begin
      if (eligible[engine] && (!engine_found || (occupancy_q[engine] < occupancy_q[engine_pick])))
      begin
        engine_found = 1'b1;
        engine_pick  = ENGINE_INDEX_W'(engine);
      end
    end
  end

  // the staged charge belongs to the request only while its deadline and window are unchanged
  logic staged_current;

  assign staged_current = (request_i[b_patch_q].deadline == b_deadline_q) &&
      (request_i[b_patch_q].window == b_window_q) && (request_i[b_patch_q].flits == b_flits_q);
  assign grant = b_valid_q && engine_found && request_i[b_patch_q].valid &&
      !granted_q[b_patch_q] && staged_current;

  // extras are refused while another job waits in the cycle of placement
  iter_t grant_extra;
  logic [CHARGE_W-1:0] grant_charge;

  assign grant_extra  = others_waiting[b_patch_q] ? '0 : b_extra_q;
  assign grant_charge = others_waiting[b_patch_q] ? b_charge_q : b_charge_q + b_extra_time_q;

  always_comb begin
    grant_o        = '0;
    grant_o.valid  = grant;
    grant_o.patch  = patch_t'(b_patch_q);
    grant_o.engine = engine_t'(engine_pick);
  end

  // per-patch grant mask, released when the request drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q     <= '0;
      round_robin_q <= '0;
      for (int patch = 0; patch < CFG.patches; patch++) begin
        credit_q[patch] <= '0;
      end
    end else begin
      for (int patch = 0; patch < CFG.patches; patch++) begin
        if (grant && (b_patch_q == PATCH_INDEX_W'(patch))) begin
          granted_q[patch] <= 1'b1;
          credit_q[patch]  <= b_available_q - CREDIT_W'(grant_extra);
        end else if (!request_i[patch].valid) begin
          granted_q[patch] <= 1'b0;
        end
      end
      if (grant) begin
        round_robin_q <= (32'(b_patch_q) == CFG.patches - 1) ? '0 : b_patch_q + 1'b1;
      end
    end
  end

  // timetable, occupancy and the drain pipe
  logic [CFG.engines-1:0] drain_out;

  for (genvar engine = 0; engine < CFG.engines; engine++) begin : g_engine
    logic [CFG.job_stages-1:0] drain_pipe_q;
    logic engine_grant;

    assign engine_grant = grant && (engine_pick == ENGINE_INDEX_W'(engine));

    if (CFG.job_stages > 1) begin : g_pipe
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          drain_pipe_q <= '0;
        end else begin
          drain_pipe_q <= {drain_pipe_q[CFG.job_stages-2:0], drain_i[engine]};
        end
      end
    end else begin : g_single
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          drain_pipe_q <= '0;
        end else begin
          drain_pipe_q <= drain_i[engine];
        end
      end
    end

    assign drain_out[engine] = drain_pipe_q[CFG.job_stages-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q[engine]  <= '0;
        ended_q[engine]     <= 1'b1;
        pending_q[engine]   <= 1'b0;
        occupancy_q[engine] <= '0;
      end else begin
        if (engine_grant) begin
          reserved_q[engine] <= stamp_i + stamp_t'(grant_charge);
          ended_q[engine]    <= 1'b0;
        end else if (!still_running[engine]) begin
          ended_q[engine] <= 1'b1;
        end
        if (engine_grant) begin
          pending_q[engine] <= 1'b1;
        end else if (!engine_i[engine].idle) begin
          pending_q[engine] <= 1'b0;
        end
        occupancy_q[engine] <= occupancy_q[engine] +
            (engine_grant ? OCCUPANCY_W'(b_flits_q) : '0) - OCCUPANCY_W'(drain_out[engine]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        engine_o[engine] <= '0;
      end else begin
        engine_o[engine]            <= '0;
        engine_o[engine].start      <= engine_grant;
        engine_o[engine].guaranteed <= guaranteed_i;
        engine_o[engine].extra      <= grant_extra;
      end
    end
  end

  assign occupancy_o = occupancy_q;

  // progress reports are used by revocation, which is not built
  logic unused_engine;

  always_comb begin
    unused_engine = 1'b0;
    for (int engine = 0; engine < CFG.engines; engine++) begin
      unused_engine ^= engine_i[engine].ending ^ engine_i[engine].iteration_done ^
          (^engine_i[engine].iterations) ^ (^engine_i[engine].patch);
    end
    for (int patch = 0; patch < CFG.patches; patch++) begin
      unused_engine ^= request_i[patch].final_job;
    end
  end

`ifndef SYNTHESIS
  grant_to_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> request_i[grant_o.patch[PATCH_INDEX_W-1:0]].valid);

  grant_to_eligible_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> eligible[grant_o.engine[ENGINE_INDEX_W-1:0]]);

  one_grant_per_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |=> !(grant_o.valid && (grant_o.patch == $past(
      grant_o.patch
  ))));

  for (genvar engine = 0; engine < CFG.engines; engine++) begin : g_occupancy_check
    occupancy_no_underflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_out[engine] |-> (occupancy_q[engine] != '0) ||
                              (grant && (engine_pick == ENGINE_INDEX_W'(engine))));
  end

  extra_within_headroom_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> (32'(grant_extra) <= MAX_EXTRA));
`endif

endmodule
