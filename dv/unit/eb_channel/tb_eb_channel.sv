module tb_eb_channel;

  localparam int unsigned LANES = 4;
  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned RATE_CYCLES = 200;

  typedef logic [15:0] flit_t;

  logic clk;
  logic rst_n;

  // reset falls after time zero, so flops that start from random values see its edge
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    cycle = 0;
    #1 rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // stimulus knobs, set by the sequence below
  int unsigned valid_percent = 0;
  int unsigned ready_percent = 0;
  logic offer_in_reset = 1'b0;
  logic measure_rate = 1'b0;
  int unsigned cycle;

  wire [LANES-1:0] lane_empty;
  wire [31:0] lane_delivered[LANES];
  wire [31:0] lane_rate[LANES];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_eb_channel: watchdog expired at cycle %0d", cycle);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned STAGES = l + 1;
    localparam int unsigned COUNT_W = $clog2(2 * STAGES + 1) + 1;

    logic                      in_valid;
    logic                      in_ready;
    flit_t                     in_flit;
    logic                      out_valid;
    logic                      out_ready;
    flit_t                     out_flit;
    logic                      drain;
    logic        [COUNT_W-1:0] watch;

    flit_t                     expected  [$];
    int unsigned               delivered;
    int unsigned               rate_hits;

    fbp_eb_channel #(
        .flit_t(flit_t),
        .STAGES(STAGES)
    ) u_channel (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_flit_i  (in_flit),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_flit_o (out_flit),
        .drain_o    (drain)
    );

    fbp_eb_channel_check #(
        .flit_t(flit_t),
        .STAGES(STAGES)
    ) u_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .watch_i    (watch),
        .in_valid_i (in_valid),
        .in_ready_i (in_ready),
        .in_flit_i  (in_flit),
        .out_valid_i(out_valid),
        .out_ready_i(out_ready),
        .out_flit_i (out_flit),
        .drain_i    (drain)
    );

    // sender, receiver and queue model
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected.delete();
        in_valid  <= offer_in_reset;
        in_flit   <= flit_t'($urandom);
        out_ready <= 1'b0;
        watch     <= COUNT_W'($urandom);
        rate_hits <= 0;
      end else begin
        if (out_valid && out_ready) begin
          if (expected.size() == 0) begin
            $fatal(1, "tb_eb_channel: %0d stages delivered %h with nothing in flight", STAGES,
                   out_flit);
          end
          if (out_flit != expected[0]) begin
            $fatal(1, "tb_eb_channel: %0d stages delivered %h, expected %h", STAGES, out_flit,
                   expected[0]);
          end
          void'(expected.pop_front());
          delivered <= delivered + 1;
        end
        if (drain != (out_valid && out_ready)) begin
          $fatal(1, "tb_eb_channel: %0d stages drain pulse wrong", STAGES);
        end
        if (in_valid && in_ready) begin
          expected.push_back(in_flit);
        end
        if (measure_rate && in_valid && in_ready && out_valid && out_ready) begin
          rate_hits <= rate_hits + 1;
        end

        if (!in_valid || in_ready) begin
          in_valid <= ($urandom % 100) < valid_percent;
          in_flit  <= flit_t'($urandom);
        end
        out_ready <= ($urandom % 100) < ready_percent;
      end
    end

    initial delivered = 0;

    // nothing offered or accepted while reset is asserted
    always @(negedge clk) begin
      if (!rst_n && (in_ready || out_valid)) begin
        $fatal(1, "tb_eb_channel: %0d stages active in reset", STAGES);
      end
    end

    assign lane_empty[l]     = expected.size() == 0;
    assign lane_delivered[l] = delivered;
    assign lane_rate[l]      = rate_hits;
  end

  task automatic run(input int unsigned cycles, input int unsigned valid_p,
                     input int unsigned ready_p);
    valid_percent = valid_p;
    ready_percent = ready_p;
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

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    // a sender that offers from the first cycle after reset, both sides always ready
    offer_in_reset = 1'b1;
    valid_percent  = 100;
    ready_percent  = 100;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // full rate
    measure_rate = 1'b1;
    repeat (RATE_CYCLES) @(posedge clk);
    measure_rate = 1'b0;
    @(posedge clk);
    for (int l = 0; l < LANES; l++) begin
      if (lane_rate[l] != RATE_CYCLES) begin
        $fatal(1, "tb_eb_channel: lane %0d moved %0d flits in %0d cycles", l, lane_rate[l],
               RATE_CYCLES);
      end
    end

    // random valid and ready
    run(RANDOM_CYCLES, 50, 50);
    run(RANDOM_CYCLES, 90, 20);
    run(RANDOM_CYCLES, 20, 90);
    run(RANDOM_CYCLES, 95, 95);

    // reset in mid-traffic, off the clock edge
    valid_percent = 80;
    ready_percent = 30;
    repeat (50) @(posedge clk);
    reset_mid_cycle();
    run(RANDOM_CYCLES, 70, 60);
    offer_in_reset = 1'b0;
    reset_mid_cycle();
    run(RANDOM_CYCLES, 60, 70);

    // drain
    valid_percent = 0;
    ready_percent = 100;
    repeat (40) @(posedge clk);
    if (lane_empty != '1) begin
      $fatal(1, "tb_eb_channel: flits left in a channel after draining (%b)", lane_empty);
    end
    for (int l = 0; l < LANES; l++) begin
      if (lane_delivered[l] < 2 * RANDOM_CYCLES) begin
        $fatal(1, "tb_eb_channel: lane %0d delivered only %0d flits", l, lane_delivered[l]);
      end
    end

    $display("PASS tb_eb_channel");
    $finish;
  end

endmodule
