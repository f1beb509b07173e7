module tb_reset_x;
  import fbp_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned WatchCycles = 64;

  logic                   clk_i = 1'b0;
  logic                   rst_ni;
  logic                   syn_tready;
  logic                   frm_tvalid;
  logic [AXIS_DATA_W-1:0] frm_tdata;
  logic                   frm_tlast;
  logic                   awready;
  logic                   wready;
  logic                   bvalid;
  logic [   AXI_ID_W-1:0] bid;
  logic [            1:0] bresp;
  logic                   pready;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pslverr;
  logic                   irq;

  always #0.833 clk_i = !clk_i;

  // every input is idle and known; all state starts unknown
  fbp_top u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_syn_tvalid (1'b0),
      .s_axis_syn_tready (syn_tready),
      .s_axis_syn_tdata  ('0),
      .s_axis_syn_tuser  ('0),
      .s_axis_syn_tlast  (1'b0),
      .m_axis_frm_tvalid (frm_tvalid),
      .m_axis_frm_tready (1'b1),
      .m_axis_frm_tdata  (frm_tdata),
      .m_axis_frm_tlast  (frm_tlast),
      .s_axi_prof_awvalid(1'b0),
      .s_axi_prof_awready(awready),
      .s_axi_prof_awid   ('0),
      .s_axi_prof_awaddr ('0),
      .s_axi_prof_awlen  ('0),
      .s_axi_prof_awsize ('0),
      .s_axi_prof_awburst('0),
      .s_axi_prof_wvalid (1'b0),
      .s_axi_prof_wready (wready),
      .s_axi_prof_wdata  ('0),
      .s_axi_prof_wstrb  ('0),
      .s_axi_prof_wlast  (1'b0),
      .s_axi_prof_bvalid (bvalid),
      .s_axi_prof_bready (1'b1),
      .s_axi_prof_bid    (bid),
      .s_axi_prof_bresp  (bresp),
      .s_apb_psel        (1'b0),
      .s_apb_penable     (1'b0),
      .s_apb_pwrite      (1'b0),
      .s_apb_paddr       ('0),
      .s_apb_pwdata      ('0),
      .s_apb_pstrb       ('0),
      .s_apb_pprot       ('0),
      .s_apb_pready      (pready),
      .s_apb_prdata      (prdata),
      .s_apb_pslverr     (pslverr),
      .irq_o             (irq)
  );

  logic [8:0] control;
  assign control = {
    syn_tready, frm_tvalid, frm_tlast, awready, wready, bvalid, pready, pslverr, irq
  };

  int unsigned unknown_cycles = 0;

  // the outputs are watched from the third cycle of reset on, because the reset is asynchronous
  initial begin
    rst_ni = 1'b0;
    for (int unsigned cycle = 0; cycle < ResetCycles + WatchCycles; cycle++) begin
      @(negedge clk_i);
      if (cycle == ResetCycles) begin
        rst_ni = 1'b1;
      end
      if (cycle >= 2 && $isunknown(control)) begin
        unknown_cycles++;
        $display("unknown control output in cycle %0d: %b", cycle, control);
      end
    end
    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d cycles", unknown_cycles);
    end else begin
      $display("PASS tb_reset_x");
    end
    $finish;
  end

endmodule
