module fbp_tb_axi_master
  import fbp_pkg::*;
  import fbp_tb_pkg::*;
(
    input  logic                    clk_i,
    output logic                    awvalid_o,
    input  logic                    awready_i,
    output logic [    AXI_ID_W-1:0] awid_o,
    output logic [  AXI_ADDR_W-1:0] awaddr_o,
    output logic [             7:0] awlen_o,
    output logic [             2:0] awsize_o,
    output logic [             1:0] awburst_o,
    output logic                    wvalid_o,
    input  logic                    wready_i,
    output logic [  AXI_DATA_W-1:0] wdata_o,
    output logic [AXI_DATA_W/8-1:0] wstrb_o,
    output logic                    wlast_o,
    input  logic                    bvalid_i,
    output logic                    bready_o,
    input  logic [    AXI_ID_W-1:0] bid_i,
    input  logic [             1:0] bresp_i
);

  localparam int RespAny = -1;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    longint                due;
  } address_t;

  typedef struct {
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic                    last;
    int unsigned             burst;
    bit                      after_address;
  } beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int                  resp;
    string               what;
  } response_t;

  // traffic shape, set by the test
  int unsigned aw_gap_max = 0;
  int unsigned w_gap_percent = 0;
  int unsigned b_ready_percent = 100;

  address_t aw_queue[$];
  beat_t w_queue[$];
  response_t b_queue[$];
  logic [1:0] b_log[$];
  int unsigned issued = 0;
  int unsigned answered = 0;
  int unsigned errors_seen = 0;

  // cycles counted at the falling edges, as tb_top counts them, and the cycle in which each
  // burst's address was accepted
  longint now = 0;
  longint aw_taken[$];

  bit trace = 0;
  bit aw_fire = 0;
  bit w_fire = 0;
  bit b_fire = 0;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  int unsigned aw_wait = 0;

  initial begin
    awvalid_o = 1'b0;
    awid_o = '0;
    awaddr_o = '0;
    awlen_o = '0;
    awsize_o = '0;
    awburst_o = '0;
    wvalid_o = 1'b0;
    wdata_o = '0;
    wstrb_o = '0;
    wlast_o = 1'b0;
    bready_o = 1'b0;
  end

  // queue one burst, its beats and its expected response
  task automatic burst_full(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data[$],
                            input logic [AXI_DATA_W/8-1:0] strb[$], input int resp,
                            input string what, input logic [2:0] size, input logic [1:0] kind,
                            input longint due = 0);
    address_t  a;
    response_t r;
    a.id = 4'(rng_next());
    a.addr = addr;
    a.len = 8'(data.size() - 1);
    a.size = size;
    a.burst = kind;
    a.due = due;
    aw_queue.push_back(a);
    foreach (data[k]) begin
      beat_t b;
      b.data = data[k];
      b.strb = strb[k];
      b.last = (k == data.size() - 1);
      b.burst = issued;
      b.after_address = due != 0;
      w_queue.push_back(b);
    end
    r.id   = a.id;
    r.resp = resp;
    r.what = what;
    b_queue.push_back(r);
    issued++;
  endtask

  task automatic burst(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data[$],
                       input int resp, input string what);
    logic [AXI_DATA_W/8-1:0] strb[$];
    foreach (data[k]) strb.push_back('1);
    burst_full(addr, data, strb, resp, what, 3'd3, AXI_BURST_INCR);
  endtask

  // The address is held back until cycle due and then offered, so that it is accepted in that
  // cycle when awready is high. Its beats follow the accepted address.
  task automatic burst_at(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data[$],
                          input int resp, input string what, input longint due);
    logic [AXI_DATA_W/8-1:0] strb[$];
    foreach (data[k]) strb.push_back('1);
    burst_full(addr, data, strb, resp, what, 3'd3, AXI_BURST_INCR, due);
  endtask

  task automatic wait_idle(input int unsigned limit = 200000);
    int unsigned waited = 0;
    while (answered != issued) begin
      @(negedge clk_i);
      waited++;
      if (waited > limit)
        $fatal(1, "axi: %0d of %0d responses after %0d cycles", answered, issued, limit);
    end
  endtask

  // reset drops every queued transfer
  task automatic abort();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    b_log.delete();
    aw_taken.delete();
    issued = 0;
    answered = 0;
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    aw_fire = 0;
    w_fire = 0;
    b_fire = 0;
  endtask

  initial begin
    trace = $test$plusargs("axi_trace");
    forever begin
      @(negedge clk_i);
      now++;
      if (trace && aw_fire)
        $display("[%0t] axi: aw id %0h addr %08h len %0d", $time, awid_o, awaddr_o, awlen_o);
      if (trace && w_fire)
        $display("[%0t] axi: w %016h strb %02h last %0d", $time, wdata_o, wstrb_o, wlast_o);
      if (trace && b_fire) $display("[%0t] axi: b id %0h resp %0d", $time, b_id, b_resp);

      // transfers of the last edge
      if (aw_fire) begin
        aw_taken.push_back(now - 1);
        void'(aw_queue.pop_front());
        awvalid_o = 1'b0;
        aw_wait   = rng_range(0, aw_gap_max);
      end
      if (w_fire) begin
        void'(w_queue.pop_front());
        wvalid_o = 1'b0;
      end
      if (b_fire) begin
        response_t r;
        if (b_queue.size() == 0) $fatal(1, "axi: B response %0h with no burst outstanding", b_resp);
        r = b_queue.pop_front();
        if (b_id != r.id) $fatal(1, "axi: bid %0h, expected %0h (%s)", b_id, r.id, r.what);
        if (r.resp != RespAny && int'(b_resp) != r.resp)
          $fatal(1, "axi: bresp %0d, expected %0d (%s)", b_resp, r.resp, r.what);
        if (b_resp != AXI_RESP_OKAY) errors_seen++;
        b_log.push_back(b_resp);
        answered++;
      end

      // drive
      if (!awvalid_o && aw_queue.size() != 0) begin
        if (aw_wait != 0) aw_wait--;
        else if (now >= aw_queue[0].due) begin
          awvalid_o = 1'b1;
          awid_o = aw_queue[0].id;
          awaddr_o = aw_queue[0].addr;
          awlen_o = aw_queue[0].len;
          awsize_o = aw_queue[0].size;
          awburst_o = aw_queue[0].burst;
        end
      end
      if (!wvalid_o && w_queue.size() != 0 &&
          (!w_queue[0].after_address || aw_taken.size() > w_queue[0].burst) &&
          !rng_percent(w_gap_percent)) begin
        wvalid_o = 1'b1;
        wdata_o  = w_queue[0].data;
        wstrb_o  = w_queue[0].strb;
        wlast_o  = w_queue[0].last;
      end
      bready_o = rng_percent(b_ready_percent);

      #1;
      aw_fire = awvalid_o && awready_i;
      w_fire = wvalid_o && wready_i;
      b_fire = bvalid_i && bready_o;
      b_id = bid_i;
      b_resp = bresp_i;
    end
  end

endmodule
