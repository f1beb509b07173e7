`timescale 1ns / 1ps

module tb_top;

  import fbp_pkg::*;
  import fbp_tb_pkg::*;

  parameter int unsigned PATCHES = FBP_DEFAULT_CFG.patches;
  parameter int unsigned WINDOW = FBP_DEFAULT_CFG.window_rounds;
  parameter int unsigned ENGINES = FBP_DEFAULT_CFG.engines;
  parameter int unsigned MSG_WIDTH = FBP_DEFAULT_CFG.msg_width;

  localparam fbp_cfg_t CFG = '{
      patches: PATCHES,
      window_rounds: WINDOW,
      engines: ENGINES,
      msg_width: MSG_WIDTH,
      job_stages: 4,
      table_stages: 4,
      result_stages: 4
  };
  localparam int unsigned Patches = CFG.patches;
  localparam int unsigned Guaranteed = 12;
  localparam int unsigned MaximumIterations = 32;
  localparam int unsigned IterDefault = 32'h0000_200C;
  localparam int unsigned ResetQuietEdges = 2;

  // clock and reset
  logic   clk_i = 1'b0;
  logic   rst_ni = 1'b1;
  longint cycle = 0;

  // reset falls after time zero so that the asynchronous reset sees an edge
  initial #1 rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  // ports
  logic                    syn_tvalid;
  logic                    syn_tready;
  logic [ AXIS_DATA_W-1:0] syn_tdata;
  logic [  SYN_USER_W-1:0] syn_tuser;
  logic                    syn_tlast;
  logic                    frm_tvalid;
  logic                    frm_tready;
  logic [ AXIS_DATA_W-1:0] frm_tdata;
  logic                    frm_tlast;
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

  fbp_top #(
      .CFG(CFG)
  ) u_dut (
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

  // testbench components
  fbp_tb_source u_source (
      .clk_i   (clk_i),
      .tvalid_o(syn_tvalid),
      .tready_i(syn_tready),
      .tdata_o (syn_tdata),
      .tuser_o (syn_tuser),
      .tlast_o (syn_tlast)
  );

  fbp_tb_consumer u_consumer (
      .clk_i   (clk_i),
      .tready_o(frm_tready)
  );

  fbp_tb_axi_master u_axi (
      .clk_i    (clk_i),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .awid_o   (awid),
      .awaddr_o (awaddr),
      .awlen_o  (awlen),
      .awsize_o (awsize),
      .awburst_o(awburst),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .wlast_o  (wlast),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .bid_i    (bid),
      .bresp_i  (bresp)
  );

  fbp_tb_apb_master u_apb (
      .clk_i    (clk_i),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  fbp_tb_scoreboard #(
      .Patches   (Patches),
      .Guaranteed(Guaranteed)
  ) u_sb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .syn_tvalid_i(syn_tvalid),
      .syn_tready_i(syn_tready),
      .syn_tdata_i (syn_tdata),
      .syn_tuser_i (syn_tuser),
      .syn_tlast_i (syn_tlast),
      .frm_tvalid_i(frm_tvalid),
      .frm_tready_i(frm_tready),
      .frm_tdata_i (frm_tdata),
      .frm_tlast_i (frm_tlast),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pready_i    (pready),
      .prdata_i    (prdata),
      .pslverr_i   (pslverr)
  );

  bind fbp_top fbp_tb_coverage #(.CFG(CFG)) u_coverage (.*);

  // ports stay quiet in reset and for two edges after it
  int unsigned edges_since_release = 0;
  int unsigned first_ready_edge = 0;
  bit ready_seen = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_since_release <= 0;
    else if (edges_since_release < 1000) edges_since_release <= edges_since_release + 1;
  end

  function automatic void check_quiet(string where);
    if (syn_tready || awready || wready || bvalid || frm_tvalid || pready || irq)
      $fatal(
          1,
          "reset: a port is active %s (tready %b awready %b wready %b bvalid %b frm_tvalid %b pready %b irq %b)",
          where,
          syn_tready,
          awready,
          wready,
          bvalid,
          frm_tvalid,
          pready,
          irq
      );
  endfunction

  initial begin
    forever begin
      @(negedge clk_i);
      #2;
      if (!rst_ni) check_quiet("in reset");
      else if (edges_since_release < ResetQuietEdges) check_quiet("within two cycles of reset");
      else if (!ready_seen && syn_tready) begin
        ready_seen = 1;
        first_ready_edge = edges_since_release;
      end
    end
  end

  // cycle watchdog
  longint unsigned watchdog_limit = 2_000_000;

  initial begin
    forever begin
      @(posedge clk_i);
      if (cycle > longint'(watchdog_limit))
        $fatal(1, "watchdog: %0d cycles, %0d records outstanding", cycle, u_sb.outstanding());
    end
  end

  // register and status mismatches are counted so that one run shows them all
  int unsigned errors = 0;
  int unsigned max_errors = 20;

  function automatic void tb_error(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors >= max_errors) $fatal(1, "%0d errors", errors);
  endfunction

  // registers
  string test_name;
  string vector_dir;

  // register accesses go through one process, which keeps the simulator's code small
  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_request_t;

  apb_request_t apb_requests[$];
  bit apb_trace = 0;
  logic [32:0] apb_results[int unsigned];
  int unsigned apb_issued = 0;
  int unsigned apb_done = 0;
  event apb_answered;

  initial begin
    forever begin
      apb_request_t request;
      logic [31:0] rdata;
      bit error;
      wait (apb_issued != apb_done);
      request = apb_requests[0];
      u_apb.access(request.write, request.addr, request.data, request.strb, rdata, error);
      if (apb_trace)
        $display(
            "[%0d] apb: %s %04h %08h pslverr %0d irq %0d",
            cycle,
            request.write ? "write" : "read ",
            request.addr,
            request.write ? request.data : rdata,
            error,
            irq
        );
      apb_results[apb_done] = {error, rdata};
      void'(apb_requests.pop_front());
      apb_done++;
      ->apb_answered;
    end
  end

  task automatic apb(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                     output logic [31:0] rdata, output bit error);
    apb_request_t request;
    int unsigned  ticket = apb_issued++;
    request.write = write;
    request.addr  = addr;
    request.data  = wdata;
    request.strb  = strb;
    apb_requests.push_back(request);

    // The simulator copies this task into every caller, and a wait on an expression of the copy's
    // own ticket would add one trigger per copy that is evaluated in every time step. The shared
    // event keeps that to one trigger.
    while (apb_done <= ticket) @(apb_answered);
    {error, rdata} = apb_results[ticket];
    apb_results.delete(ticket);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb(1, addr, data, 4'hF, unused, error);
    if (error) $fatal(1, "apb: write %08h to %04h got pslverr", data, addr);
  endtask

  task automatic reg_write_error(logic [15:0] addr, logic [31:0] data, bit expect_error,
                                 string what, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit error;
    apb(1, addr, data, strb, unused, error);
    if (error != expect_error)
      tb_error($sformatf(
               "apb: write %08h to %04h (%s): pslverr %0d, expected %0d",
               data,
               addr,
               what,
               error,
               expect_error
               ));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    bit error;
    apb(0, addr, 32'h0, 4'h0, data, error);
    if (error) $fatal(1, "apb: read of %04h got pslverr", addr);
  endtask

  task automatic reg_check(logic [15:0] addr, logic [31:0] expected, string what,
                           logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (expected & mask))
      tb_error(
          $sformatf(
          "register %s at %04h: %08h, expected %08h (mask %08h)", what, addr, data, expected, mask
          ));
  endtask

  // reset, asserted and released off the clock edges
  task automatic reset_dut(int unsigned cycles = 8);
    #3;
    rst_ni = 1'b0;
    #1;
    check_quiet("right after reset was asserted");
    u_sb.reset_model();
    u_source.clear();
    u_axi.abort();
    ready_seen = 0;
    repeat (cycles) @(negedge clk_i);
    #3;
    rst_ni = 1'b1;
  endtask

  task automatic wait_ready();
    int unsigned waited = 0;
    while (!ready_seen) begin
      @(negedge clk_i);
      waited++;
      if (waited > 16) $fatal(1, "reset: ports not ready 16 cycles after reset");
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk_i);
  endtask

  function automatic logic [31:0] config_value();
    return {16'd0, 4'(CFG.msg_width), 4'(CFG.engines), 4'(CFG.window_rounds), 4'(CFG.patches)};
  endfunction

  task automatic check_defaults(bit skip_store = 0);
    reg_check(REG_ID, ID_VALUE, "ID");
    reg_check(REG_CONFIG, config_value(), "CONFIG", 32'h0000_FFFF);
    reg_check(REG_CTRL, 32'h1, "CTRL");
    reg_check(REG_ITER, IterDefault, "ITER", 32'h0000_3F3F);
    if (!skip_store) reg_check(REG_STORE_STATUS, 32'h0, "STORE_STATUS");
    reg_check(REG_MALFORMED, 32'h0, "MALFORMED");
    reg_check(REG_STALE, 32'h0, "STALE");
    reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    reg_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    for (int p = 0; p < int'(Patches); p++) begin
      reg_check(patch_reg(p, P_CTRL), p_ctrl_value(0, 8, 4, 0), "P_CTRL");
      reg_check(patch_reg(p, P_PROFILE), 32'h0, "P_PROFILE");
      reg_check(patch_reg(p, P_ACTIVE), 32'h0, "P_ACTIVE");
      reg_check(patch_reg(p, P_PERIOD), PERIOD_DEFAULT, "P_PERIOD", 32'h0000_FFFF);
      reg_check(patch_reg(p, P_STATUS), 32'h0, "P_STATUS");
      reg_check(patch_reg(p, P_ROUNDS), 32'h0, "ROUNDS");
      reg_check(patch_reg(p, P_JOBS), 32'h0, "JOBS");
      reg_check(patch_reg(p, P_COMMITS), 32'h0, "COMMITS");
      reg_check(patch_reg(p, P_DROPS), 32'h0, "DROPS");
      reg_check(patch_reg(p, P_REPEATS), 32'h0, "REPEATS");
      reg_check(patch_reg(p, P_FAILURES), 32'h0, "FAILURES");
      reg_check(patch_reg(p, P_LATE), 32'h0, "LATE");
      reg_check(patch_reg(p, P_MAX_LATENCY), 32'h0, "MAX_LATENCY");
      reg_check(patch_reg(p, P_FAULTS), 32'h0, "FAULTS");
      reg_check(patch_reg(p, P_WEIGHT), 32'h0, "P_WEIGHT");
      reg_check(patch_reg(p, P_OSD), 32'h0, "P_OSD");
    end
  endtask

  // counters and state of one patch against the scoreboard
  task automatic check_patch(int p, bit with_jobs = 1);
    logic [31:0] status;
    reg_check(patch_reg(p, P_ROUNDS), u_sb.rounds_count[p], $sformatf("ROUNDS of patch %0d", p));
    reg_check(patch_reg(p, P_DROPS), u_sb.drops_count[p], $sformatf("DROPS of patch %0d", p));
    reg_check(patch_reg(p, P_REPEATS), u_sb.repeats_count[p], $sformatf("REPEATS of patch %0d", p));
    reg_check(patch_reg(p, P_FAULTS), u_sb.faults_count[p], $sformatf("FAULTS of patch %0d", p));
    reg_check(patch_reg(p, P_COMMITS), u_sb.commits_count[p], $sformatf("COMMITS of patch %0d", p));
    reg_check(patch_reg(p, P_FAILURES), u_sb.failures_count[p], $sformatf("FAILURES of patch %0d", p
              ));
    reg_check(patch_reg(p, P_LATE), u_sb.late_count[p], $sformatf("LATE of patch %0d", p));
    reg_check(patch_reg(p, P_MAX_LATENCY), u_sb.max_latency[p], $sformatf(
              "MAX_LATENCY of patch %0d", p), 32'h0000_FFFF);
    if (with_jobs && !u_sb.faulted_since_flush[p])
      reg_check(patch_reg(p, P_JOBS), u_sb.commits_count[p], $sformatf("JOBS of patch %0d", p));
    reg_read(patch_reg(p, P_STATUS), status);
    if (status[2:0] != 3'(u_sb.state[p]))
      tb_error($sformatf(
               "P_STATUS of patch %0d: state %0d, expected %0d", p, status[2:0], u_sb.state[p]));
    if (u_sb.state[p] inside {ST_RUNNING, ST_FAULTED} && status[31:16] != 16'(u_sb.expected_round[p]))
      tb_error($sformatf(
               "P_STATUS of patch %0d: expected round %04h, model %04h",
               p,
               status[31:16],
               u_sb.expected_round[p]
               ));
    if (u_sb.state[p] == ST_FAULTED && status[6:4] != 3'(u_sb.fault_cause[p]))
      tb_error($sformatf(
               "P_STATUS of patch %0d: fault cause %0d, expected %0d",
               p,
               status[6:4],
               u_sb.fault_cause[p]
               ));
  endtask

  // profile images
  localparam int unsigned Images = 3;

  logic [31:0] image_addr[Images][$];
  logic [63:0] image_data[Images][$];

  task automatic read_image(int slot);
    int fd;
    string line;
    logic [31:0] a;
    logic [63:0] d;
    if (image_addr[slot].size() != 0) return;
    fd = $fopen($sformatf("%s/profile%0d.txt", vector_dir, slot), "r");
    if (fd == 0)
      $fatal(1, "cannot open %s/profile%0d.txt (run the vector generator first)", vector_dir, slot);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", a, d) == 2) begin
        image_addr[slot].push_back(a);
        image_data[slot].push_back(d);
      end
    end
    $fclose(fd);
  endtask

  function automatic logic [31:0] to_slot(logic [31:0] addr, int slot);
    return {addr[31:22], 2'(slot), addr[19:0]};
  endfunction

  // every table word of an image, in bursts of random length that stay inside a table
  task automatic write_image(int image, int slot, bit activate, int unsigned max_burst = 16);
    int k = 0;
    read_image(image);
    while (k < image_addr[image].size()) begin
      logic [63:0] data[$];
      logic [31:0] first = image_addr[image][k];
      int unsigned length = rng_range(1, max_burst);
      if (first[16:14] == 3'(TABLE_ACTIVATE)) begin
        k++;
        continue;
      end
      data.push_back(image_data[image][k]);
      k++;
      while (data.size() < length && k < image_addr[image].size() &&
             image_addr[image][k] == first + 32'(8 * data.size()) && image_addr[image][k][16:14] != 3'(TABLE_ACTIVATE)) begin
        data.push_back(image_data[image][k]);
        k++;
      end
      u_axi.burst(to_slot(first, slot), data, AXI_RESP_OKAY, "image");
    end
    if (activate) activate_slot(slot, AXI_RESP_OKAY);
    u_axi.wait_idle();
  endtask

  task automatic activate_slot(int slot, int resp, bit on = 1);
    logic [63:0] data[$];
    data.push_back(64'(on));
    u_axi.burst(prof_addr(slot, SLOT_PHASE, TABLE_ACTIVATE, 0), data, resp, "activate");
  endtask

  task automatic write_word(int slot, logic [31:0] addr, logic [63:0] value,
                            int resp = AXI_RESP_OKAY);
    logic [63:0] data[$];
    data.push_back(value);
    u_axi.burst(to_slot(addr, slot), data, resp, "word");
  endtask

  function automatic logic [63:0] image_word(int image, int unsigned phase, int unsigned kind,
                                             int unsigned index);
    logic [31:0] a = prof_addr(0, phase, kind, index);
    for (int k = 0; k < image_addr[image].size(); k++)
    if (image_addr[image][k] == a) return image_data[image][k];
    $fatal(1, "image %0d holds no word at %08h", image, a);
    return 0;
  endfunction

  task automatic check_slot_state(int slot, int unsigned expected);
    logic [31:0] status;
    reg_read(REG_STORE_STATUS, status);
    if (status[2*slot+:2] != 2'(expected))
      tb_error($sformatf(
               "STORE_STATUS %08h: slot %0d state %0d, expected %0d",
               status,
               slot,
               status[2*slot+:2],
               expected
               ));
  endtask

  // scenario files
  typedef struct {
    bit          used;
    int unsigned window;
    int unsigned commit;
    int unsigned weight;
    int unsigned slot;
    int unsigned phase;
  } patch_setting_t;

  typedef struct {
    int unsigned patch;
    int unsigned experiment;
    int unsigned round;
    int unsigned slot;
    int unsigned phase;
    int unsigned index;
  } swap_t;

  patch_setting_t setting[MAX_PATCHES];
  swap_t swaps[$];

  task automatic load_scenario(string name);
    int fd;
    string line;
    int unsigned f[12];
    fd = $fopen($sformatf("%s/%s.txt", vector_dir, name), "r");
    if (fd == 0)
      $fatal(1, "cannot open %s/%s.txt (run the vector generator first)", vector_dir, name);
    foreach (setting[p]) setting[p].used = 0;
    swaps.delete();
    u_sb.clear_expected();
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      case (line[0])
        "C": begin
          // slot and phase of the first selection are optional and default to zero
          f[4] = 0;
          f[5] = 0;
          void'($sscanf(line, "C %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5]));
          if (f[0] >= Patches) $fatal(1, "scenario %s names patch %0d of a %0d-patch build", name, f[0], Patches);
          setting[f[0]].used = 1;
          setting[f[0]].slot = f[4];
          setting[f[0]].phase = f[5];
          setting[f[0]].window = f[1];
          setting[f[0]].commit = f[2];
          setting[f[0]].weight = f[3];
          u_sb.extras[f[0]] = f[3] != 0;
        end
        "R": begin
          round_packet_t packet;
          logic [63:0] d[5];
          void'($sscanf(
              line,
              "R %h %h %h %h %h %h %h %h %h %h",
              f[0],
              f[1],
              f[2],
              f[3],
              f[4],
              d[0],
              d[1],
              d[2],
              d[3],
              d[4]
          ));
          packet.experiment = f[1];
          packet.round = f[2];
          packet.start = f[3][0];
          packet.last_round = f[4][0];
          for (int k = 0; k < 5; k++) packet.data[k] = d[k];
          u_source.add(f[0], packet);
        end
        "E": begin
          expect_t e;
          void'($sscanf(
              line, "E %h %h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7]
          ));
          e.patch = f[0];
          e.experiment = f[1];
          e.first_round = f[2];
          e.rounds = f[3];
          e.observables = f[4];
          e.failed = f[5][0];
          e.iterations = f[6];
          e.final_job = f[7][0];
          e.fault = 0;
          e.cause = 0;
          u_sb.add_expected(e);
        end
        "O": u_sb.add_outcome(line);
        "S": begin
          swap_t s;
          void'($sscanf(line, "S %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5]));
          s.patch = f[0];
          s.experiment = f[1];
          s.round = f[2];
          s.slot = f[3];
          s.phase = f[4];
          s.index = f[5];
          swaps.push_back(s);
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  task automatic select_profile(int p, int slot = 0, int phase = 0, int effective = 0);
    reg_write(patch_reg(p, P_PROFILE), p_profile_value(slot, phase, effective));
  endtask

  task automatic enable_patches();
    foreach (setting[p]) begin
      if (!setting[p].used) continue;
      select_profile(p, setting[p].slot, setting[p].phase);
      reg_write(patch_reg(p, P_WEIGHT), setting[p].weight);
      reg_write(patch_reg(p, P_CTRL), p_ctrl_value(1, setting[p].window, setting[p].commit, 0));
      reg_check(patch_reg(p, P_STATUS), ST_ARMED, $sformatf("P_STATUS of patch %0d", p), 32'h7);
    end
  endtask

  // swaps are written two round periods ahead of their round
  task automatic schedule_swaps();
    foreach (swaps[k]) begin
      automatic swap_t s = swaps[k];
      fork
        begin
          while (u_source.sent[s.patch] + 2 < s.index) @(negedge clk_i);
          select_profile(s.patch, s.slot, s.phase, s.round);
          $display("[%0d] swap of patch %0d to slot %0d phase %0d at round %04h written", cycle,
                   s.patch, s.slot, s.phase, s.round);
        end
      join_none
    end
  endtask

  // patch p starts at offset + p * stagger, every period cycles
  task automatic start_streams(int unsigned period, int unsigned stagger, int unsigned offset = 50);
    foreach (setting[p]) begin
      if (!setting[p].used) continue;
      reg_write(patch_reg(p, P_PERIOD), period);
      u_source.period[p] = period;
      u_source.begin_stream(p, offset + p * stagger);
    end
  endtask

  task automatic wait_streams(int unsigned limit);
    longint start = cycle;
    while (!u_source.idle() || u_sb.outstanding() != 0) begin
      @(negedge clk_i);
      if (cycle - start > longint'(limit)) begin
        foreach (setting[p])
        if (setting[p].used)
          $display(
              "patch %0d: %0d packets unsent, %0d records outstanding, state %0d",
              p,
              u_source.pending(
                  p
              ),
              u_sb.expected[p].size(),
              u_sb.state[p]
          );
        $fatal(1, "%0d cycles without every record of the scenario", limit);
      end
    end
    wait_cycles(20);
  endtask

  task automatic check_all_patches();
    foreach (setting[p]) if (setting[p].used) check_patch(p);
  endtask

  task automatic report_latency(bit require_deadline);
    int unsigned mean = u_sb.latency_records ? int'(u_sb.latency_sum / u_sb.latency_records) : 0;
    $display("latency: %0d records, mean %0d, max %0d cycles, %0d late, deadline %0d",
             u_sb.latency_records, mean, u_sb.latency_max, u_sb.late_records, DEADLINE_CYCLES);
    if (require_deadline && u_sb.late_records != 0)
      $fatal(
          1, "%0d records later than the deadline of %0d cycles", u_sb.late_records, DEADLINE_CYCLES
      );
  endtask

  // a fresh block with slot 0 loaded
  task automatic bring_up(int slots = 1);
    reset_dut();
    wait_ready();
    u_axi.aw_gap_max = 2;
    u_axi.w_gap_percent = 10;
    u_axi.b_ready_percent = 80;
    for (int s = 0; s < slots; s++) write_image(s, s, 1, 64);
    for (int s = 0; s < slots; s++) check_slot_state(s, SLOT_ACTIVE);
  endtask

  task automatic run_scenario(string name, int unsigned period, int unsigned stagger,
                              bit require_deadline, int unsigned limit);
    load_scenario(name);
    enable_patches();
    schedule_swaps();
    start_streams(period, stagger);
    wait_streams(limit);
    check_all_patches();
    report_latency(require_deadline);
    foreach (setting[p])
      if (setting[p].used)
        $display(
            "patch %0d: %0d records, %0d compared with the model",
            p,
            u_sb.commits_count[p],
            u_sb.compared[p]
        );
  endtask

  `include "tb_top_tests.svh"
  `include "tb_top_register_tests.svh"
  `include "tb_top_param_tests.svh"
  `include "tb_top_cover_tests.svh"
  `include "tb_top_full_tests.svh"
  `include "tb_top_release_tests.svh"
  `include "tb_top_flush_tests.svh"
  `include "tb_top_meet_tests.svh"
  `include "tb_top_gating_tests.svh"
  `include "tb_top_burst_tests.svh"
  `include "tb_top_first_job_tests.svh"
  `include "tb_top_own_extras_tests.svh"
  `include "tb_top_slot_release_tests.svh"
  `include "tb_top_share_tests.svh"

  `TB_TOP_TEST(param_registers)
  `TB_TOP_TEST(param_load)
  `TB_TOP_TEST(window_sweep)
  `TB_TOP_TEST(color_mix)
  `TB_TOP_TEST(code_swap)
  `TB_TOP_TEST(color_phases)

  int unsigned seed = 1;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/toptb/vectors";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", watchdog_limit));
    void'($value$plusargs("max_errors=%d", max_errors));
    apb_trace = $test$plusargs("apb_trace");
    rng_seed(seed);
    $display("tb_top: test %s seed %0d patches %0d window %0d engines %0d msg_width %0d", test_name,
             seed, CFG.patches, CFG.window_rounds, CFG.engines, CFG.msg_width);
    test_started = 1;
    #1;
    if (!test_known) $fatal(1, "unknown test %s", test_name);
  end

endmodule
