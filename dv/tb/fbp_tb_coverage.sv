`timescale 1ns / 1ps

module fbp_tb_coverage
  import fbp_pkg::*;
  import fbp_tb_pkg::*;
#(
    parameter fbp_cfg_t CFG = FBP_DEFAULT_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n,

    input logic                   s_axis_syn_tvalid,
    input logic                   s_axis_syn_tready,
    input logic                   s_axis_syn_tlast,
    input logic                   m_axis_frm_tvalid,
    input logic                   m_axis_frm_tready,
    input logic [AXIS_DATA_W-1:0] m_axis_frm_tdata,
    input logic                   s_axi_prof_awvalid,
    input logic                   s_axi_prof_awready,
    input logic                   s_axi_prof_wvalid,
    input logic                   s_axi_prof_wready,
    input logic                   s_axi_prof_bvalid,
    input logic                   s_axi_prof_bready,
    input logic                   s_apb_psel,
    input logic                   s_apb_penable,
    input logic                   s_apb_pwrite,
    input logic [ APB_ADDR_W-1:0] s_apb_paddr,
    input logic [ APB_DATA_W-1:0] s_apb_pwdata,
    input logic [ APB_DATA_W-1:0] s_apb_prdata,
    input logic                   s_apb_pready,
    input logic                   s_apb_pslverr,

    input logic             [CFG.patches-1:0][2:0] patch_state,
    input window_t          [CFG.patches-1:0]      patch_commit,
    input iter_t                                   guaranteed,
    input logic                                    det_valid,
    input logic                                    det_ready,
    input fbp_det_round_t                          det_round,
    input logic             [MAX_ENGINES-1:0]      job_valid,
    input logic             [MAX_ENGINES-1:0]      job_ready,
    input fbp_job_flit_t    [MAX_ENGINES-1:0]      job_flit,
    input logic                                    result_valid,
    input logic                                    result_ready,
    input fbp_result_flit_t                        result_flit
);

  localparam int unsigned P = CFG.patches;

  // frame records
  fbp_frame_record_t record;
  logic            record_taken;

  assign record       = fbp_frame_record_t'(m_axis_frm_tdata);
  assign record_taken = rst_n && m_axis_frm_tvalid && m_axis_frm_tready;

  covergroup record_group;
    kind: coverpoint {record.fault, record.final_job} {
      bins decision = {2'b00}; bins final_record = {2'b01}; bins fault = {2'b10};
    }
    late: coverpoint record.late iff (!record.fault) {bins on_time = {0}; bins late = {1};}
    failed: coverpoint record.failed iff (!record.fault) {bins converged = {0}; bins failed = {1};}
    fault_cause: coverpoint record.fault_cause iff (record.fault) {
      bins missing = {FAULT_MISSING};
      bins share = {FAULT_SHARE};
      bins det_full = {FAULT_DET_FULL};
    }
  endgroup

  record_group record_cover = new;

  always @(posedge clk_i) if (record_taken) record_cover.sample();

  // profile swaps, at the boundary round as it leaves the detector former
  round_t [P-1:0] start_round;
  int unsigned    swap_phase;
  bit             swap_mid_window;

  covergroup swap_group;
    phase: coverpoint swap_phase {bins phase[] = {[0 : PHASES - 1]};}
    position: coverpoint swap_mid_window {bins window_start = {0}; bins mid_window = {1};}
  endgroup

  swap_group swap_cover = new;

  always @(posedge clk_i) begin
    if (rst_n && det_valid && det_ready) begin
      automatic int unsigned patch = int'(det_round.patch);
      if (det_round.start) begin
        start_round[patch] <= det_round.round;
      end else if (det_round.since_swap == '0 && det_round.since_start != '0 && patch < P) begin
        automatic int unsigned depth = int'(patch_commit[patch]);
        automatic int unsigned offset = int'(round_t'(det_round.round - start_round[patch]));
        swap_phase = int'(det_round.phase);
        swap_mid_window = depth > 1 && (offset % depth) != 0;
        swap_cover.sample();
      end
    end
  end

  // jobs, at their header flit on each engine's stream
  fbp_job_header_t                   job_header;
  logic            [MAX_ENGINES-1:0] job_first;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) job_first <= '1;
    else begin
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        if (job_valid[engine] && job_ready[engine]) job_first[engine] <= job_flit[engine].last;
      end
    end
  end

  covergroup job_group;
    window: coverpoint job_header.window_rounds {bins rounds[] = {[2 : MAX_WINDOW]};}
    commit_depth: coverpoint job_header.commit_rounds iff (!job_header.final_job) {
      bins rounds[] = {[1 : MAX_WINDOW - 1]};
    }
    final_rounds: coverpoint job_header.commit_rounds iff (job_header.final_job) {
      bins rounds[] = {[1 : MAX_WINDOW]};
    }
  endgroup

  job_group job_cover = new;

  always @(posedge clk_i) begin
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      if (rst_n && job_valid[engine] && job_ready[engine] && job_first[engine]) begin
        job_header = fbp_job_header_t'(job_flit[engine].data);
        job_cover.sample();
      end
    end
  end

  // extra iterations and revocation, at the result header
  fbp_result_header_t result_header;
  logic               result_first;
  logic               result_taken;
  int unsigned        extras_used;

  assign result_header = fbp_result_header_t'(result_flit.data);
  assign result_taken  = rst_n && result_valid && result_ready && result_first;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) result_first <= 1'b1;
    else if (result_valid && result_ready) result_first <= result_flit.last;
  end

  // none: within the guaranteed iterations, some: converged in its extras, all: ran out of them
  always_comb begin
    if (result_header.iterations <= guaranteed) extras_used = 0;
    else if (result_header.converged) extras_used = 1;
    else extras_used = 2;
  end

  covergroup result_group;
    extras: coverpoint extras_used iff (!result_header.revoked) {
      bins none = {0}; bins some = {1}; bins all = {2};
    }
    revoked: coverpoint result_header.revoked {bins kept = {0}; bins revoked = {1};}
  endgroup

  result_group result_cover = new;

  always @(posedge clk_i) if (result_taken) result_cover.sample();

  // backpressure, a cycle in which a port offers and is not taken
  logic syn_stall;
  logic frm_stall;
  logic aw_stall;
  logic w_stall;
  logic b_stall;
  logic apb_stall;

  assign syn_stall = s_axis_syn_tvalid && !s_axis_syn_tready;
  assign frm_stall = m_axis_frm_tvalid && !m_axis_frm_tready;
  assign aw_stall  = s_axi_prof_awvalid && !s_axi_prof_awready;
  assign w_stall   = s_axi_prof_wvalid && !s_axi_prof_wready;
  assign b_stall   = s_axi_prof_bvalid && !s_axi_prof_bready;
  assign apb_stall = s_apb_psel && s_apb_penable && !s_apb_pready;

  covergroup backpressure_group;
    syndrome: coverpoint syn_stall {bins stalled = {1};}
    frame: coverpoint frm_stall {bins stalled = {1};}
    write_address: coverpoint aw_stall {bins stalled = {1};}
    write_data: coverpoint w_stall {bins stalled = {1};}
    write_response: coverpoint b_stall {bins stalled = {1};}
    registers: coverpoint apb_stall {bins stalled = {1};}
  endgroup

  backpressure_group backpressure_cover = new;

  always @(posedge clk_i) if (rst_n && !$isunknown(rst_ni)) backpressure_cover.sample();

  // flush requests, against the state of the patch they name
  int unsigned flush_state;
  logic        apb_write;
  logic        apb_read;
  int unsigned apb_patch;
  logic [P-1:0] flush_open;

  assign apb_write = s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready && !s_apb_pslverr;
  assign apb_read  = s_apb_psel && s_apb_penable && !s_apb_pwrite && s_apb_pready && !s_apb_pslverr;
  assign apb_patch = (int'(s_apb_paddr) - int'(REG_PATCH_BASE)) / int'(REG_PATCH_STRIDE);

  // patch_state holds the ingress codes, which have no FLUSHING, so a flush is followed at the
  // register port from its write until a read of P_CTRL or P_STATUS shows it over. A flush that
  // ends unseen between two flush writes still counts as running, so a test aimed at this bin
  // must read the flush bit set after its second write.
  always @(posedge clk_i) begin
    if (!rst_n) begin
      flush_open <= '0;
    end else if (s_apb_paddr >= REG_PATCH_BASE && apb_patch < P) begin
      if (apb_write && s_apb_paddr == patch_reg(apb_patch, P_CTRL) && s_apb_pwdata[16])
        flush_open[apb_patch] <= 1'b1;
      if (apb_read && s_apb_paddr == patch_reg(apb_patch, P_CTRL) && !s_apb_prdata[16])
        flush_open[apb_patch] <= 1'b0;
      if (apb_read && s_apb_paddr == patch_reg(apb_patch, P_STATUS) && s_apb_prdata[2:0] != 3'd5)
        flush_open[apb_patch] <= 1'b0;
    end
  end

  covergroup flush_group;
    state: coverpoint flush_state {
      bins disabled = {0};
      bins armed = {1};
      bins running = {2};
      bins ending = {3};
      bins faulted = {4};
      bins flushing = {5};
    }
  endgroup

  flush_group flush_cover = new;

  always @(posedge clk_i) begin
    if (rst_n && apb_write && s_apb_paddr >= REG_PATCH_BASE && apb_patch < P &&
        s_apb_paddr == patch_reg(apb_patch, P_CTRL) && s_apb_pwdata[16]) begin
      flush_state = flush_open[apb_patch] ? 5 : int'(patch_state[apb_patch]);
      flush_cover.sample();
    end
  end

  // resets: alone, in mid-traffic, and an access in the first cycle a port is ready
  logic syn_in_packet;
  logic axi_in_burst;
  int unsigned bursts_open;
  logic syn_first_ready;
  logic aw_first_ready;
  logic apb_first_ready;
  bit reset_idle;
  bit reset_syn;
  bit reset_frm;
  bit reset_axi;
  bit reset_apb;
  bit first_syn;
  bit first_aw;
  bit first_apb;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      syn_in_packet <= 1'b0;
      bursts_open   <= 0;
    end else begin
      if (s_axis_syn_tvalid && s_axis_syn_tready) syn_in_packet <= !s_axis_syn_tlast;
      bursts_open <= bursts_open + ((s_axi_prof_awvalid && s_axi_prof_awready) ? 1 : 0) -
          ((s_axi_prof_bvalid && s_axi_prof_bready) ? 1 : 0);
    end
  end

  assign axi_in_burst = bursts_open != 0 || s_axi_prof_awvalid || s_axi_prof_wvalid;

  covergroup reset_group;
    alone: coverpoint reset_idle {bins idle = {1};}
    syndrome_packet: coverpoint reset_syn {bins in_flight = {1};}
    frame_record: coverpoint reset_frm {bins in_flight = {1};}
    profile_burst: coverpoint reset_axi {bins in_flight = {1};}
    register_access: coverpoint reset_apb {bins in_flight = {1};}
    first_syndrome: coverpoint first_syn {bins taken = {1};}
    first_write_address: coverpoint first_aw {bins taken = {1};}
    first_register_access: coverpoint first_apb {bins taken = {1};}
  endgroup

  reset_group reset_cover = new;

  // the synchroniser asserts its output in the same time step, so the last edge's view is used
  logic out_of_reset;

  always @(posedge clk_i) out_of_reset <= rst_n === 1'b1;

  // an assertion of reset, seen at the port, samples what was in flight
  always @(negedge rst_ni) begin
    if (out_of_reset) begin
      reset_syn  = syn_in_packet || s_axis_syn_tvalid;
      reset_frm  = m_axis_frm_tvalid;
      reset_axi  = axi_in_burst;
      reset_apb  = s_apb_psel;
      reset_idle = !(reset_syn || reset_frm || reset_axi || reset_apb);
      {first_syn, first_aw, first_apb} = '0;
      reset_cover.sample();
    end
  end

  always @(posedge clk_i) begin
    if (!rst_n) begin
      {syn_first_ready, aw_first_ready, apb_first_ready} <= 3'b111;
    end else begin
      first_syn = syn_first_ready && s_axis_syn_tready && s_axis_syn_tvalid;
      first_aw  = aw_first_ready && s_axi_prof_awready && s_axi_prof_awvalid;
      first_apb = apb_first_ready && s_apb_pready && s_apb_psel && s_apb_penable;
      if (first_syn || first_aw || first_apb) begin
        {reset_idle, reset_syn, reset_frm, reset_axi, reset_apb} = '0;
        reset_cover.sample();
      end
      if (s_axis_syn_tready) syn_first_ready <= 1'b0;
      if (s_axi_prof_awready) aw_first_ready <= 1'b0;
      if (s_apb_pready) apb_first_ready <= 1'b0;
    end
  end

endmodule
