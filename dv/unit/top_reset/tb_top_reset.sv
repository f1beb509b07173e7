`timescale 1ns / 1ps
module tb_top_reset;
  import fbp_pkg::*;

  localparam int unsigned Period = 10;
  localparam int unsigned SyncStages = 2;
  localparam int unsigned ApbReadyEdge = SyncStages + 1;
  localparam int unsigned Resets = 2;
  localparam logic [31:0] IdValue = 32'h4642_5044;
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegStoreStatus = 16'h014;
  localparam logic [15:0] RegMalformed = 16'h018;
  localparam logic [15:0] RegDrops = 16'h120;
  localparam logic [15:0] RegPatchCtrl = 16'h100;
  localparam logic [15:0] RegPatchStatus = 16'h110;
  localparam logic [2:0] StateDisabled = 3'd0;
  localparam logic [2:0] StateFlushing = 3'd5;
  localparam logic [AXI_ADDR_W-1:0] PriorWord = 32'h0021_0000;
  localparam logic [31:0] SlotLoading = 32'h0000_0010;

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #(Period / 2) clk_i = ~clk_i;
  end

  logic                    syn_tvalid;
  logic                    syn_tready;
  logic [ AXIS_DATA_W-1:0] syn_tdata;
  logic [  SYN_USER_W-1:0] syn_tuser;
  logic                    syn_tlast;
  logic                    frm_tvalid;
  logic                    frm_tready;
  // the frame port carries no record in this test, so its data is never read
  // verilator lint_off UNUSEDSIGNAL
  logic [ AXIS_DATA_W-1:0] frm_tdata;
  logic                    frm_tlast;
  // verilator lint_on UNUSEDSIGNAL
  logic                    awvalid;
  logic                    awready;
  logic [    AXI_ID_W-1:0] awid;
  logic [  AXI_ADDR_W-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic                    wvalid;
  logic                    wready;
  logic [  AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [    AXI_ID_W-1:0] bid;
  logic [             1:0] bresp;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic                    pready;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pslverr;
  logic                    irq;

  fbp_top_p1_e1_w2_m5 dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_syn_tvalid (syn_tvalid),
      .s_axis_syn_tready (syn_tready),
      .s_axis_syn_tdata  (syn_tdata),
      .s_axis_syn_tuser  (syn_tuser),
      .s_axis_syn_tlast  (syn_tlast),
      .m_axis_frm_tvalid (frm_tvalid),
      .m_axis_frm_tready (frm_tready),
      .m_axis_frm_tdata  (frm_tdata),
      .m_axis_frm_tlast  (frm_tlast),
      .s_axi_prof_awvalid(awvalid),
      .s_axi_prof_awready(awready),
      .s_axi_prof_awid   (awid),
      .s_axi_prof_awaddr (awaddr),
      .s_axi_prof_awlen  (awlen),
      .s_axi_prof_awsize (awsize),
      .s_axi_prof_awburst(awburst),
      .s_axi_prof_wvalid (wvalid),
      .s_axi_prof_wready (wready),
      .s_axi_prof_wdata  (wdata),
      .s_axi_prof_wstrb  (wstrb),
      .s_axi_prof_wlast  (wlast),
      .s_axi_prof_bvalid (bvalid),
      .s_axi_prof_bready (bready),
      .s_axi_prof_bid    (bid),
      .s_axi_prof_bresp  (bresp),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (pprot),
      .s_apb_pready      (pready),
      .s_apb_prdata      (prdata),
      .s_apb_pslverr     (pslverr),
      .irq_o             (irq)
  );

  int unsigned seed = 1;
  int unsigned errors = 0;
  longint unsigned random_state;

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return low + random_state[47:16] % (high - low + 1);
  endfunction

  // an offset from a falling edge that keeps clear of the rising edge half a period later
  function automatic int unsigned off_edge();
    int unsigned offsets[6] = '{1, 2, 3, 6, 7, 8};
    return offsets[random_range(0, 5)];
  endfunction

  function automatic void report_error(string message);
    errors++;
    $display("[%0t] ERROR: %s", $time, message);
  endfunction

  function automatic string port_text();
    return $sformatf(
        "syn_tready %b awready %b wready %b bvalid %b frm_tvalid %b pready %b irq %b",
        syn_tready,
        awready,
        wready,
        bvalid,
        frm_tvalid,
        pready,
        irq
    );
  endfunction

  function automatic void expect_ports(string where, bit syn_ready, bit aw_ready, bit apb_ready);
    if (syn_tready !== syn_ready || awready !== aw_ready || pready !== apb_ready ||
        wready !== 1'b0 || bvalid !== 1'b0 || frm_tvalid !== 1'b0 || irq !== 1'b0)
      report_error($sformatf(
                   "%s: %s, expected syn_tready %b awready %b pready %b and the rest low",
                   where,
                   port_text(),
                   syn_ready,
                   aw_ready,
                   apb_ready
                   ));
  endfunction

  // masters idle, as after their own reset
  function automatic void quiet_masters();
    syn_tvalid = 1'b0;
    syn_tdata = '0;
    syn_tuser = '0;
    syn_tlast = 1'b0;
    awvalid = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    bready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endfunction

  // handshakes sampled between the edges, so each one completes at the next rising edge
  bit syn_fire;
  bit aw_fire;
  bit w_fire;
  bit b_fire;
  bit apb_fire;
  logic [31:0] apb_data;
  bit apb_error;
  logic [1:0] burst_response;
  logic [AXI_ID_W-1:0] response_id;

  function automatic void sample_fires();
    syn_fire = syn_tvalid && syn_tready;
    aw_fire = awvalid && awready;
    w_fire = wvalid && wready;
    b_fire = bvalid && bready;
    apb_fire = psel && penable && pready;
    apb_data = prdata;
    apb_error = pslverr;
    burst_response = bresp;
    response_id = bid;
  endfunction

  function automatic void clear_fires();
    syn_fire = 0;
    aw_fire  = 0;
    w_fire   = 0;
    b_fire   = 0;
    apb_fire = 0;
  endfunction

  // Transfers that wait through reset. The round packet's first beat names patch 1, which the
  // one-patch build does not have, and its other beats name patch 0. Taken whole it counts
  // MALFORMED alone, while a lost first beat would leave a four-beat packet of patch 0 that
  // counts in its DROPS instead.
  function automatic logic [SYN_USER_W-1:0] user_of(logic [3:0] patch, logic [15:0] round);
    return {2'b00, 1'b0, 1'b1, round, patch};
  endfunction

  function automatic void offer_transfers(logic [AXI_ID_W-1:0] id);
    syn_tvalid = 1'b1;
    syn_tdata = 64'h0;
    syn_tuser = user_of(4'd1, 16'h0042);
    syn_tlast = 1'b0;
    awvalid = 1'b1;
    awid = id;
    awaddr = PriorWord;
    awlen = 8'd0;
    awsize = 3'd3;
    awburst = 2'd1;
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = RegId;
    pstrb = 4'h0;
  endfunction

  // progress of the transfers offered through reset
  int unsigned syn_beats;
  int unsigned syn_first_edge;
  int unsigned aw_edge;
  int unsigned apb_edge;
  bit aw_done;
  bit w_done;
  bit b_done;
  bit apb_done;
  logic [AXI_ID_W-1:0] burst_id;

  function automatic bit transfers_done();
    return syn_beats == ROUND_BEATS && b_done && apb_done;
  endfunction

  // the handshakes of the edge just passed, then the next beat of each transfer
  function automatic void advance_transfers(int unsigned edge_count);
    if (syn_fire) begin
      if (syn_beats == 0) syn_first_edge = edge_count;
      syn_beats++;
      syn_tvalid = syn_beats < ROUND_BEATS;
      syn_tuser  = user_of(4'd0, 16'h0042);
      syn_tdata  = 64'(syn_beats);
      syn_tlast  = syn_beats == ROUND_BEATS - 1;
    end
    if (aw_fire) begin
      aw_done = 1'b1;
      aw_edge = edge_count;
      awvalid = 1'b0;
      wvalid  = 1'b1;
      wdata   = 64'h0123_4567_89AB_CDEF;
      wstrb   = '1;
      wlast   = 1'b1;
    end
    if (w_fire) begin
      w_done = 1'b1;
      wvalid = 1'b0;
      wlast  = 1'b0;
      bready = 1'b1;
    end
    if (b_fire) begin
      b_done = 1'b1;
      bready = 1'b0;
      if (burst_response != 2'd0 || response_id != burst_id)
        report_error($sformatf(
                     "burst after reset: bresp %0d bid %0d, expected OKAY and bid %0d",
                     burst_response,
                     response_id,
                     burst_id
                     ));
    end
    if (apb_fire) begin
      apb_done = 1'b1;
      apb_edge = edge_count;
      psel = 1'b0;
      penable = 1'b0;
      if (apb_error || apb_data != IdValue)
        report_error($sformatf(
                     "APB read held through reset: ID %08h pslverr %b", apb_data, apb_error));
    end
  endfunction

  // One reset: every output quiet while rst_ni is low, then each ready rising at its own edge
  // counted from the release, and the transfers held through reset taken at exactly those edges.
  task automatic reset_and_check(int unsigned number, int unsigned low_cycles);
    int unsigned edge_count = 0;
    syn_beats = 0;
    syn_first_edge = 0;
    aw_edge = 0;
    apb_edge = 0;
    aw_done = 0;
    w_done = 0;
    b_done = 0;
    apb_done = 0;
    burst_id = AXI_ID_W'(number + 3);

    @(negedge clk_i);
    repeat (off_edge()) #1;
    rst_ni = 1'b0;
    #1;
    if (number != 0) expect_ports($sformatf("reset %0d, right after rst_ni fell", number), 0, 0, 0);
    quiet_masters();
    clear_fires();
    frm_tready = 1'b1;
    @(negedge clk_i);
    offer_transfers(burst_id);
    @(negedge clk_i);
    penable = 1'b1;
    repeat (low_cycles) begin
      @(negedge clk_i);
      #1;
      expect_ports($sformatf("reset %0d, rst_ni low", number), 0, 0, 0);
    end

    @(negedge clk_i);
    repeat (off_edge()) #1;
    rst_ni = 1'b1;
    #1;
    expect_ports($sformatf("reset %0d, right after the release", number), 0, 0, 0);

    while (edge_count < 40 && !transfers_done()) begin
      @(posedge clk_i);
      edge_count++;
      @(negedge clk_i);
      #1;
      advance_transfers(edge_count);
      #1;
      if (edge_count < SyncStages)
        expect_ports($sformatf("reset %0d, edge %0d after the release", number, edge_count), 0, 0,
                     0);
      else if (edge_count < ApbReadyEdge)
        expect_ports($sformatf("reset %0d, edge %0d after the release", number, edge_count), 1, 0,
                     0);
      else if (edge_count == ApbReadyEdge)
        expect_ports($sformatf("reset %0d, edge %0d after the release", number, edge_count), 1, 1,
                     1);
      else if (!syn_tready || !pready)
        report_error($sformatf(
                     "reset %0d, edge %0d after the release: %s", number, edge_count, port_text()));
      sample_fires();
    end

    if (!transfers_done() || !aw_done || !w_done)
      report_error($sformatf(
                   "reset %0d: transfers not done 40 edges after the release (%0d beats, burst %b %b %b, APB %b)",
                   number,
                   syn_beats,
                   aw_done,
                   w_done,
                   b_done,
                   apb_done
                   ));
    if (syn_first_edge != SyncStages + 1)
      report_error($sformatf(
                   "reset %0d: first beat taken at edge %0d, expected %0d",
                   number,
                   syn_first_edge,
                   SyncStages + 1
                   ));
    if (aw_edge != ApbReadyEdge + 1)
      report_error($sformatf(
                   "reset %0d: burst address taken at edge %0d, expected %0d",
                   number,
                   aw_edge,
                   ApbReadyEdge + 1
                   ));
    if (apb_edge != ApbReadyEdge + 1)
      report_error($sformatf(
                   "reset %0d: APB read completed at edge %0d, expected %0d",
                   number,
                   apb_edge,
                   ApbReadyEdge + 1
                   ));
  endtask

  task automatic apb_read(logic [15:0] address, output logic [31:0] data);
    @(negedge clk_i);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    @(negedge clk_i);
    penable = 1'b1;
    #1;
    if (!pready) report_error($sformatf("read of %04h: pready low", address));
    data = prdata;
    if (pslverr) report_error($sformatf("read of %04h got pslverr", address));
    @(negedge clk_i);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_register(logic [15:0] address, logic [31:0] expected, logic [31:0] mask,
                                 string name);
    logic [31:0] data;
    apb_read(address, data);
    if ((data & mask) != (expected & mask))
      report_error($sformatf("%s: %08h, expected %08h", name, data, expected));
  endtask

  // the packet counted whole, and the burst's slot loading
  task automatic check_counts(int unsigned number);
    expect_register(RegMalformed, 32'd1, 32'hFFFF_FFFF, $sformatf(
                    "MALFORMED after reset %0d", number));
    expect_register(RegDrops, 32'd0, 32'hFFFF_FFFF, $sformatf(
                    "DROPS of patch 0 after reset %0d", number));
    expect_register(RegStoreStatus, SlotLoading, 32'h0000_00FF, $sformatf(
                    "STORE_STATUS after reset %0d", number));
  endtask

  // round packets, a burst and register reads, cut by the next reset in mid-transfer
  task automatic traffic(int unsigned cycles);
    int unsigned beat = 0;
    int unsigned data_beats = 0;
    clear_fires();
    awvalid = 1'b1;
    awid = 4'd9;
    awaddr = PriorWord;
    awlen = 8'd7;
    awsize = 3'd3;
    awburst = 2'd1;
    wstrb = '1;
    repeat (cycles) begin
      @(negedge clk_i);
      #1;
      if (syn_fire) beat = (beat + 1) % ROUND_BEATS;
      syn_tvalid = 1'b1;
      syn_tuser  = user_of(4'd0, 16'h0100);
      syn_tdata  = 64'(beat);
      syn_tlast  = beat == ROUND_BEATS - 1;
      if (aw_fire) begin
        awvalid = 1'b0;
        wvalid  = 1'b1;
      end
      if (w_fire) begin
        data_beats++;
        wvalid = data_beats <= int'(awlen);
      end
      wlast = data_beats == int'(awlen);
      if (w_fire || !wvalid) wdata = 64'(random_range(0, 1000));
      bready = 1'b1;
      frm_tready = random_range(0, 1) == 1;
      if (apb_fire) begin
        psel = 1'b0;
        penable = 1'b0;
      end else if (!psel) begin
        psel  = 1'b1;
        paddr = RegId;
      end else begin
        penable = 1'b1;
      end
      #1;
      sample_fires();
    end
  endtask

  task automatic apb_write(logic [15:0] address, logic [31:0] data);
    @(negedge clk_i);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = address;
    pwdata = data;
    pstrb = '1;
    @(negedge clk_i);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk_i);
      #1;
    end
    if (pslverr) report_error($sformatf("write of %04h got pslverr", address));
    @(negedge clk_i);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = '0;
  endtask

  // a flush of the idle patch 0 reads FLUSHING while P_CTRL.flush reads 1, then DISABLED
  task automatic flush_status(int unsigned number);
    logic [31:0] control;
    logic [31:0] status;
    int unsigned polls;
    apb_read(RegPatchCtrl, control);
    apb_write(RegPatchCtrl, (control & 32'h0000_0FF0) | 32'h0001_0000);
    apb_read(RegPatchStatus, status);
    if (status[2:0] != StateFlushing)
      report_error($sformatf("reset %0d: P_STATUS %08h just after a flush write, expected FLUSHING",
                             number, status));
    polls = 0;
    do begin
      apb_read(RegPatchCtrl, control);
      polls++;
    end while (control[16] && polls < 100);
    if (control[16]) report_error($sformatf("reset %0d: the flush of patch 0 did not end", number));
    expect_register(RegPatchStatus, 32'(StateDisabled), 32'h0000_0007, $sformatf(
                    "P_STATUS after the flush, reset %0d", number));
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    random_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);

    // reset is held from before the first edge
    quiet_masters();
    frm_tready = 1'b0;
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    for (int unsigned number = 0; number < Resets; number++) begin
      if (number != 0) traffic(random_range(30, 90));
      reset_and_check(number, random_range(3, 12));
      check_counts(number);
      flush_status(number);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_top_reset");
    $finish;
  end

  initial begin
    #200_000;
    $fatal(1, "watchdog: the test did not end within 200 us");
  end

endmodule
