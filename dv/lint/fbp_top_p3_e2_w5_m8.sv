module fbp_top_p3_e2_w5_m8
  import fbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   s_axis_syn_tvalid,
    output logic                   s_axis_syn_tready,
    input  logic [AXIS_DATA_W-1:0] s_axis_syn_tdata,
    input  logic [ SYN_USER_W-1:0] s_axis_syn_tuser,
    input  logic                   s_axis_syn_tlast,

    output logic                   m_axis_frm_tvalid,
    input  logic                   m_axis_frm_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_frm_tdata,
    output logic                   m_axis_frm_tlast,

    input  logic                    s_axi_prof_awvalid,
    output logic                    s_axi_prof_awready,
    input  logic [    AXI_ID_W-1:0] s_axi_prof_awid,
    input  logic [  AXI_ADDR_W-1:0] s_axi_prof_awaddr,
    input  logic [             7:0] s_axi_prof_awlen,
    input  logic [             2:0] s_axi_prof_awsize,
    input  logic [             1:0] s_axi_prof_awburst,
    input  logic                    s_axi_prof_wvalid,
    output logic                    s_axi_prof_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_prof_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_prof_wstrb,
    input  logic                    s_axi_prof_wlast,
    output logic                    s_axi_prof_bvalid,
    input  logic                    s_axi_prof_bready,
    output logic [    AXI_ID_W-1:0] s_axi_prof_bid,
    output logic [             1:0] s_axi_prof_bresp,

    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic                    s_apb_pready,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pslverr,

    output logic irq_o
);

  function automatic fbp_cfg_t build_cfg();
    fbp_cfg_t cfg;
    cfg = FBP_DEFAULT_CFG;
    cfg.patches = 3;
    cfg.engines = 2;
    cfg.window_rounds = 5;
    cfg.msg_width = 8;
    return cfg;
  endfunction

  localparam fbp_cfg_t BuildCfg = build_cfg();

  fbp_top #(
      .CFG(BuildCfg)
  ) top (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_syn_tvalid (s_axis_syn_tvalid),
      .s_axis_syn_tready (s_axis_syn_tready),
      .s_axis_syn_tdata  (s_axis_syn_tdata),
      .s_axis_syn_tuser  (s_axis_syn_tuser),
      .s_axis_syn_tlast  (s_axis_syn_tlast),
      .m_axis_frm_tvalid (m_axis_frm_tvalid),
      .m_axis_frm_tready (m_axis_frm_tready),
      .m_axis_frm_tdata  (m_axis_frm_tdata),
      .m_axis_frm_tlast  (m_axis_frm_tlast),
      .s_axi_prof_awvalid(s_axi_prof_awvalid),
      .s_axi_prof_awready(s_axi_prof_awready),
      .s_axi_prof_awid   (s_axi_prof_awid),
      .s_axi_prof_awaddr (s_axi_prof_awaddr),
      .s_axi_prof_awlen  (s_axi_prof_awlen),
      .s_axi_prof_awsize (s_axi_prof_awsize),
      .s_axi_prof_awburst(s_axi_prof_awburst),
      .s_axi_prof_wvalid (s_axi_prof_wvalid),
      .s_axi_prof_wready (s_axi_prof_wready),
      .s_axi_prof_wdata  (s_axi_prof_wdata),
      .s_axi_prof_wstrb  (s_axi_prof_wstrb),
      .s_axi_prof_wlast  (s_axi_prof_wlast),
      .s_axi_prof_bvalid (s_axi_prof_bvalid),
      .s_axi_prof_bready (s_axi_prof_bready),
      .s_axi_prof_bid    (s_axi_prof_bid),
      .s_axi_prof_bresp  (s_axi_prof_bresp),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq_o             (irq_o)
  );

endmodule
