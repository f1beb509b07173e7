module fbp_conv_ctrl #(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    parameter int unsigned ENGINE_ID = 0,
    parameter type job_flit_t = fbp_pkg::fbp_job_flit_t,
    parameter type result_flit_t = fbp_pkg::fbp_result_flit_t,
    localparam int unsigned Lanes = fbp_pkg::LANES,
    localparam int unsigned MaxSlots = fbp_pkg::MAX_WINDOW,
    localparam int unsigned SlotW = $clog2(MaxSlots),
    localparam int unsigned WindowDets = MaxSlots * fbp_pkg::DETS_PER_ROUND,
    localparam int unsigned HistoryBits = fbp_pkg::HISTORY_ROUNDS * fbp_pkg::MECHS_PER_ROUND
) (
    input logic clk_i,
    input logic rst_ni,

    // job packets
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  job_flit_t job_flit_i,

    // scheduler sideband
    input  fbp_pkg::fbp_sched_to_engine_t sched_i,
    output fbp_pkg::fbp_engine_to_sched_t sched_o,

    // result packets
    output logic         result_valid_o,
    input  logic         result_ready_i,
    output result_flit_t result_flit_o,

    // window to the walker
    output logic                                    load_o,
    output fbp_pkg::fbp_slot_tag_t [  MaxSlots-1:0] tags_o,
    output fbp_pkg::window_t                        window_rounds_o,
    output logic                   [WindowDets-1:0] syndrome_o,
    output logic                   [WindowDets-1:0] enable_o,
    output logic                                    prior_read_o,
    output logic                   [     SlotW-1:0] prior_slot_o,
    output logic                                    start_o,
    output logic                                    stop_o,
    output fbp_pkg::iter_t                          guaranteed_o,
    output logic                                    resume_o,

    // datapath clock
    output logic clock_enable_o,

    // posterior initialisation
    output logic                   blend_o,
    output logic [HistoryBits-1:0] history_o,

    // observations of the check-node pipeline
    input logic read_mark_i,
    input logic read_parity_i,
    input logic check_valid_i,
    input logic check_mark_i,
    input logic check_parity_i,
    input logic check_fail_i,
    input logic write_mark_i,
    input logic write_leg_first_i,
    input logic write_leg_end_i,
    input logic write_parity_i,
    input logic flip_i,

    // decisions
    output logic                               snapshot_o,
    output logic [fbp_pkg::DECISION_ROW_W-1:0] decision_row_o,
    input  logic [                  Lanes-1:0] decision_i
);

  import fbp_pkg::*;

  // the job is stored for the longest window of the build, and the ports keep the package's
  localparam int unsigned Slots = CFG.window_rounds;
  localparam int unsigned FlitW = FLIT_W;
  localparam int unsigned DetFlits = (Slots * DETS_PER_ROUND + FlitW - 1) / FlitW;
  localparam int unsigned FlitCountW = JOB_LEN_W;
  localparam int unsigned RowsW = DECISION_ROW_W;
  localparam int unsigned LinearW = $clog2(Slots * MECHS_PER_ROUND + 1);

  typedef enum logic [1:0] {
    JOB_EMPTY,
    JOB_LOADING,
    JOB_STORED,
    JOB_DECODING
  } job_state_e;

  typedef enum logic [0:0] {
    UNLOAD_IDLE,
    UNLOAD_BUSY
  } unload_state_e;

  job_state_e job_state_q;
  unload_state_e unload_state_q;
  logic ready_q;
  logic start;
  logic decoding;
  logic stop;

  // job packet reception
  logic job_fire;
  logic [FlitCountW-1:0] flit_q;
  // reserved bits of the header flits and the pad of the last history flit are never read
  /* verilator lint_off UNUSEDSIGNAL */
  fbp_job_header_t header_q;
  fbp_job_header_t incoming_header;
  fbp_job_tags_t incoming_tags;
  logic [HISTORY_FLITS-1:0][FlitW-1:0] history_q;
  /* verilator lint_on UNUSEDSIGNAL */
  fbp_slot_tag_t [Slots-1:0] tags_q;
  logic [DetFlits-1:0][FlitW-1:0] syndrome_q;
  logic [DetFlits-1:0][FlitW-1:0] enable_q;
  logic [FlitCountW-1:0] det_flits;
  logic [FlitCountW-1:0] syndrome_end_q;
  logic [FlitCountW-1:0] enable_end_q;
  logic [FlitCountW-1:0] history_end_q;
  logic [FlitCountW-1:0] flit_index;
  logic packet_done;

  assign job_ready_o = ready_q && (job_state_q == JOB_EMPTY || job_state_q == JOB_LOADING);
  assign job_fire = job_valid_i && job_ready_o;
  assign flit_index = (job_state_q == JOB_EMPTY) ? '0 : flit_q;
  assign packet_done = job_fire && job_flit_i.last;
  assign incoming_header = fbp_job_header_t'(job_flit_i.data);
  assign incoming_tags = fbp_job_tags_t'(job_flit_i.data);

  // ceil(96 W / 128) flits of syndrome and as many of enables, taken from the header flit as it
  // arrives so that the section ends below come from flops
  always_comb begin
    logic [FlitCountW+6:0] bits;
    bits = (FlitCountW + 7)'(incoming_header.window_rounds) * (FlitCountW + 7)'(DETS_PER_ROUND)
        + (FlitCountW + 7)'(FlitW - 1);
    det_flits = FlitCountW'(bits >> $clog2(FlitW));
  end

  always_ff @(posedge clk_i) begin
    if (job_fire && flit_index == 0) begin
      syndrome_end_q <= FlitCountW'(2) + det_flits;
      enable_end_q   <= FlitCountW'(2) + (det_flits << 1);
      history_end_q  <= FlitCountW'(2 + HISTORY_FLITS) + (det_flits << 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else if (job_fire) begin
      flit_q <= packet_done ? '0 : flit_index + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      if (flit_index == 0) begin
        header_q   <= fbp_job_header_t'(job_flit_i.data);
        syndrome_q <= '0;
        enable_q   <= '0;
        history_q  <= '0;
      end else if (flit_index == 1) begin
        tags_q <= incoming_tags.tags[Slots-1:0];
      end else if (flit_index < syndrome_end_q) begin
        syndrome_q[flit_index-2] <= job_flit_i.data;
      end else if (flit_index < enable_end_q) begin
        enable_q[flit_index-syndrome_end_q] <= job_flit_i.data;
      end else if (flit_index < history_end_q) begin
        history_q[flit_index-enable_end_q] <= job_flit_i.data;
      end
    end
  end

  // The window leaves through registers of its own, a cycle after the packet's, because the
  // walker sits across the engine. The load and the prior reads of a job go a cycle late with it.
  fbp_slot_tag_t [Slots-1:0] tags_out_q;
  window_t window_out_q;

  always_ff @(posedge clk_i) begin
    tags_out_q   <= tags_q;
    window_out_q <= header_q.window_rounds;
  end

  always_comb begin
    tags_o = '0;
    for (int s = 0; s < Slots; s++) begin
      tags_o[s] = tags_out_q[s];
    end
  end

  assign window_rounds_o = window_out_q;
  assign syndrome_o = WindowDets'(syndrome_q);
  assign enable_o = WindowDets'(enable_q);
  assign history_o = HistoryBits'(history_q);

  // Posterior initialisation from the priors, one slot per cycle, and the restart of a leg,
  // which blends every posterior with its prior. The walker registers each prior read and
  // passes it on to the datapath, so a job's reads are issued with the load, a cycle ahead.
  logic tags_fire;
  logic load_q;
  logic load_out_q;
  logic init_busy_q;
  logic [SlotW-1:0] init_left_q;
  logic [SlotW-1:0] prior_slot_q;
  logic init_q;
  logic blend_q;
  logic blend_busy_q;
  logic resume_q;
  logic init_done;
  logic leg_restart;

  assign tags_fire = job_fire && flit_index == 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q       <= 1'b0;
      load_out_q   <= 1'b0;
      init_busy_q  <= 1'b0;
      init_left_q  <= '0;
      prior_slot_q <= '0;
      init_q       <= 1'b0;
      blend_q      <= 1'b0;
      blend_busy_q <= 1'b0;
      resume_q     <= 1'b0;
    end else begin
      load_q     <= tags_fire;
      load_out_q <= load_q;
      init_q     <= init_busy_q;
      blend_q    <= blend_busy_q;
      // the walker registers the resume, so it leaves with the last blend read
      resume_q   <= blend_busy_q && init_left_q == '0 && decoding && !stop;
      // The prior slot counts up and drives the prior reads. The end of the initialisation
      // has a count of its own that stops at zero, so that synthesis cannot merge the two
      // and the prior slot keeps its own increment as its only load in here.
      if (load_q || leg_restart) begin
        init_busy_q  <= 1'b1;
        blend_busy_q <= leg_restart;
        init_left_q  <= SlotW'(Slots - 1);
        prior_slot_q <= '0;
      end else if (init_busy_q) begin
        prior_slot_q <= prior_slot_q + 1'b1;
        if (init_left_q == '0) begin
          init_busy_q  <= 1'b0;
          blend_busy_q <= 1'b0;
        end else begin
          init_left_q <= init_left_q - 1'b1;
        end
      end
    end
  end

  assign load_o = load_out_q;
  assign prior_read_o = init_busy_q;
  assign prior_slot_o = prior_slot_q;
  assign blend_o = blend_q;
  assign resume_o = resume_q;
  assign init_done = !load_q && !init_busy_q && !init_q;

  // iteration budgets of the stored job and of the decoding job, each with the tag of its start
  logic stored_q;
  logic stored_tag_q;
  iter_t stored_guaranteed_q;
  logic [ITER_W:0] stored_extras_q;
  logic stored_revoke_q;
  logic stored_next;
  logic [ITER_W:0] stored_extras_next;
  logic stored_revoke_next;
  logic tag_q;
  iter_t guaranteed_q;
  logic [ITER_W:0] extras_q;
  logic revoke_q;
  logic [ITER_W:0] budget;
  logic pulse_to_decoding;
  logic pulse_to_stored;

  // a grant or revoke goes to the job whose tag it carries, the decoding job first, and is
  // dropped when that job has stopped
  assign pulse_to_decoding = decoding && sched_i.tag == tag_q;
  assign pulse_to_stored = !pulse_to_decoding
      && (sched_i.start || (stored_q && sched_i.tag == stored_tag_q));

  always_comb begin
    stored_next = stored_q;
    stored_extras_next = stored_extras_q;
    stored_revoke_next = stored_revoke_q;
    if (sched_i.start) begin
      stored_next = 1'b1;
      stored_extras_next = (ITER_W + 1)'(sched_i.extra);
      stored_revoke_next = 1'b0;
    end
    if (pulse_to_stored && sched_i.grant_extra && stored_extras_next != '1) begin
      stored_extras_next = stored_extras_next + 1'b1;
    end
    if (pulse_to_stored && sched_i.revoke) begin
      stored_revoke_next = 1'b1;
    end
    if (start) begin
      stored_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= 1'b0;
      stored_tag_q <= 1'b0;
      stored_guaranteed_q <= '0;
      stored_extras_q <= '0;
      stored_revoke_q <= 1'b0;
      tag_q <= 1'b0;
      guaranteed_q <= '0;
      extras_q <= '0;
      revoke_q <= 1'b0;
    end else begin
      stored_q <= stored_next;
      stored_extras_q <= stored_extras_next;
      stored_revoke_q <= stored_revoke_next;
      if (sched_i.start) begin
        stored_tag_q <= sched_i.tag;
        stored_guaranteed_q <= sched_i.guaranteed;
      end

      // the decoding job takes the stored budget with the pulses of its first cycle
      if (start) begin
        tag_q <= stored_tag_q;
        guaranteed_q <= stored_guaranteed_q;
        extras_q <= stored_extras_next;
        revoke_q <= stored_revoke_next;
      end else if (pulse_to_decoding) begin
        if (sched_i.grant_extra && extras_q != '1) begin
          extras_q <= extras_q + 1'b1;
        end
        if (sched_i.revoke) begin
          revoke_q <= 1'b1;
        end
      end
    end
  end

  assign budget = (ITER_W + 1)'(guaranteed_q) + extras_q;

  // convergence test
  logic [1:0] flip_seen_q;
  logic [1:0] unsatisfied_q;
  logic write_mark_q;
  logic write_leg_first_q;
  logic write_leg_end_q;
  logic write_parity_q;
  iter_t completed_q;
  logic complete;
  logic finished_parity;
  logic converged;
  iter_t completed_next;
  logic stop_converged;
  logic stop_revoked;

  assign decoding = job_state_q == JOB_DECODING;
  assign start = job_state_q == JOB_STORED && init_done && unload_state_q == UNLOAD_IDLE
      && !result_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_seen_q       <= '0;
      unsatisfied_q     <= '0;
      write_mark_q      <= 1'b0;
      write_leg_first_q <= 1'b0;
      write_leg_end_q   <= 1'b0;
      write_parity_q    <= 1'b0;
    end else begin
      write_mark_q      <= write_mark_i;
      write_leg_first_q <= write_leg_first_i;
      write_leg_end_q   <= write_leg_end_i;
      write_parity_q    <= write_parity_i;
      for (int p = 0; p < 2; p++) begin
        if (read_mark_i && read_parity_i == p[0]) begin
          flip_seen_q[p] <= flip_i;
        end else begin
          flip_seen_q[p] <= flip_seen_q[p] || flip_i;
        end
        if (check_mark_i && check_parity_i == p[0]) begin
          unsatisfied_q[p] <= check_valid_i && check_fail_i;
        end else if (check_valid_i && check_parity_i == p[0]) begin
          unsatisfied_q[p] <= unsatisfied_q[p] || check_fail_i;
        end
      end
    end
  end

  // The write-stage flags leave the datapath a stage early and are registered here, so the
  // snapshot leaves flops. A stop in between ends decoding, which masks the stale mark.
  assign complete = decoding && write_mark_q && !write_leg_first_q;
  assign finished_parity = !write_parity_q;
  // The core registers its sign changes and sends the read mark a stage late to match, so the
  // change of the cycle before the write mark is still on flip_i and is added here.
  assign converged = !(flip_seen_q[finished_parity] || flip_i) && !unsatisfied_q[finished_parity];
  assign completed_next = (completed_q == '1) ? completed_q : completed_q + 1'b1;

  always_comb begin
    stop = 1'b0;
    stop_converged = 1'b0;
    stop_revoked = 1'b0;
    if (complete) begin
      if (converged) begin
        stop = 1'b1;
        stop_converged = 1'b1;
      end else if ((ITER_W + 1)'(completed_next) >= budget || completed_next == '1) begin
        stop = 1'b1;
      end else if (revoke_q && completed_next >= guaranteed_q) begin
        stop = 1'b1;
        stop_revoked = 1'b1;
      end
    end else if (decoding && revoke_q && completed_q != '0 && completed_q >= guaranteed_q) begin
      stop = 1'b1;
      stop_revoked = 1'b1;
    end
  end

  assign leg_restart = complete && !stop && write_leg_end_q;
  assign guaranteed_o = stored_guaranteed_q;
  assign snapshot_o = complete;
  assign start_o = start;

  // The walker and the datapath take the stop a cycle late, from a register. The update that
  // lands in that cycle is never snapshot, and the slot the walker issues is squashed.
  logic stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= stop;
    end
  end

  assign stop_o = stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
    end else if (start) begin
      completed_q <= '0;
    end else if (complete) begin
      completed_q <= completed_next;
    end
  end

  // job state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JOB_EMPTY;
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      unique case (job_state_q)
        JOB_EMPTY, JOB_LOADING: begin
          if (packet_done) begin
            job_state_q <= JOB_STORED;
          end else if (job_fire) begin
            job_state_q <= JOB_LOADING;
          end
        end
        JOB_STORED: begin
          if (start) begin
            job_state_q <= JOB_DECODING;
          end
        end
        JOB_DECODING: begin
          if (stop) begin
            job_state_q <= JOB_EMPTY;
          end
        end
        default: job_state_q <= JOB_EMPTY;
      endcase
    end
  end

  // result of the finished job
  fbp_result_header_t result_header_q;
  logic [RowsW-1:0] result_row_count_q;
  logic [LinearW-1:0] result_bits_q;

  always_ff @(posedge clk_i) begin
    if (stop) begin
      logic [LinearW-1:0] bits;
      logic [  LinearW:0] rounded;
      bits = LinearW'(header_q.commit_rounds) * LinearW'(MECHS_PER_ROUND);
      rounded = (LinearW + 1)'(bits) + (LinearW + 1)'(FlitW - 1);
      result_header_q <= '0;
      result_header_q.patch <= header_q.patch;
      result_header_q.epoch <= header_q.epoch;
      result_header_q.window_start <= header_q.window_start;
      result_header_q.commit_rounds <= header_q.commit_rounds;
      result_header_q.final_job <= header_q.final_job;
      result_header_q.iterations <= complete ? completed_next : completed_q;
      result_header_q.converged <= stop_converged;
      result_header_q.revoked <= stop_revoked;
      result_header_q.engine <= engine_t'(ENGINE_ID);
      result_header_q.deadline <= header_q.deadline;
      for (int s = 0; s < Slots; s++) begin
        result_header_q.profile_phase[s] <= {tags_q[s].profile, tags_q[s].phase};
      end
      result_bits_q <= bits;
      result_row_count_q <= RowsW'(rounded >> $clog2(FlitW));
    end
  end

  // unload: header flit, then the committed decision rows
  logic [RowsW:0] unload_flit_q;
  logic out_free;
  logic unload_take;
  logic unload_last;
  logic [RowsW-1:0] unload_row;
  logic [FlitW-1:0] row_data;

  assign out_free = !result_valid_o || result_ready_i;
  assign unload_take = unload_state_q == UNLOAD_BUSY && out_free;
  assign unload_last = unload_flit_q == (RowsW + 1)'(result_row_count_q);
  assign unload_row = RowsW'(unload_flit_q - 1'b1);

  // The datapath registers the row it is given, so the row of the next flit is addressed:
  // one on when a flit is taken in this cycle, the same row otherwise.
  assign decision_row_o = unload_take ? RowsW'(unload_flit_q) : unload_row;

  always_comb begin
    for (int i = 0; i < FlitW; i++) begin
      row_data[i] = decision_i[i]
          && (LinearW'(unload_row) * LinearW'(FlitW) + LinearW'(i)) < result_bits_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unload_state_q <= UNLOAD_IDLE;
      unload_flit_q  <= '0;
      result_valid_o <= 1'b0;
    end else begin
      if (out_free) begin
        result_valid_o <= 1'b0;
      end
      unique case (unload_state_q)
        UNLOAD_IDLE: begin
          if (stop) begin
            unload_state_q <= UNLOAD_BUSY;
            unload_flit_q  <= '0;
          end
        end
        UNLOAD_BUSY: begin
          if (unload_take) begin
            result_valid_o <= 1'b1;
            unload_flit_q  <= unload_flit_q + 1'b1;
            if (unload_last) begin
              unload_state_q <= UNLOAD_IDLE;
            end
          end
        end
        default: unload_state_q <= UNLOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (unload_take) begin
      result_flit_o.source <= engine_t'(ENGINE_ID);
      result_flit_o.last   <= unload_last;
      result_flit_o.data   <= (unload_flit_q == '0) ? FlitW'(result_header_q) : row_data;
    end
  end

  // Datapath clock enable. It is a register, so the gated clock restarts in the cycle after a
  // job's first flit is taken, ahead of the load. It stays on for ClockHold cycles after the
  // last activity so that the initialisation and blend stages of the datapath drain.
  localparam int unsigned ClockHold = 4;

  logic datapath_busy;
  logic [$clog2(ClockHold + 1)-1:0] clock_hold_q;
  logic clock_enable_q;

  assign datapath_busy = job_fire || job_state_q != JOB_EMPTY || unload_state_q == UNLOAD_BUSY
      || stop || stop_q || load_q || load_out_q || init_busy_q || init_q || blend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_hold_q   <= '0;
      clock_enable_q <= 1'b0;
    end else begin
      if (datapath_busy) begin
        clock_hold_q <= ($clog2(ClockHold + 1))'(ClockHold);
      end else if (clock_hold_q != '0) begin
        clock_hold_q <= clock_hold_q - 1'b1;
      end
      clock_enable_q <= datapath_busy || clock_hold_q != '0;
    end
  end

  assign clock_enable_o = clock_enable_q;

  // sideband
  iter_t iteration_count;

  assign iteration_count = decoding ? completed_q : result_header_q.iterations;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_o <= '0;
    end else begin
      sched_o.idle <= job_state_q == JOB_EMPTY && unload_state_q == UNLOAD_IDLE
          && !result_valid_o && !stop;
      sched_o.stored <= stored_next;
      sched_o.ending <= unload_state_q == UNLOAD_BUSY || result_valid_o || stop;
      sched_o.iteration_done <= complete;
      sched_o.iterations <= complete ? completed_next : iteration_count;
      sched_o.patch <= header_q.patch;
    end
  end

`ifndef SYNTHESIS
  initial begin
    if (CFG.window_rounds > MAX_WINDOW || CFG.window_rounds < 2 || CFG.msg_width < 5
        || CFG.msg_width > 8) begin
      $fatal(1, "fbp_conv_ctrl: configuration out of range");
    end
  end

  job_dest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i |-> job_flit_i.dest == engine_t'(ENGINE_ID));
  job_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> 32'(flit_index) < MAX_JOB_FLITS);
  guaranteed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_i.start |-> sched_i.guaranteed != '0);
  result_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i |=> result_valid_o && $stable(
      result_flit_o
  ));
  result_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      unload_state_q == UNLOAD_BUSY |-> 32'(unload_flit_q) < MAX_RESULT_FLITS);
  revoke_keeps_guaranteed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop && stop_revoked |-> (complete ? completed_next : completed_q) >= guaranteed_q);
  start_unstored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_i.start |-> !stored_q);
  start_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_i.start && decoding |-> sched_i.tag != tag_q);
  stored_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stored_q && !start |=> stored_q && $stable(
      stored_tag_q
  ) && $stable(
      stored_guaranteed_q
  ) && stored_extras_q >= $past(
      stored_extras_q
  ) && (stored_revoke_q || !$past(
      stored_revoke_q
  )));
  decode_budget_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> stored_q);
  decode_idle_unload_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_state_q == JOB_DECODING |-> unload_state_q == UNLOAD_IDLE);
`endif

endmodule
