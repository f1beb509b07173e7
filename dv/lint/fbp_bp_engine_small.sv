module fbp_bp_engine_small
  import fbp_pkg::*;
#(
    localparam int unsigned Lanes = 32,
    localparam int unsigned Banks = Lanes * 5 / 4,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned QuotientW = $clog2(history_entries(Banks)) + 1,
    localparam int unsigned SlotW = $clog2(MAX_WINDOW),
    localparam int unsigned RowW = $clog2(MAX_WINDOW_BEATS),
    localparam int unsigned HistoryBits = HISTORY_ROUNDS * MECHS_PER_ROUND
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             slot_valid_i,
    input logic                             beat_valid_i,
    input logic [     RowW-1:0]             beat_row_i,
    input logic [  ALPHA_W-1:0]             beat_alpha_i,
    input logic                             beat_iter_start_i,
    input logic                             beat_parity_i,
    input logic                             beat_leg_first_i,
    input logic                             beat_leg_end_i,
    input logic                             beat_continued_i,
    input logic [    SlotW-1:0]             beat_slot_i,
    input logic [    Lanes-1:0]             lane_valid_i,
    input logic [    Lanes-1:0]             lane_first_i,
    input logic [    Lanes-1:0]             lane_active_i,
    input logic [    Lanes-1:0]             lane_history_i,
    input logic [    Lanes-1:0]             lane_syndrome_i,
    input logic [    Lanes-1:0]             lane_enable_i,
    input logic [    Lanes-1:0][    BankW-1:0] lane_key_i,
    input logic [    Lanes-1:0][QuotientW-1:0] lane_quotient_i,

    input logic squash_i,

    input logic                                       init_request_i,
    input logic [     WINDOW_W-2:0]                   init_request_slot_i,
    input logic [             15:0]                   init_request_mechs_i,
    input logic [MECHS_PER_ROUND-1:0][PRIOR_W-1:0] init_priors_i,
    input logic                                       blend_i,
    input logic [      GAMMA_W-1:0]                   gamma_i,
    input logic [  HistoryBits-1:0]                   history_i,

    output logic read_mark_o,
    output logic read_parity_o,
    output logic check_valid_o,
    output logic check_mark_o,
    output logic check_parity_o,
    output logic check_fail_o,
    output logic write_mark_o,
    output logic write_leg_first_o,
    output logic write_leg_end_o,
    output logic write_parity_o,
    output logic flip_o,

    input  logic                      snapshot_i,
    input  logic [DECISION_ROW_W-1:0] decision_row_i,
    output logic [         Lanes-1:0] decision_o
);

  // the message-passing core of a two-round window at a quarter of the lanes and banks, for layout
  function automatic fbp_cfg_t short_window();
    fbp_cfg_t cfg;
    cfg = FBP_DEFAULT_CFG;
    cfg.window_rounds = 2;
    return cfg;
  endfunction

  localparam fbp_cfg_t ShortWindowCfg = short_window();

  fbp_bp_engine #(
      .CFG       (ShortWindowCfg),
      .LANE_COUNT(Lanes),
      .BANK_COUNT(Banks)
  ) u_bp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .slot_valid_i        (slot_valid_i),
      .beat_valid_i        (beat_valid_i),
      .beat_row_i          (beat_row_i),
      .beat_alpha_i        (beat_alpha_i),
      .beat_iter_start_i   (beat_iter_start_i),
      .beat_parity_i       (beat_parity_i),
      .beat_leg_first_i    (beat_leg_first_i),
      .beat_leg_end_i      (beat_leg_end_i),
      .beat_continued_i    (beat_continued_i),
      .beat_slot_i         (beat_slot_i),
      .lane_valid_i        (lane_valid_i),
      .lane_first_i        (lane_first_i),
      .lane_active_i       (lane_active_i),
      .lane_history_i      (lane_history_i),
      .lane_syndrome_i     (lane_syndrome_i),
      .lane_enable_i       (lane_enable_i),
      .lane_key_i          (lane_key_i),
      .lane_quotient_i     (lane_quotient_i),
      .squash_i            (squash_i),
      .init_request_i      (init_request_i),
      .init_request_slot_i (init_request_slot_i),
      .init_request_mechs_i(init_request_mechs_i),
      .init_priors_i       (init_priors_i),
      .blend_i             (blend_i),
      .gamma_i             (gamma_i),
      .history_i           (history_i),
      .read_mark_o         (read_mark_o),
      .read_parity_o       (read_parity_o),
      .check_valid_o       (check_valid_o),
      .check_mark_o        (check_mark_o),
      .check_parity_o      (check_parity_o),
      .check_fail_o        (check_fail_o),
      .write_mark_o        (write_mark_o),
      .write_leg_first_o   (write_leg_first_o),
      .write_leg_end_o     (write_leg_end_o),
      .write_parity_o      (write_parity_o),
      .flip_o              (flip_o),
      .snapshot_i          (snapshot_i),
      .decision_row_i      (decision_row_i),
      .decision_o          (decision_o)
  );

endmodule
