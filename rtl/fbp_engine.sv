module fbp_engine #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter int unsigned ENGINE_ID = 0,
    parameter int unsigned BANK_COUNT = fbp_pkg::BANKS,
    parameter type job_flit_t = fbp_pkg::fbp_job_flit_t,
    parameter type table_flit_t = fbp_pkg::fbp_table_flit_t,
    parameter type result_flit_t = fbp_pkg::fbp_result_flit_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  job_flit_t job_flit_i,

    input  logic        table_valid_i,
    output logic        table_ready_o,
    input  table_flit_t table_flit_i,
    output logic        fence_ack_o,

    input  fbp_pkg::fbp_sched_to_engine_t sched_i,
    output fbp_pkg::fbp_engine_to_sched_t sched_o,

    output logic         result_valid_o,
    input  logic         result_ready_i,
    output result_flit_t result_flit_o
);

  import fbp_pkg::*;

  localparam int unsigned Lanes = LANES;
  localparam int unsigned Banks = BANK_COUNT;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned QuotientW = $clog2(history_entries(Banks)) + 1;
  localparam int unsigned Slots = MAX_WINDOW;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned RowW = $clog2(MAX_WINDOW_BEATS);
  localparam int unsigned WindowDets = Slots * DETS_PER_ROUND;
  localparam int unsigned HistoryBits = HISTORY_ROUNDS * MECHS_PER_ROUND;

  // window of the job
  logic load;
  fbp_slot_tag_t [Slots-1:0] tags;
  window_t window_rounds;
  logic [WindowDets-1:0] syndrome;
  logic [WindowDets-1:0] enable;
  logic [Slots-1:0][15:0] slot_mechs;
  logic prior_read;
  logic [SlotW-1:0] prior_slot;
  logic [MECHS_PER_ROUND-1:0][PRIOR_W-1:0] priors;
  logic start;
  logic stop;
  iter_t guaranteed;
  logic resume;
  logic [GAMMA_W-1:0] gamma;
  logic blend;

  // beat from the walker
  logic slot_valid;
  logic beat_valid;
  logic [RowW-1:0] beat_row;
  logic [ALPHA_W-1:0] beat_alpha;
  logic beat_iter_start;
  logic beat_parity;
  logic beat_leg_first;
  logic beat_leg_end;
  logic beat_continued;
  logic [SlotW-1:0] beat_slot;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] lane_first;
  logic [Lanes-1:0] lane_active;
  logic [Lanes-1:0] lane_history;
  logic [Lanes-1:0] lane_syndrome;
  logic [Lanes-1:0] lane_enable;
  logic [Lanes-1:0][BankW-1:0] lane_key;
  logic [Lanes-1:0][QuotientW-1:0] lane_quotient;

  // initialisation and convergence
  logic init;
  logic [SlotW-1:0] init_slot;
  logic [15:0] init_mechs;
  logic [HistoryBits-1:0] history;
  logic read_mark;
  logic read_parity;
  logic check_valid;
  logic check_mark;
  logic check_parity;
  logic check_fail;
  logic write_mark;
  logic write_leg_first;
  logic write_leg_end;
  logic write_parity;
  logic flip;
  logic snapshot;
  logic [DECISION_ROW_W-1:0] decision_row;
  logic [Lanes-1:0] decision;

  // datapath clock, off while the engine holds no job and is not unloading
  logic datapath_clock_enable;
  logic datapath_clk;

  fbp_clock_gate u_datapath_gate (
      .clk_i        (clk_i),
      .enable_i     (datapath_clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (datapath_clk)
  );

  fbp_graph_walker #(
      .CFG         (CFG),
      .table_flit_t(table_flit_t),
      .BANK_COUNT  (Banks)
  ) u_walker (
      .clk_i            (clk_i),
      .issue_clk_i      (clk_i),
      .rst_ni           (rst_ni),
      .table_valid_i    (table_valid_i),
      .table_ready_o    (table_ready_o),
      .table_flit_i     (table_flit_i),
      .fence_ack_o      (fence_ack_o),
      .load_i           (load),
      .tags_i           (tags),
      .window_rounds_i  (window_rounds),
      .syndrome_i       (syndrome),
      .enable_i         (enable),
      .slot_mechs_o     (slot_mechs),
      .prior_read_i     (prior_read),
      .prior_slot_i     (prior_slot),
      .init_o           (init),
      .init_slot_o      (init_slot),
      .init_mechs_o     (init_mechs),
      .priors_o         (priors),
      .start_i          (start),
      .stop_i           (stop),
      .guaranteed_i     (guaranteed),
      .resume_i         (resume),
      .gamma_o          (gamma),
      .slot_valid_o     (slot_valid),
      .beat_valid_o     (beat_valid),
      .beat_row_o       (beat_row),
      .beat_alpha_o     (beat_alpha),
      .beat_iter_start_o(beat_iter_start),
      .beat_parity_o    (beat_parity),
      .beat_leg_first_o (beat_leg_first),
      .beat_leg_end_o   (beat_leg_end),
      .beat_continued_o (beat_continued),
      .beat_slot_o      (beat_slot),
      .lane_valid_o     (lane_valid),
      .lane_first_o     (lane_first),
      .lane_active_o    (lane_active),
      .lane_history_o   (lane_history),
      .lane_syndrome_o  (lane_syndrome),
      .lane_enable_o    (lane_enable),
      .lane_key_o       (lane_key),
      .lane_quotient_o  (lane_quotient)
  );

  fbp_bp_engine #(
      .CFG       (CFG),
      .BANK_COUNT(Banks)
  ) u_bp (
      .clk_i               (datapath_clk),
      .rst_ni              (rst_ni),
      .slot_valid_i        (slot_valid),
      .beat_valid_i        (beat_valid),
      .beat_row_i          (beat_row),
      .beat_alpha_i        (beat_alpha),
      .beat_iter_start_i   (beat_iter_start),
      .beat_parity_i       (beat_parity),
      .beat_leg_first_i    (beat_leg_first),
      .beat_leg_end_i      (beat_leg_end),
      .beat_continued_i    (beat_continued),
      .beat_slot_i         (beat_slot),
      .lane_valid_i        (lane_valid),
      .lane_first_i        (lane_first),
      .lane_active_i       (lane_active),
      .lane_history_i      (lane_history),
      .lane_syndrome_i     (lane_syndrome),
      .lane_enable_i       (lane_enable),
      .lane_key_i          (lane_key),
      .lane_quotient_i     (lane_quotient),
      .squash_i            (stop),
      .init_request_i      (init),
      .init_request_slot_i (init_slot),
      .init_request_mechs_i(init_mechs),
      .init_priors_i       (priors),
      .blend_i             (blend),
      .gamma_i             (gamma),
      .history_i           (history),
      .read_mark_o         (read_mark),
      .read_parity_o       (read_parity),
      .check_valid_o       (check_valid),
      .check_mark_o        (check_mark),
      .check_parity_o      (check_parity),
      .check_fail_o        (check_fail),
      .write_mark_o        (write_mark),
      .write_leg_first_o   (write_leg_first),
      .write_leg_end_o     (write_leg_end),
      .write_parity_o      (write_parity),
      .flip_o              (flip),
      .snapshot_i          (snapshot),
      .decision_row_i      (decision_row),
      .decision_o          (decision)
  );

  fbp_conv_ctrl #(
      .CFG          (CFG),
      .ENGINE_ID    (ENGINE_ID),
      .job_flit_t   (job_flit_t),
      .result_flit_t(result_flit_t)
  ) u_conv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready_o),
      .job_flit_i       (job_flit_i),
      .sched_i          (sched_i),
      .sched_o          (sched_o),
      .result_valid_o   (result_valid_o),
      .result_ready_i   (result_ready_i),
      .result_flit_o    (result_flit_o),
      .load_o           (load),
      .tags_o           (tags),
      .window_rounds_o  (window_rounds),
      .syndrome_o       (syndrome),
      .enable_o         (enable),
      .prior_read_o     (prior_read),
      .prior_slot_o     (prior_slot),
      .start_o          (start),
      .stop_o           (stop),
      .guaranteed_o     (guaranteed),
      .resume_o         (resume),
      .clock_enable_o   (datapath_clock_enable),
      .blend_o          (blend),
      .history_o        (history),
      .read_mark_i      (read_mark),
      .read_parity_i    (read_parity),
      .check_valid_i    (check_valid),
      .check_mark_i     (check_mark),
      .check_parity_i   (check_parity),
      .check_fail_i     (check_fail),
      .write_mark_i     (write_mark),
      .write_leg_first_i(write_leg_first),
      .write_leg_end_i  (write_leg_end),
      .write_parity_i   (write_parity),
      .flip_i           (flip),
      .snapshot_o       (snapshot),
      .decision_row_o   (decision_row),
      .decision_i       (decision)
  );

