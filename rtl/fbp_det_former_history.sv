module fbp_det_former_history
  import fbp_det_former_pkg::*;
#(
    parameter fbp_pkg::fbp_cfg_t CFG = fbp_pkg::FBP_DEFAULT_CFG,
    localparam int unsigned PATCHES = CFG.patches
) (
    input  logic                                          clk_i,
    // rst_ni also gates the assertions, which verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                          handoff_i,
    input  logic                                          flushed_i,
    input  round_meta_t                                   meta_i,
    input  logic          [               DEF_ADDR_W-1:0] base_i,
    input  logic          [fbp_pkg::CHECKS_PER_ROUND-1:0] bits_i,
    input  logic          [                  PATCHES-1:0] flush_i,
    input  logic                                          start_i,
    output logic                                          load_free_o,
    output logic                                          loaded_next_o,
    output logic                                          killed_o,
    output round_meta_t                                   meta_o,
    output logic          [               DEF_ADDR_W-1:0] base_o,
    output check_window_t                                 window_o,
    output logic          [        fbp_pkg::PROFILES-1:0] profile_busy_o
);

  localparam int unsigned PATCH_IDX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;
  localparam int unsigned PATCH_INDEXES = 2 ** PATCH_IDX_W;
  localparam int unsigned HIST_SLOTS = 8;
  localparam int unsigned HIST_SLOT_W = $clog2(HIST_SLOTS);
  localparam int unsigned HIST_DEPTH = PATCHES * HIST_SLOTS;
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int unsigned STEP_W = $clog2(WINDOW_ROWS + 1);

  // patch numbers are below CFG.patches, so the high bits never count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PATCH_IDX_W-1:0] patch_index(fbp_pkg::patch_t patch);
    return PATCH_IDX_W'(patch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // flush flags cover every index value, so that no read passes their end
  logic [PATCH_INDEXES-1:0] patch_flush;

  assign patch_flush = PATCH_INDEXES'(flush_i);

  function automatic logic [HIST_ADDR_W-1:0] history_row(fbp_pkg::patch_t patch,
                                                         logic [HIST_SLOT_W-1:0] slot);
    return HIST_ADDR_W'(int'(patch_index(patch)) * HIST_SLOTS + int'(slot));
  endfunction

  logic                                          hist_write;
  logic          [              HIST_ADDR_W-1:0] hist_write_addr;
  logic                                          hist_read;
  logic          [              HIST_ADDR_W-1:0] hist_read_addr;
  logic          [fbp_pkg::CHECKS_PER_ROUND-1:0] hist_read_data;
  logic                                          next_busy_q;
  logic                                          next_loaded_q;
  logic                                          next_killed_q;
  round_meta_t                                   next_meta_q;
  logic          [               DEF_ADDR_W-1:0] next_base_q;
  check_window_t                                 next_window_q;
  logic          [                   STEP_W-1:0] load_step_q;
  logic                                          load_issue;
  logic                                          landing_q;
  logic                                          landing_last_q;
  logic          [                   STEP_W-1:0] landing_row_q;

  assign load_free_o = !next_busy_q || start_i;

  assign hist_write = handoff_i && !flushed_i;
  assign hist_write_addr = history_row(meta_i.patch, meta_i.round[HIST_SLOT_W-1:0]);

  // rows 1 to 6 of the window, rounds before the start are never read
  assign load_issue = next_busy_q && 32'(load_step_q) < WINDOW_ROWS;
  assign hist_read = load_issue && 32'(load_step_q) <= 32'(next_meta_q.since_start);
  assign hist_read_addr = history_row(
      next_meta_q.patch, next_meta_q.round[HIST_SLOT_W-1:0] - HIST_SLOT_W'(load_step_q)
  );

  fbp_ram_1r1w #(
      .WIDTH(fbp_pkg::CHECKS_PER_ROUND),
      .DEPTH(HIST_DEPTH)
  ) u_history (
      .clk_i       (clk_i),
      .write_i     (hist_write),
      .write_addr_i(hist_write_addr),
      .write_data_i(bits_i),
      .read_i      (hist_read),
      .read_addr_i (hist_read_addr),
      .read_data_o (hist_read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_busy_q    <= 1'b0;
      next_loaded_q  <= 1'b0;
      next_killed_q  <= 1'b0;
      load_step_q    <= '0;
      landing_q      <= 1'b0;
      landing_last_q <= 1'b0;
    end else begin
      landing_q      <= hist_read;
      landing_last_q <= load_issue && 32'(load_step_q) == WINDOW_ROWS - 1;
      next_loaded_q  <= loaded_next_o;
      if (handoff_i) begin
        next_busy_q   <= 1'b1;
        next_killed_q <= flushed_i;
        load_step_q   <= STEP_W'(1);
      end else begin
        if (start_i) begin
          next_busy_q <= 1'b0;
        end
        if (load_issue) begin
          load_step_q <= load_step_q + STEP_W'(1);
        end
        if (patch_flush[patch_index(next_meta_q.patch)]) begin
          next_killed_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    landing_row_q <= load_step_q;
    if (handoff_i) begin
      next_meta_q      <= meta_i;
      next_base_q      <= base_i;
      next_window_q    <= '0;
      next_window_q[0] <= bits_i;
    end else if (landing_q) begin
      next_window_q[landing_row_q] <= hist_read_data;
    end
  end

  // the window is complete once its last row has landed
  assign loaded_next_o = !handoff_i && !start_i && (landing_last_q || next_loaded_q);

  assign killed_o = next_killed_q;
  assign meta_o = next_meta_q;
  assign base_o = next_base_q;
  assign window_o = next_window_q;

  always_comb begin
    profile_busy_o = '0;
    if (next_busy_q && next_meta_q.selected) begin
      profile_busy_o[next_meta_q.profile] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // history rows belong to the round's patch, and reads stay inside its experiment
  history_write_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_write |-> 32'(hist_write_addr) / HIST_SLOTS == 32'(meta_i.patch));

  history_own_patch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_read |-> 32'(hist_read_addr) / HIST_SLOTS == 32'(next_meta_q.patch));

  history_after_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_read |-> load_step_q != '0 && 32'(load_step_q) <= 32'(next_meta_q.since_start));

  history_write_own_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_write |-> !hist_read || hist_read_addr != hist_write_addr);

  window_loaded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_loaded_q |-> !load_issue && !landing_q);

  start_when_loaded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> next_busy_q && next_loaded_q);
`endif

endmodule
