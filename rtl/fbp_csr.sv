module fbp_csr
  import fbp_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG,
    parameter type apb_req_t = fbp_apb_req_t,
    parameter type apb_rsp_t = fbp_apb_rsp_t,
    parameter int unsigned FAULT_SOURCES = 2,
    localparam int unsigned PHASE_COUNT_W = PHASE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    output stamp_t stamp_o,
    output logic   global_enable_o,
    output iter_t  guaranteed_o,
    output iter_t  maximum_o,

    output logic    [CFG.patches-1:0] patch_enable_o,
    output window_t [CFG.patches-1:0] patch_window_o,
    output window_t [CFG.patches-1:0] patch_commit_o,
    output logic    [CFG.patches-1:0][15:0] patch_period_o,
    output iter_t   [CFG.patches-1:0] patch_weight_o,
    output logic    [CFG.patches-1:0] patch_osd_enable_o,
    output iter_t   [CFG.patches-1:0] patch_osd_extras_o,
    output logic    [CFG.patches-1:0] patch_halt_o,
    output logic    [CFG.patches-1:0] flush_o,

    input logic [CFG.patches-1:0] packet_busy_i,
    input logic [CFG.patches-1:0] holding_i,

    input  fbp_fault_event_t [FAULT_SOURCES-1:0] fault_i,
    output fbp_fault_event_t                     fault_record_o,

    input logic   [CFG.patches-1:0][2:0] patch_state_i,
    input round_t [CFG.patches-1:0]      expected_round_i,

    output logic     sel_write_valid_o,
    output patch_t   sel_write_patch_o,
    output profile_t sel_write_profile_o,
    output phase_t   sel_write_phase_o,
    output round_t   sel_write_round_o,
    input  logic     sel_write_done_i,
    input  logic     sel_write_ok_i,

    input logic     [CFG.patches-1:0] pending_valid_i,
    input logic     [CFG.patches-1:0] active_valid_i,
    input profile_t [CFG.patches-1:0] active_profile_i,
    input phase_t   [CFG.patches-1:0] active_phase_i,
    input round_t   [CFG.patches-1:0] boundary_round_i,

    input fbp_slot_state_e [PROFILES-1:0] slot_state_i,
    input logic            [         3:0] store_error_i,
    input profile_t                       store_error_slot_i,

    input logic [PROFILES-1:0][PHASE_COUNT_W-1:0] slot_phases_i,

    input logic   [CFG.patches-1:0] count_round_i,
    input logic   [CFG.patches-1:0] count_drop_i,
    input logic   [CFG.patches-1:0] count_repeat_i,
    input logic                     count_malformed_i,
    input logic   [CFG.patches-1:0] count_job_i,
    input logic   [CFG.patches-1:0] count_commit_i,
    input logic   [CFG.patches-1:0] count_failure_i,
    input logic   [CFG.patches-1:0] count_late_i,
    input logic                     count_stale_i,
    input logic                     latency_valid_i,
    input patch_t                   latency_patch_i,
    input logic   [           15:0] latency_i
);

  localparam logic [31:0] ID_VALUE = 32'h4642_5044;
  localparam int unsigned PATCH_BASE = 'h100;
  localparam int unsigned PATCH_STRIDE = 'h40;
  localparam int unsigned PATCH_INDEX_W = (CFG.patches > 1) ? $clog2(CFG.patches) : 1;
  localparam int unsigned COUNTERS = 9;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam iter_t ITER_LIMIT = iter_t'(MAX_EXTRA);
  localparam window_t WINDOW_RESET = window_t'(CFG.window_rounds);
  localparam window_t COMMIT_RESET = window_t'(CFG.window_rounds / 2);

  typedef enum logic [7:0] {
    REG_ID           = 8'h00,
    REG_CONFIG       = 8'h04,
    REG_CTRL         = 8'h08,
    REG_ITER         = 8'h0C,
    REG_TIME         = 8'h10,
    REG_STORE_STATUS = 8'h14,
    REG_MALFORMED    = 8'h18,
    REG_STALE        = 8'h1C,
    REG_IRQ_STATUS   = 8'h20,
    REG_IRQ_ENABLE   = 8'h24
  } global_reg_e;

  typedef enum logic [5:0] {
    P_CTRL        = 6'h00,
    P_PROFILE     = 6'h04,
    P_ACTIVE      = 6'h08,
    P_PERIOD      = 6'h0C,
    P_STATUS      = 6'h10,
    P_ROUNDS      = 6'h14,
    P_JOBS        = 6'h18,
    P_COMMITS     = 6'h1C,
    P_DROPS       = 6'h20,
    P_REPEATS     = 6'h24,
    P_FAILURES    = 6'h28,
    P_LATE        = 6'h2C,
    P_MAX_LATENCY = 6'h30,
    P_FAULTS      = 6'h34,
    P_WEIGHT      = 6'h38,
    P_OSD         = 6'h3C
  } patch_reg_e;

  typedef enum int unsigned {
    COUNT_ROUNDS   = 0,
    COUNT_JOBS     = 1,
    COUNT_COMMITS  = 2,
    COUNT_DROPS    = 3,
    COUNT_REPEATS  = 4,
    COUNT_FAILURES = 5,
    COUNT_LATE     = 6,
    COUNT_FAULTS   = 7,
    COUNT_LATENCY  = 8
  } counter_e;

  typedef enum logic [1:0] {
    IRQ_FAULT = 2'd0,
    IRQ_LATE  = 2'd1,
    IRQ_STORE = 2'd2
  } irq_cause_e;

  localparam int unsigned IRQ_CAUSES = 3;

  typedef struct packed {
    round_t   round;
    phase_t   phase;
    profile_t slot;
  } selection_t;

  // stamp counter
  stamp_t stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  assign stamp_o = stamp_q;

  // access decode
  logic setup;
  logic access;
  logic write;
  logic global_space;
  logic [7:0] global_offset;
  logic patch_space;
  logic [PATCH_INDEX_W-1:0] patch_index;
  logic [5:0] patch_offset;
  logic [APB_ADDR_W-1:0] patch_relative;

  // protection attributes are accepted and not checked
  logic unused_prot;

  assign unused_prot = ^apb_req_i.pprot;
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write = access && apb_req_i.pwrite;
  assign global_space = (apb_req_i.paddr < APB_ADDR_W'(PATCH_BASE));
  assign global_offset = apb_req_i.paddr[7:0];
  assign patch_relative = apb_req_i.paddr - APB_ADDR_W'(PATCH_BASE);
  assign patch_space = !global_space &&
      (32'(apb_req_i.paddr) < PATCH_BASE + PATCH_STRIDE * CFG.patches);
  assign patch_index = PATCH_INDEX_W'(patch_relative >> $clog2(PATCH_STRIDE));
  assign patch_offset = patch_relative[5:0];

  // registers
  logic global_enable_q;
  iter_t guaranteed_q;
  iter_t maximum_q;
  logic [IRQ_CAUSES-1:0] irq_status_q;
  logic [IRQ_CAUSES-1:0] irq_enable_q;
  logic [31:0] malformed_q;
  logic [31:0] stale_q;
  logic [CFG.patches-1:0] enable_q;
  window_t [CFG.patches-1:0] window_q;
  window_t [CFG.patches-1:0] commit_q;
  logic [CFG.patches-1:0][15:0] period_q;
  iter_t [CFG.patches-1:0] weight_q;
  logic [CFG.patches-1:0] osd_enable_q;
  iter_t [CFG.patches-1:0] osd_extras_q;
  selection_t [CFG.patches-1:0] profile_q;
  logic [CFG.patches-1:0] faulted_q;
  fbp_fault_e [CFG.patches-1:0] fault_cause_q;
  logic [CFG.patches-1:0] flushing_q;
  logic [CFG.patches-1:0][$clog2(SETTLE_CYCLES+1)-1:0] settle_q;
  logic [CFG.patches-1:0][COUNTERS-1:0][31:0] counter_q;

  // patch state as software sees it
  logic [CFG.patches-1:0][2:0] state_view;

  always_comb begin
    for (int patch = 0; patch < CFG.patches; patch++) begin
      if (flushing_q[patch]) begin
        state_view[patch] = 3'd5;
      end else if (faulted_q[patch]) begin
        state_view[patch] = 3'd4;
      end else if (patch_state_i[patch] == 3'd0 && enable_q[patch]) begin
        // read ARMED while the ingress still holds DISABLED with the enable set, because it
        // already judges packets as ARMED in that cycle (after an enable write or a flush)
        state_view[patch] = 3'd1;
      end else begin
        state_view[patch] = patch_state_i[patch];
      end
    end
  end

  // write checks
  logic [31:0] wdata;
  logic strobes_full;
  window_t new_window;
  window_t new_commit;
  logic window_legal;
  logic patch_settled;
  logic selection_known;
  logic write_error;
  logic read_error;
  logic select_write;
  logic phase_in_profile;

  assign wdata = apb_req_i.pwdata;
  assign strobes_full = &apb_req_i.pstrb;
  assign new_window = wdata[7:4];
  assign new_commit = wdata[11:8];
  assign window_legal = (new_window >= window_t'(2)) &&
      (32'(new_window) <= CFG.window_rounds) && (new_commit >= window_t'(1)) &&
      (new_commit < new_window);
  assign patch_settled = (32'(patch_index) < CFG.patches) &&
      ((state_view[patch_index] == 3'd0) || (state_view[patch_index] == 3'd1));
  assign selection_known = (32'(patch_index) < CFG.patches) &&
      (pending_valid_i[patch_index] || active_valid_i[patch_index]);

  always_comb begin
    write_error = !strobes_full;
    if (global_space) begin
      unique case (global_offset)
        REG_CTRL, REG_ITER, REG_IRQ_STATUS, REG_IRQ_ENABLE: ;
        default: write_error = 1'b1;
      endcase
      if ((global_offset == REG_ITER) && ((wdata[5:0] == '0) || (wdata[5:0] > wdata[13:8]) ||
                                          (wdata[13:8] > ITER_LIMIT))) begin
        write_error = 1'b1;
      end
    end else if (patch_space) begin
      if (32'(patch_index) < CFG.patches) begin
        unique case (patch_offset)
          P_CTRL: begin
            if (((new_window != window_q[patch_index]) || (new_commit != commit_q[patch_index])) &&
                (!patch_settled || !window_legal)) begin
              write_error = 1'b1;
            end
            if (wdata[0] && !enable_q[patch_index] && !selection_known) begin
              write_error = 1'b1;
            end
          end
          P_PROFILE: write_error = write_error || !sel_write_done_i || !sel_write_ok_i;
          P_PERIOD, P_WEIGHT, P_OSD: ;
          default: write_error = 1'b1;
        endcase
      end
    end else begin
      write_error = 1'b1;
    end
  end

  always_comb begin
    read_error = 1'b0;
    if (global_space) begin
      unique case (global_offset)
        REG_ID, REG_CONFIG, REG_CTRL, REG_ITER, REG_TIME, REG_STORE_STATUS, REG_MALFORMED,
            REG_STALE, REG_IRQ_STATUS, REG_IRQ_ENABLE:
        ;
        default: read_error = 1'b1;
      endcase
    end else if (patch_space) begin
      read_error = patch_offset[1:0] != 2'b00;
    end else begin
      read_error = 1'b1;
    end
  end

  // selection writes go to the store in the setup phase and are answered by the access phase
  // a starting phase at or past the slot's phase count is not sent, so the write gets PSLVERR
  assign phase_in_profile = PHASE_COUNT_W'(wdata[6:4]) < slot_phases_i[wdata[1:0]];
  assign select_write = setup && apb_req_i.pwrite && patch_space && (patch_offset == P_PROFILE) &&
      strobes_full && phase_in_profile;
  assign sel_write_valid_o = select_write;
  assign sel_write_patch_o = patch_t'(patch_index);
  assign sel_write_profile_o = profile_t'(wdata[1:0]);
  assign sel_write_phase_o = phase_t'(wdata[6:4]);
  assign sel_write_round_o = round_t'(wdata[31:16]);

  logic reset_done_q;
  logic write_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign write_taken = write && !write_error && reset_done_q;

  // read data
  logic [31:0] read_data;
  logic [31:0] store_status;

  always_comb begin
    store_status = '0;
    for (int slot = 0; slot < PROFILES; slot++) begin
      store_status[2*slot+:2] = slot_state_i[slot];
    end
    store_status[11:8]  = store_error_i;
    store_status[13:12] = store_error_slot_i;
  end

  always_comb begin
    read_data = '0;
    if (global_space) begin
      unique case (global_offset)
        REG_ID: read_data = ID_VALUE;
        REG_CONFIG:
        read_data = {
          16'd0, 4'(CFG.msg_width), 4'(CFG.engines), 4'(CFG.window_rounds), 4'(CFG.patches)
        };
        REG_CTRL: read_data = {31'd0, global_enable_q};
        REG_ITER: read_data = {16'd0, 2'b00, maximum_q, 2'b00, guaranteed_q};
        REG_TIME: read_data = {16'd0, stamp_q};
        REG_STORE_STATUS: read_data = store_status;
        REG_MALFORMED: read_data = malformed_q;
        REG_STALE: read_data = stale_q;
        REG_IRQ_STATUS: read_data = 32'(irq_status_q);
        REG_IRQ_ENABLE: read_data = 32'(irq_enable_q);
        default: read_data = '0;
      endcase
    end else if (patch_space) begin
      if (32'(patch_index) < CFG.patches) begin
        unique case (patch_offset)
          P_CTRL:
          read_data = {
            15'd0,
            flushing_q[patch_index],
            4'd0,
            commit_q[patch_index],
            window_q[patch_index],
            3'd0,
            enable_q[patch_index]
          };
          P_PROFILE:
          read_data = {
            profile_q[patch_index].round,
            9'd0,
            profile_q[patch_index].phase,
            2'b00,
            profile_q[patch_index].slot
          };
          P_ACTIVE:
          read_data = {
            boundary_round_i[patch_index],
            7'd0,
            pending_valid_i[patch_index],
            1'b0,
            active_phase_i[patch_index],
            2'b00,
            active_profile_i[patch_index]
          };
          P_PERIOD: read_data = {16'd0, period_q[patch_index]};
          P_STATUS:
          read_data = {
            expected_round_i[patch_index],
            9'd0,
            fault_cause_q[patch_index],
            1'b0,
            state_view[patch_index]
          };
          P_ROUNDS: read_data = counter_q[patch_index][COUNT_ROUNDS];
          P_JOBS: read_data = counter_q[patch_index][COUNT_JOBS];
          P_COMMITS: read_data = counter_q[patch_index][COUNT_COMMITS];
          P_DROPS: read_data = counter_q[patch_index][COUNT_DROPS];
          P_REPEATS: read_data = counter_q[patch_index][COUNT_REPEATS];
          P_FAILURES: read_data = counter_q[patch_index][COUNT_FAILURES];
          P_LATE: read_data = counter_q[patch_index][COUNT_LATE];
          P_MAX_LATENCY: read_data = counter_q[patch_index][COUNT_LATENCY];
          P_FAULTS: read_data = counter_q[patch_index][COUNT_FAULTS];
          P_WEIGHT: read_data = 32'(weight_q[patch_index]);
          P_OSD: read_data = {18'd0, osd_extras_q[patch_index], 7'd0, osd_enable_q[patch_index]};
          default: read_data = '0;
        endcase
      end
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = reset_done_q;
    apb_rsp_o.prdata  = (access && !apb_req_i.pwrite && !read_error) ? read_data : '0;
    apb_rsp_o.pslverr = access && (apb_req_i.pwrite ? write_error : read_error);
  end

  // global registers
  fbp_slot_state_e [PROFILES-1:0] slot_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_enable_q <= 1'b1;
      guaranteed_q    <= iter_t'(12);
      maximum_q       <= iter_t'(32);
      irq_enable_q    <= '0;
      malformed_q     <= '0;
      stale_q         <= '0;
      slot_state_q    <= {PROFILES{SLOT_EMPTY}};
    end else begin
      if (write_taken && global_space) begin
        unique case (global_offset)
          REG_CTRL:       global_enable_q <= wdata[0];
          REG_ITER: begin
            guaranteed_q <= wdata[5:0];
            maximum_q    <= wdata[13:8];
          end
          REG_IRQ_ENABLE: irq_enable_q <= wdata[IRQ_CAUSES-1:0];
          default:        ;
        endcase
      end
      if (count_malformed_i && (malformed_q != '1)) begin
        malformed_q <= malformed_q + 1'b1;
      end
      if (count_stale_i && (stale_q != '1)) begin
        stale_q <= stale_q + 1'b1;
      end
      slot_state_q <= slot_state_i;
    end
  end

  // fault latch, one record request per fault
  logic [CFG.patches-1:0] fault_new;
  fbp_fault_e [CFG.patches-1:0] fault_new_cause;

  always_comb begin
    fault_new = '0;
    fault_new_cause = '{default: FAULT_NONE};
    for (int source = FAULT_SOURCES - 1; source >= 0; source--) begin
      for (int patch = 0; patch < CFG.patches; patch++) begin
        if (fault_i[source].valid && (32'(fault_i[source].patch) == patch) &&
            !faulted_q[patch] && !flushing_q[patch]) begin
          fault_new[patch] = 1'b1;
          fault_new_cause[patch] = fault_i[source].cause;
        end
      end
    end
  end

  // one fault record per cycle, the lowest patch first, the rest wait in the latch
  logic [CFG.patches-1:0] record_pending_q;
  logic [PATCH_INDEX_W-1:0] record_patch;
  logic record_any;

  always_comb begin
    record_any   = 1'b0;
    record_patch = '0;
    for (int patch = CFG.patches - 1; patch >= 0; patch--) begin
      if (record_pending_q[patch]) begin
        record_any   = 1'b1;
        record_patch = PATCH_INDEX_W'(patch);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_record_o <= '0;
    end else begin
      fault_record_o.valid <= record_any;
      fault_record_o.patch <= patch_t'(record_patch);
      fault_record_o.cause <= (32'(record_patch) < CFG.patches) ? fault_cause_q[record_patch] :
          FAULT_NONE;
    end
  end

  // latency event, registered ahead of the maximum compare for timing
  logic latency_valid_q;
  patch_t latency_patch_q;
  logic [15:0] latency_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_valid_q <= 1'b0;
    end else begin
      latency_valid_q <= latency_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (latency_valid_i) begin
      latency_patch_q <= latency_patch_i;
      latency_q       <= latency_i;
    end
  end

  // per-patch registers, flush and counters
  logic [CFG.patches-1:0] flush_start;
  logic [CFG.patches-1:0] flush_ready;

  always_comb begin
    for (int patch = 0; patch < CFG.patches; patch++) begin
      flush_start[patch] = write_taken && patch_space && (32'(patch_index) == patch) &&
          (patch_offset == P_CTRL) && ((wdata[16] && !flushing_q[patch]) ||
                                       (!wdata[0] && enable_q[patch] && !flushing_q[patch]));
      flush_ready[patch] = flushing_q[patch] && (settle_q[patch] == '0) &&
          !packet_busy_i[patch] && !holding_i[patch];
    end
  end

  assign flush_o = flush_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q         <= '0;
      window_q         <= '{default: WINDOW_RESET};
      commit_q         <= '{default: COMMIT_RESET};
      period_q         <= '{default: 16'd600};
      weight_q         <= '0;
      osd_enable_q     <= '0;
      osd_extras_q     <= '0;
      profile_q        <= '0;
      faulted_q        <= '0;
      fault_cause_q    <= '{default: FAULT_NONE};
      flushing_q       <= '0;
      settle_q         <= '0;
      record_pending_q <= '0;
      counter_q        <= '0;
    end else begin
      for (int patch = 0; patch < CFG.patches; patch++) begin
        if (write_taken && patch_space && (32'(patch_index) == patch)) begin
          unique case (patch_offset)
            P_CTRL: begin
              enable_q[patch] <= wdata[0];
              window_q[patch] <= new_window;
              commit_q[patch] <= new_commit;
            end
            P_PROFILE: begin
              profile_q[patch].round <= sel_write_round_o;
              profile_q[patch].phase <= sel_write_phase_o;
              profile_q[patch].slot  <= sel_write_profile_o;
            end
            P_PERIOD: period_q[patch] <= wdata[15:0];
            P_WEIGHT: weight_q[patch] <= wdata[5:0];
            P_OSD: begin
              osd_enable_q[patch] <= wdata[0];
              osd_extras_q[patch] <= wdata[13:8];
            end
            default: ;
          endcase
        end

        if (flush_start[patch]) begin
          flushing_q[patch] <= 1'b1;
          settle_q[patch]   <= ($clog2(SETTLE_CYCLES + 1))'(SETTLE_CYCLES);
        end else if (flush_ready[patch]) begin
          flushing_q[patch] <= 1'b0;
        end else if (settle_q[patch] != '0) begin
          settle_q[patch] <= settle_q[patch] - 1'b1;
        end

        if (flush_ready[patch]) begin
          faulted_q[patch]        <= 1'b0;
          fault_cause_q[patch]    <= FAULT_NONE;
          record_pending_q[patch] <= 1'b0;
        end else if (fault_new[patch]) begin
          faulted_q[patch]        <= 1'b1;
          fault_cause_q[patch]    <= fault_new_cause[patch];
          record_pending_q[patch] <= 1'b1;
        end else if (record_any && (32'(record_patch) == patch)) begin
          record_pending_q[patch] <= 1'b0;
        end

        if (flush_ready[patch]) begin
          counter_q[patch] <= '0;
        end else begin
          if (count_round_i[patch] && (counter_q[patch][COUNT_ROUNDS] != '1)) begin
            counter_q[patch][COUNT_ROUNDS] <= counter_q[patch][COUNT_ROUNDS] + 1'b1;
          end
          if (count_job_i[patch] && (counter_q[patch][COUNT_JOBS] != '1)) begin
            counter_q[patch][COUNT_JOBS] <= counter_q[patch][COUNT_JOBS] + 1'b1;
          end
          if (count_commit_i[patch] && (counter_q[patch][COUNT_COMMITS] != '1)) begin
            counter_q[patch][COUNT_COMMITS] <= counter_q[patch][COUNT_COMMITS] + 1'b1;
          end
          if (count_drop_i[patch] && (counter_q[patch][COUNT_DROPS] != '1)) begin
            counter_q[patch][COUNT_DROPS] <= counter_q[patch][COUNT_DROPS] + 1'b1;
          end
          if (count_repeat_i[patch] && (counter_q[patch][COUNT_REPEATS] != '1)) begin
            counter_q[patch][COUNT_REPEATS] <= counter_q[patch][COUNT_REPEATS] + 1'b1;
          end
          if (count_failure_i[patch] && (counter_q[patch][COUNT_FAILURES] != '1)) begin
            counter_q[patch][COUNT_FAILURES] <= counter_q[patch][COUNT_FAILURES] + 1'b1;
          end
          if (count_late_i[patch] && (counter_q[patch][COUNT_LATE] != '1)) begin
            counter_q[patch][COUNT_LATE] <= counter_q[patch][COUNT_LATE] + 1'b1;
          end
          if (fault_new[patch] && (counter_q[patch][COUNT_FAULTS] != '1)) begin
            counter_q[patch][COUNT_FAULTS] <= counter_q[patch][COUNT_FAULTS] + 1'b1;
          end
          if (latency_valid_q && (32'(latency_patch_q) == patch) &&
              (32'(latency_q) > counter_q[patch][COUNT_LATENCY])) begin
            counter_q[patch][COUNT_LATENCY] <= 32'(latency_q);
          end
        end
      end
    end
  end

  // interrupts
  logic [IRQ_CAUSES-1:0] irq_raise;

  assign irq_raise[IRQ_FAULT] = |fault_new;
  assign irq_raise[IRQ_LATE]  = |count_late_i;
  // a failed activation returns its slot from checking to loading
  always_comb begin
    irq_raise[IRQ_STORE] = 1'b0;
    for (int slot = 0; slot < PROFILES; slot++) begin
      if ((slot_state_q[slot] == SLOT_CHECKING) && (slot_state_i[slot] == SLOT_LOADING)) begin
        irq_raise[IRQ_STORE] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_o        <= 1'b0;
    end else begin
      if (write_taken && global_space && (global_offset == REG_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~wdata[IRQ_CAUSES-1:0]) | irq_raise;
      end else begin
        irq_status_q <= irq_status_q | irq_raise;
      end
      irq_o <= |(irq_status_q & irq_enable_q);
    end
  end

  // outputs
  assign global_enable_o = global_enable_q;
  assign guaranteed_o    = guaranteed_q;
  assign maximum_o       = maximum_q;
  assign patch_enable_o  = enable_q & ~flushing_q;
  assign patch_window_o  = window_q;
  assign patch_commit_o  = commit_q;
  assign patch_period_o  = period_q;
  assign patch_weight_o  = weight_q;
  assign patch_osd_enable_o = osd_enable_q;
  assign patch_osd_extras_o = osd_extras_q;
  assign patch_halt_o    = faulted_q | flushing_q;

`ifndef SYNTHESIS
  select_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_write_valid_o |=> sel_write_done_i);

  // starting phase past the phase count
  phase_past_count_refused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup && apb_req_i.pwrite && patch_space && (patch_offset == P_PROFILE) &&
      !phase_in_profile ##1 access |-> apb_rsp_o.pslverr);

  for (genvar patch = 0; patch < CFG.patches; patch++) begin : g_selection_check
    refused_selection_kept_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write && patch_space && (32'(patch_index) == patch) && (patch_offset == P_PROFILE) &&
        apb_rsp_o.pslverr |=> $stable(
        profile_q[patch]
    ));
  end

  // a patch that reads DISABLED takes no packet
  for (genvar patch = 0; patch < CFG.patches; patch++) begin : g_state_check
    disabled_view_closed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_view[patch] == 3'd0 |-> !patch_enable_o[patch]);
  end

  for (genvar patch = 0; patch < CFG.patches; patch++) begin : g_window_check
    commit_below_window_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_q[patch] < window_q[patch]);
  end

  // the result holds its patch's flush until its record is taken, so the delayed maximum
  // always lands before the flush clears it
  for (genvar patch = 0; patch < CFG.patches; patch++) begin : g_latency_check
    latency_before_flush_end_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        latency_valid_q && (32'(latency_patch_q) == patch) |-> !flush_ready[patch]);
  end

  iter_maximum_in_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maximum_q <= ITER_LIMIT);

  fbp_reset_check u_no_ready_in_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .quiet_i(!apb_rsp_o.pready)
  );
`endif

endmodule