`ifndef SYNTHESIS
  // the datapath's initialisation request is the control's prior read of the cycle before
  init_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init == $past(
      prior_read
  ) && (!init || init_slot == $past(
      prior_slot
  )));
  // past the first read of a load or restart, the count from the phase tables is the slot's
  init_mechs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init && $past(
      init
  ) |-> init_mechs == slot_mechs[init_slot]);

  // The gate must be off once the engine has reported idle for 15 cycles, which covers the
  // hold after a revoke that lands in a leg restart. It must be on whenever the datapath takes
  // an input, and two cycles ahead of a result flit, whose rows the datapath registers.
  logic job_fire;
  logic [3:0] idle_cycles;
  logic result_held;

  assign job_fire = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cycles <= '0;
      result_held <= 1'b0;
    end else begin
      if (!sched_o.idle || job_fire) begin
        idle_cycles <= '0;
      end else if (idle_cycles != '1) begin
        idle_cycles <= idle_cycles + 1'b1;
      end
      result_held <= result_valid_o && !result_ready_i;
    end
  end

  datapath_clock_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_cycles == '1 |-> !datapath_clock_enable);
  datapath_clock_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_fire |=> datapath_clock_enable);
  datapath_clock_input_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load || prior_read || init || start || stop || slot_valid || snapshot || blend
      |-> datapath_clock_enable);
  datapath_clock_unload_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o && !result_held |-> $past(
      datapath_clock_enable, 2
  ));
`endif

endmodule
