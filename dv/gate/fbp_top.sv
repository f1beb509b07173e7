// the netlist holds one build, whose sizes the FBP_GATE_* macros give
`ifndef FBP_GATE_PATCHES
`define FBP_GATE_PATCHES fbp_pkg::FBP_DEFAULT_CFG.patches
`endif
`ifndef FBP_GATE_WINDOW
`define FBP_GATE_WINDOW fbp_pkg::FBP_DEFAULT_CFG.window_rounds
`endif
`ifndef FBP_GATE_ENGINES
`define FBP_GATE_ENGINES fbp_pkg::FBP_DEFAULT_CFG.engines
`endif
`ifndef FBP_GATE_MSG_WIDTH
`define FBP_GATE_MSG_WIDTH fbp_pkg::FBP_DEFAULT_CFG.msg_width
`endif

module fbp_top
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = '{
        patches: `FBP_GATE_PATCHES,
        window_rounds: `FBP_GATE_WINDOW,
        engines: `FBP_GATE_ENGINES,
        msg_width: `FBP_GATE_MSG_WIDTH,
        job_stages: fbp_pkg::FBP_DEFAULT_CFG.job_stages,
        table_stages: fbp_pkg::FBP_DEFAULT_CFG.table_stages,
        result_stages: fbp_pkg::FBP_DEFAULT_CFG.result_stages
    }
) (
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

  localparam fbp_cfg_t NetlistCfg = '{
      patches: `FBP_GATE_PATCHES,
      window_rounds: `FBP_GATE_WINDOW,
      engines: `FBP_GATE_ENGINES,
      msg_width: `FBP_GATE_MSG_WIDTH,
      job_stages: FBP_DEFAULT_CFG.job_stages,
      table_stages: FBP_DEFAULT_CFG.table_stages,
      result_stages: FBP_DEFAULT_CFG.result_stages
  };

  if (CFG != NetlistCfg) begin : g_other_cfg
    $error("the netlist is built for another configuration");
  end

  // The testbench binds its coverage into fbp_top, which reads inner nets that the netlist
  // no longer has. They are tied off here, so that coverage of the netlist counts ports alone.
  logic                                    rst_n;
  logic             [CFG.patches-1:0][2:0] patch_state;
  window_t          [CFG.patches-1:0]      patch_commit;
  iter_t                                   guaranteed;
  logic                                    det_valid;
  logic                                    det_ready;
  fbp_det_round_t                          det_round;
  logic             [MAX_ENGINES-1:0]      job_valid;
  logic             [MAX_ENGINES-1:0]      job_ready;
  fbp_job_flit_t    [MAX_ENGINES-1:0]      job_flit;
  logic                                    result_valid;
  logic                                    result_ready;
  fbp_result_flit_t                        result_flit;

  assign rst_n        = rst_ni;
  assign patch_state  = '0;
  assign patch_commit = '0;
  assign guaranteed   = '0;
  assign det_valid    = 1'b0;
  assign det_ready    = 1'b0;
  assign det_round    = '0;
  assign job_valid    = '0;
  assign job_ready    = '0;
  assign job_flit     = '0;
  assign result_valid = 1'b0;
  assign result_ready = 1'b0;
  assign result_flit  = '0;

  fbp_top_netlist u_netlist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_axis_syn_tvalid(s_axis_syn_tvalid),
      .s_axis_syn_tready(s_axis_syn_tready),
      .s_axis_syn_tdata(s_axis_syn_tdata),
      .s_axis_syn_tuser(s_axis_syn_tuser),
      .s_axis_syn_tlast(s_axis_syn_tlast),
      .m_axis_frm_tvalid(m_axis_frm_tvalid),
      .m_axis_frm_tready(m_axis_frm_tready),
      .m_axis_frm_tdata(m_axis_frm_tdata),
      .m_axis_frm_tlast(m_axis_frm_tlast),
      .s_axi_prof_awvalid(s_axi_prof_awvalid),
      .s_axi_prof_awready(s_axi_prof_awready),
      .s_axi_prof_awid(s_axi_prof_awid),
      .s_axi_prof_awaddr(s_axi_prof_awaddr),
      .s_axi_prof_awlen(s_axi_prof_awlen),
      .s_axi_prof_awsize(s_axi_prof_awsize),
      .s_axi_prof_awburst(s_axi_prof_awburst),
      .s_axi_prof_wvalid(s_axi_prof_wvalid),
      .s_axi_prof_wready(s_axi_prof_wready),
      .s_axi_prof_wdata(s_axi_prof_wdata),
      .s_axi_prof_wstrb(s_axi_prof_wstrb),
      .s_axi_prof_wlast(s_axi_prof_wlast),
      .s_axi_prof_bvalid(s_axi_prof_bvalid),
      .s_axi_prof_bready(s_axi_prof_bready),
      .s_axi_prof_bid(s_axi_prof_bid),
      .s_axi_prof_bresp(s_axi_prof_bresp),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq_o(irq_o)
  );

endmodule
