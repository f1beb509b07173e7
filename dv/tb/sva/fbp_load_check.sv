module fbp_load_check
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input fbp_job_grant_t grant_i,

    input logic          [MAX_ENGINES-1:0] engine_valid_i,
    input logic          [MAX_ENGINES-1:0] engine_ready_i,
    input fbp_job_flit_t [MAX_ENGINES-1:0] engine_flit_i
);

  // The charge streams a packet of MAX_JOB_FLITS at one flit a cycle, so its first flit must
  // arrive by CHARGE_LOAD - MAX_JOB_FLITS + 1 cycles after the grant for the last to arrive by
  // CHARGE_LOAD.
  localparam int unsigned FirstFlitLimit = CHARGE_LOAD - MAX_JOB_FLITS + 1;
  localparam int unsigned LastFlitLimit = CHARGE_LOAD;
  localparam int unsigned AgeW = 16;

  // Every packet is checked whatever the frame port does, because the scheduler grants only an
  // engine that holds no stored or decoding job, and no record passes the job network.

  // age counts from the grant cycle, saturating
  logic [CFG.engines-1:0] granted;
  logic [CFG.engines-1:0] arrive;
  logic [CFG.engines-1:0] first_arrive;
  logic [CFG.engines-1:0] last_arrive;
  logic [CFG.engines-1:0] pending_q;
  logic [CFG.engines-1:0] first_seen_q;
  logic [CFG.engines-1:0][AgeW-1:0] age_q;
  int unsigned jobs_checked;
  int unsigned first_max;
  int unsigned last_max;

  always_comb begin
    for (int e = 0; e < int'(CFG.engines); e++) begin
      granted[e] = grant_i.valid && 32'(grant_i.engine) == e;
      arrive[e] = engine_valid_i[e] && engine_ready_i[e];
      first_arrive[e] = arrive[e] && pending_q[e] && !first_seen_q[e];
      last_arrive[e] = arrive[e] && pending_q[e] && engine_flit_i[e].last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      first_seen_q <= '0;
      age_q        <= '0;
    end else begin
      for (int e = 0; e < int'(CFG.engines); e++) begin
        if (granted[e]) begin
          pending_q[e]    <= 1'b1;
          first_seen_q[e] <= 1'b0;
          age_q[e]        <= AgeW'(1);
        end else begin
          if (age_q[e] != '1) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
          if (first_arrive[e]) begin
            first_seen_q[e] <= 1'b1;
          end
          if (last_arrive[e]) begin
            pending_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // figures for the log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_checked <= 0;
      first_max    <= 0;
      last_max     <= 0;
    end else begin
      for (int e = 0; e < int'(CFG.engines); e++) begin
        if (first_arrive[e] && 32'(age_q[e]) > first_max) begin
          first_max <= 32'(age_q[e]);
        end
        if (last_arrive[e]) begin
          jobs_checked <= jobs_checked + 1;
          if (32'(age_q[e]) > last_max) begin
            last_max <= 32'(age_q[e]);
          end
        end
      end
    end
  end

  for (genvar e = 0; e < CFG.engines; e++) begin : g_engine
    // one packet at a time per engine, each after its grant
    grant_after_packet_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) granted[e] |-> !pending_q[e]);

    flit_after_grant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) arrive[e] |-> pending_q[e]);

    first_flit_in_charge_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_arrive[e] |-> 32'(age_q[e]) <= FirstFlitLimit);

    last_flit_in_charge_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        last_arrive[e] |-> 32'(age_q[e]) <= LastFlitLimit);
  end

  final
    $display(
        "load check: %0d packets, first flit at most %0d and last flit at most %0d cycles after the grant",
        jobs_checked,
        first_max,
        last_max
    );

endmodule
