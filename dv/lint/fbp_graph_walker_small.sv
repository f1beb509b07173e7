module fbp_graph_walker_small
  import fbp_pkg::*;
#(
    localparam int unsigned Lanes = 32,
    localparam int unsigned Banks = Lanes * 5 / 4,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned QuotientW = $clog2(history_entries(Banks)) + 1,
    localparam int unsigned SlotW = $clog2(MAX_WINDOW),
    localparam int unsigned RowW = $clog2(MAX_WINDOW_BEATS),
    localparam int unsigned WindowDets = MAX_WINDOW * DETS_PER_ROUND
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            table_valid_i,
    output logic            table_ready_o,
    input  fbp_table_flit_t table_flit_i,
    output logic            fence_ack_o,

    input  logic                                 load_i,
    input  fbp_slot_tag_t [MAX_WINDOW-1:0]       tags_i,
    input  window_t                              window_rounds_i,
    input  logic          [WindowDets-1:0]       syndrome_i,
    input  logic          [WindowDets-1:0]       enable_i,
    output logic          [MAX_WINDOW-1:0][15:0] slot_mechs_o,

    input  logic                                    prior_read_i,
    input  logic [          SlotW-1:0]              prior_slot_i,
    output logic                                    init_o,
    output logic [          SlotW-1:0]              init_slot_o,
    output logic [               15:0]              init_mechs_o,
    output logic [MECHS_PER_ROUND-1:0][PRIOR_W-1:0] priors_o,

    input  logic                start_i,
    input  logic                stop_i,
    input  iter_t               guaranteed_i,
    input  logic                resume_i,
    output logic  [GAMMA_W-1:0] gamma_o,

    output logic                             slot_valid_o,
    output logic                             beat_valid_o,
    output logic [     RowW-1:0]             beat_row_o,
    output logic [  ALPHA_W-1:0]             beat_alpha_o,
    output logic                             beat_iter_start_o,
    output logic                             beat_parity_o,
    output logic                             beat_leg_first_o,
    output logic                             beat_leg_end_o,
    output logic                             beat_continued_o,
    output logic [    SlotW-1:0]             beat_slot_o,
    output logic [    Lanes-1:0]             lane_valid_o,
    output logic [    Lanes-1:0]             lane_first_o,
    output logic [    Lanes-1:0]             lane_active_o,
    output logic [    Lanes-1:0]             lane_history_o,
    output logic [    Lanes-1:0]             lane_syndrome_o,
    output logic [    Lanes-1:0]             lane_enable_o,
    output logic [    Lanes-1:0][    BankW-1:0] lane_key_o,
    output logic [    Lanes-1:0][QuotientW-1:0] lane_quotient_o
);

  // the walker of a two-round window at a quarter of the lanes and banks, for layout
  function automatic fbp_cfg_t short_window();
    fbp_cfg_t cfg;
    cfg = FBP_DEFAULT_CFG;
    cfg.window_rounds = 2;
    return cfg;
  endfunction

  localparam fbp_cfg_t ShortWindowCfg = short_window();

  fbp_graph_walker #(
      .CFG       (ShortWindowCfg),
      .LANE_COUNT(Lanes),
      .BANK_COUNT(Banks)
  ) u_walker (
      .clk_i            (clk_i),
      .issue_clk_i      (clk_i),
      .rst_ni           (rst_ni),
      .table_valid_i    (table_valid_i),
      .table_ready_o    (table_ready_o),
      .table_flit_i     (table_flit_i),
      .fence_ack_o      (fence_ack_o),
      .load_i           (load_i),
      .tags_i           (tags_i),
      .window_rounds_i  (window_rounds_i),
      .syndrome_i       (syndrome_i),
      .enable_i         (enable_i),
      .slot_mechs_o     (slot_mechs_o),
      .prior_read_i     (prior_read_i),
      .prior_slot_i     (prior_slot_i),
      .init_o           (init_o),
      .init_slot_o      (init_slot_o),
      .init_mechs_o     (init_mechs_o),
      .priors_o         (priors_o),
      .start_i          (start_i),
      .stop_i           (stop_i),
      .guaranteed_i     (guaranteed_i),
      .resume_i         (resume_i),
      .gamma_o          (gamma_o),
      .slot_valid_o     (slot_valid_o),
      .beat_valid_o     (beat_valid_o),
      .beat_row_o       (beat_row_o),
      .beat_alpha_o     (beat_alpha_o),
      .beat_iter_start_o(beat_iter_start_o),
      .beat_parity_o    (beat_parity_o),
      .beat_leg_first_o (beat_leg_first_o),
      .beat_leg_end_o   (beat_leg_end_o),
      .beat_continued_o (beat_continued_o),
      .beat_slot_o      (beat_slot_o),
      .lane_valid_o     (lane_valid_o),
      .lane_first_o     (lane_first_o),
      .lane_active_o    (lane_active_o),
      .lane_history_o   (lane_history_o),
      .lane_syndrome_o  (lane_syndrome_o),
      .lane_enable_o    (lane_enable_o),
      .lane_key_o       (lane_key_o),
      .lane_quotient_o  (lane_quotient_o)
  );

endmodule
