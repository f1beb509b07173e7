module fbp_window_mgr_probe #(
    parameter int unsigned DET_ADDR_W  = 7,
    parameter int unsigned HIST_ADDR_W = 6,
    parameter int unsigned DET_ROW_W   = 208
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       commit_fire,
    input  logic                                       commit_last,
    input  fbp_pkg::window_t                           header_rounds,
    input  logic                                       commit_header_q,
    input  fbp_pkg::patch_t                            commit_patch_q,
    input  fbp_pkg::window_t                           commit_rounds_q,
    input  fbp_pkg::window_t                           commit_written_q,
    input  logic                 [                3:0] row_units_q,
    input  logic                                       det_write,
    input  logic                 [     DET_ADDR_W-1:0] det_write_addr,
    input  logic                 [      DET_ROW_W-1:0] det_write_row,
    input  logic                                       det_read,
    input  logic                 [     DET_ADDR_W-1:0] det_read_addr,
    input  logic                                       hist_write,
    input  logic                 [    HIST_ADDR_W-1:0] hist_write_addr,
    input  logic [fbp_pkg::MECHS_PER_ROUND-1:0]        hist_write_row,
    input  logic                                       hist_read,
    input  logic                 [    HIST_ADDR_W-1:0] hist_read_addr,
    output fbp_pkg::patch_t                            patch_open,
    output logic [DET_ADDR_W+DET_ROW_W-1:0]            det_write_fields,
    output logic                 [     DET_ADDR_W-1:0] det_read_fields,
    output logic [HIST_ADDR_W+fbp_pkg::MECHS_PER_ROUND-1:0] hist_write_fields,
    output logic                 [    HIST_ADDR_W-1:0] hist_read_fields
);

  localparam int unsigned RowUnits = fbp_pkg::MECHS_PER_ROUND / 32;
  localparam int unsigned FlitUnits = fbp_pkg::FLIT_W / 32;

  // the commit patch is read only inside a result packet, the RAM ports only when they are taken
  assign patch_open        = commit_header_q ? '0 : commit_patch_q;
  assign det_write_fields  = det_write ? {det_write_addr, det_write_row} : '0;
  assign det_read_fields   = det_read ? det_read_addr : '0;
  assign hist_write_fields = hist_write ? {hist_write_addr, hist_write_row} : '0;
  assign hist_read_fields  = hist_read ? hist_read_addr : '0;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // decision flits taken since the header
  logic [4:0] flits_q;
  logic [6:0] packet_flits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flits_q <= '0;
    end else if (commit_fire) begin
      flits_q <= (commit_header_q || commit_last) ? '0 : flits_q + 1'b1;
    end
  end

  assign packet_flits = 7'((RowUnits * 32'(commit_rounds_q) + FlitUnits - 1) / FlitUnits);

  // result packets as the commit unit sends them: a header with 1 to 8 committed rounds, which is
  // never the last flit, and then ceil(288 n / 128) decision flits
  always_comb begin
    if (rst_ni && commit_fire && commit_header_q) begin
      assume (!commit_last && header_rounds != '0 && 32'(header_rounds) <= fbp_pkg::MAX_WINDOW);
    end
    if (rst_ni && commit_fire && !commit_header_q) begin
      assume (commit_last == (7'(flits_q) + 7'd1 == packet_flits));
    end
  end

  // the row count follows the flit count, which makes the comparison inductive
  always_comb begin
    if (rst_ni && commit_header_q) begin
      assert (flits_q == '0);
    end
    if (rst_ni && !commit_header_q) begin
      assert (commit_rounds_q != '0 && 32'(commit_rounds_q) <= fbp_pkg::MAX_WINDOW);
      assert (7'(flits_q) < packet_flits);
      assert (int'(row_units_q) < RowUnits);
      assert (FlitUnits * int'(flits_q) == RowUnits * int'(commit_written_q) + int'(row_units_q));
    end
  end

endmodule

bind fbp_window_mgr fbp_window_mgr_probe #(
    .DET_ADDR_W (DetAddrW),
    .HIST_ADDR_W(HistAddrW),
    .DET_ROW_W  ($bits(det_row_t))
) u_probe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .commit_fire      (commit_fire),
    .commit_last      (commit_flit_i.last),
    .header_rounds    (commit_header.commit_rounds),
    .commit_header_q  (commit_header_q),
    .commit_patch_q   (commit_patch_q),
    .commit_rounds_q  (commit_rounds_q),
    .commit_written_q (commit_written_q),
    .row_units_q      (row_units_q),
    .det_write        (det_write),
    .det_write_addr   (det_write_addr),
    .det_write_row    (det_write_row),
    .det_read         (det_read),
    .det_read_addr    (det_read_addr),
    .hist_write       (hist_write),
    .hist_write_addr  (hist_write_addr),
    .hist_write_row   (row_merged[fbp_pkg::MECHS_PER_ROUND-1:0]),
    .hist_read        (hist_read),
    .hist_read_addr   (hist_read_addr),
    .patch_open       (),
    .det_write_fields (),
    .det_read_fields  (),
    .hist_write_fields(),
    .hist_read_fields ()
);
