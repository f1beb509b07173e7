module fbp_osd #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter int unsigned BANK_COUNT = fbp_pkg::BANKS,
    // fewer lanes serve the layout at a reduced size, like the datapath
    parameter int unsigned LANE_COUNT = fbp_pkg::LANES,
    parameter int unsigned CANDIDATES = fbp_pkg::OSD_CANDIDATES,
    parameter int unsigned ROWS = fbp_pkg::OSD_ROWS,
    localparam int unsigned Banks = BANK_COUNT,
    localparam int unsigned Lanes = LANE_COUNT,
    localparam int unsigned PostW = CFG.msg_width + 2,
    localparam int unsigned RankW = fbp_pkg::OSD_RANK_W,
    localparam int unsigned EntryW =
        $clog2(fbp_pkg::bank_entries(fbp_pkg::MAX_WINDOW, BANK_COUNT))
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                             start_i,
    input logic                                             revoke_i,
    input fbp_pkg::window_t                                 window_rounds_i,
    input logic             [fbp_pkg::MAX_WINDOW-1:0][15:0] slot_mechs_i,
    output logic                                            busy_o,

    output logic                            row_read_o,
    output logic [ EntryW-1:0]              row_entry_o,
    input  logic                            row_valid_i,
    input  logic [  Banks-1:0][PostW-1:0]   row_value_i,
    input  logic [  Banks-1:0]              row_keep_i,

    output logic                            rank_write_o,
    output logic [ EntryW-1:0]              rank_entry_o,
    output logic [  Banks-1:0][RankW-1:0]   rank_o,
    output logic [  Banks-1:0]              rank_keep_o,

    output logic gather_start_o,
    input  logic gather_valid_i,
    input  logic gather_last_i,
    input  logic gather_continued_i,
    output logic gather_ready_o,

    input logic [Lanes-1:0]            lane_valid_i,
    input logic [Lanes-1:0]            lane_first_i,
    input logic [Lanes-1:0]            lane_active_i,
    input logic [Lanes-1:0]            lane_history_i,
    input logic [Lanes-1:0]            lane_syndrome_i,
    input logic [Lanes-1:0]            lane_enable_i,
    input logic [Lanes-1:0][RankW-1:0] lane_rank_i,
    input logic [Lanes-1:0]            lane_keep_i,
    input logic [Lanes-1:0]            lane_decision_i,

    output logic              decision_write_o,
    output logic [EntryW-1:0] decision_entry_o,
    output logic [ Banks-1:0] decision_o,

    output logic                              done_o,
    output fbp_pkg::fbp_osd_outcome_e         outcome_o,
    output logic [fbp_pkg::OSD_ROW_W-1:0]     rows_o,
    output logic [                     7:0]   kept_o
);

  localparam int unsigned Slots = fbp_pkg::OSD_WRITE_SLOTS;
  localparam int unsigned RowIndexW = $clog2(ROWS);
  localparam int unsigned RowCountW = $clog2(ROWS + 2);

  typedef enum logic [2:0] {
    OSD_IDLE,
    OSD_RANK,
    OSD_GATHER,
    OSD_ELIMINATE,
    OSD_DECIDE,
    OSD_FINISH
  } osd_state_e;

  osd_state_e state_q;
  fbp_pkg::fbp_osd_outcome_e outcome_q;
  fbp_pkg::fbp_osd_outcome_e result_q;
  logic count_start;
  logic decide_start;
  logic eliminate_start;
  logic gather_start_q;
  logic array_enable_q;
  logic rank_done;
  logic decide_done;
  logic gather_done;
  logic eliminate_done;
  logic found;
  logic [CANDIDATES-1:0] solution;
  logic [7:0] kept;
  logic [RowCountW-1:0] gathered_rows;
  logic unreached;
  logic [Slots-1:0] write_valid;
  logic [Slots-1:0][RowIndexW-1:0] write_index;
  logic [Slots-1:0][CANDIDATES:0] write_row;
  logic over;
  logic gather_open;
  logic gather_ready;
  logic finish;

  assign count_start = (state_q == OSD_IDLE) && !busy_o && start_i && !revoke_i;
  assign over = 32'(gathered_rows) > ROWS;

  // a found pass raises done_o in the cycle after its last decision write
  assign finish = (state_q == OSD_FINISH) || ((state_q == OSD_DECIDE) && decide_done);

  // pass control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OSD_IDLE;
      outcome_q <= fbp_pkg::OSD_FOUND;
      result_q <= fbp_pkg::OSD_FOUND;
      gather_start_q <= 1'b0;
      array_enable_q <= 1'b0;
      decide_start <= 1'b0;
      eliminate_start <= 1'b0;
      busy_o <= 1'b0;
      done_o <= 1'b0;
      rows_o <= '0;
      kept_o <= '0;
    end else begin
      gather_start_q <= 1'b0;
      decide_start <= 1'b0;
      eliminate_start <= 1'b0;
      done_o <= 1'b0;
      if (done_o) begin
        busy_o <= 1'b0;
      end
      if (revoke_i) begin
        state_q <= OSD_IDLE;
        array_enable_q <= 1'b0;
        busy_o <= 1'b0;
      end else begin
        unique case (state_q)
          OSD_IDLE: begin
            if (count_start) begin
              state_q <= OSD_RANK;
              busy_o <= 1'b1;
            end
          end
          OSD_RANK: begin
            if (rank_done) begin
              state_q <= OSD_GATHER;
              gather_start_q <= 1'b1;
              array_enable_q <= 1'b1;
            end
          end
          OSD_GATHER: begin
            if (gather_done) begin
              if (unreached) begin
                outcome_q <= fbp_pkg::OSD_UNREACHED;
                state_q <= OSD_FINISH;
                array_enable_q <= 1'b0;
              end else if (over) begin
                outcome_q <= fbp_pkg::OSD_ROWS_OVER;
                state_q <= OSD_FINISH;
                array_enable_q <= 1'b0;
              end else begin
                state_q <= OSD_ELIMINATE;
                eliminate_start <= 1'b1;
              end
            end
          end
          OSD_ELIMINATE: begin
            if (eliminate_done) begin
              array_enable_q <= 1'b0;
              if (found) begin
                outcome_q <= fbp_pkg::OSD_FOUND;
                state_q <= OSD_DECIDE;
                decide_start <= 1'b1;
              end else begin
                outcome_q <= fbp_pkg::OSD_UNSPANNED;
                state_q <= OSD_FINISH;
              end
            end
          end
          OSD_DECIDE: begin
            if (decide_done) begin
              state_q <= OSD_IDLE;
            end
          end
          OSD_FINISH: begin
            state_q <= OSD_IDLE;
          end
          default: state_q <= OSD_IDLE;
        endcase
        if (finish) begin
          done_o <= 1'b1;
          result_q <= outcome_q;
          rows_o <= fbp_pkg::OSD_ROW_W'(gathered_rows);
          kept_o <= kept;
        end
      end
    end
  end

  assign gather_start_o = gather_start_q;

  // Beats are taken only inside the gathering pass, and not in the cycle of its start, which
  // clears the gathering's pipeline.
  assign gather_open = (state_q == OSD_GATHER) && !gather_start_q;
  assign gather_ready_o = gather_ready && gather_open;
  assign outcome_o = result_q;

  // bank rows: the two ranking passes and the decision
  fbp_osd_rank #(
      .CFG       (CFG),
      .BANK_COUNT(BANK_COUNT),
      .CANDIDATES(CANDIDATES)
  ) u_rank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .count_start_i   (count_start),
      .decide_start_i  (decide_start),
      .abort_i         (revoke_i),
      .window_rounds_i (window_rounds_i),
      .slot_mechs_i    (slot_mechs_i),
      .solution_i      (solution),
      .row_read_o      (row_read_o),
      .row_entry_o     (row_entry_o),
      .row_valid_i     (row_valid_i),
      .row_value_i     (row_value_i),
      .row_keep_i      (row_keep_i),
      .rank_write_o    (rank_write_o),
      .rank_entry_o    (rank_entry_o),
      .rank_o          (rank_o),
      .rank_keep_o     (rank_keep_o),
      .decision_write_o(decision_write_o),
      .decision_entry_o(decision_entry_o),
      .decision_o      (decision_o),
      .rank_done_o     (rank_done),
      .decide_done_o   (decide_done),
      .kept_o          (kept)
  );

  // rows of the elimination from the window's beats
  fbp_osd_gather #(
      .LANE_COUNT(LANE_COUNT),
      .CANDIDATES(CANDIDATES),
      .ROWS      (ROWS)
  ) u_gather (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (gather_start_q),
      .abort_i           (revoke_i),
      .gather_valid_i    (gather_valid_i && gather_open),
      .gather_last_i     (gather_last_i),
      .gather_continued_i(gather_continued_i),
      .gather_ready_o    (gather_ready),
      .lane_valid_i      (lane_valid_i),
      .lane_first_i      (lane_first_i),
      .lane_active_i     (lane_active_i),
      .lane_history_i    (lane_history_i),
      .lane_syndrome_i   (lane_syndrome_i),
      .lane_enable_i     (lane_enable_i),
      .lane_rank_i       (lane_rank_i),
      .lane_keep_i       (lane_keep_i),
      .lane_decision_i   (lane_decision_i),
      .write_valid_o     (write_valid),
      .write_index_o     (write_index),
      .write_row_o       (write_row),
      .rows_o            (gathered_rows),
      .unreached_o       (unreached),
      .done_o            (gather_done)
  );

  // elimination array
  fbp_osd_eliminate #(
      .CANDIDATES(CANDIDATES),
      .ROWS      (ROWS)
  ) u_eliminate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .array_enable_i(array_enable_q),
      .write_valid_i (write_valid & {Slots{state_q == OSD_GATHER}}),
      .write_index_i (write_index),
      .write_row_i   (write_row),
      .start_i       (eliminate_start),
      .rows_i        (gathered_rows),
      .abort_i       (revoke_i),
      .done_o        (eliminate_done),
      .found_o       (found),
      .solution_o    (solution)
  );

`ifndef SYNTHESIS
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= count_start;
    end
  end

  busy_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> busy_o);

  done_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> busy_o ##1 !busy_o);

  revoke_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) revoke_i |=> !busy_o && !done_o);

  revoke_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      revoke_i |=> !rank_write_o && !decision_write_o && !row_read_o && !gather_start_o);

  decision_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decision_write_o |-> state_q == OSD_DECIDE);

  // the gathering writes the array only in its own pass
  array_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid != '0 |-> state_q == OSD_GATHER && busy_o);

  rows_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> 32'(rows_o) <= ROWS + 1);

  kept_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> 32'(kept_o) <= CANDIDATES);

  beat_outside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gather_open |-> !gather_ready_o);

  array_clock_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      array_enable_q |-> state_q inside {OSD_GATHER, OSD_ELIMINATE});

  array_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_valid & {Slots{state_q == OSD_GATHER}}) != '0 |-> array_enable_q);
`endif

endmodule
