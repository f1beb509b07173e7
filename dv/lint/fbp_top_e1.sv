module fbp_top_e1
  import fbp_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  fbp_syn_req_t   syn_req_i,
    output fbp_syn_rsp_t   syn_rsp_o,
    output fbp_frm_req_t   frm_req_o,
    input  fbp_frm_rsp_t   frm_rsp_i,
    input  fbp_axi_w_req_t prof_req_i,
    output fbp_axi_w_rsp_t prof_rsp_o,
    input  fbp_apb_req_t   apb_req_i,
    output fbp_apb_rsp_t   apb_rsp_o,
    output logic           irq_o
);

  function automatic fbp_cfg_t one_engine();
    fbp_cfg_t cfg;
    cfg = FBP_DEFAULT_CFG;
    cfg.engines = 1;
    return cfg;
  endfunction

  localparam fbp_cfg_t OneEngineCfg = one_engine();

  fbp_top #(
      .CFG(OneEngineCfg)
  ) top (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .syn_req_i (syn_req_i),
      .syn_rsp_o (syn_rsp_o),
      .frm_req_o (frm_req_o),
      .frm_rsp_i (frm_rsp_i),
      .prof_req_i(prof_req_i),
      .prof_rsp_o(prof_rsp_o),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .irq_o     (irq_o)
  );

endmodule
