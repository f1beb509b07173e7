module fbp_proof_rounds
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   det_valid_i,
    input patch_t det_patch_i,
    input logic   det_last_i,
    input round_t det_start_round_i,
    input stamp_t det_stamp_i,
    input logic   det_ready_i,

    input logic [PATCHES-1:0]           halt_i,
    input logic [PATCHES-1:0]           flush_i,
    input logic [PATCHES-1:0][SLOT_W+1:0] held_i,

    output fbp_det_round_t det_round_o
);

  localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;

  typedef logic [PATCH_INDEX_W-1:0] patch_index_t;

  // rounds of an experiment count up from a free start, and a start follows an end or a flush
  round_t [PATCHES-1:0] next_round_q;
  logic [PATCHES-1:0] armed_q;
  patch_index_t det_patch;

  assign det_patch = det_patch_i[PATCH_INDEX_W-1:0];

  always_comb begin
    det_round_o            = '0;
    det_round_o.patch      = det_patch_i;
    det_round_o.start      = armed_q[det_patch];
    det_round_o.last_round = det_last_i;
    det_round_o.stamp      = det_stamp_i;
    det_round_o.round      = armed_q[det_patch] ? det_start_round_i : next_round_q[det_patch];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_round_q <= '0;
      armed_q      <= '1;
    end else begin
      for (int p = 0; p < PATCHES; p++) begin
        if (flush_i[p]) begin
          armed_q[p] <= 1'b1;
        end else if (det_valid_i && det_ready_i && (det_patch == patch_index_t'(p))) begin
          next_round_q[p] <= det_round_o.round + 1'b1;
          armed_q[p]      <= det_last_i;
        end
      end
    end
  end

  // the ingress passes rounds only of running patches, and never more than the window memory holds
  source_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !det_valid_i || (32'(det_patch_i) < PATCHES && !halt_i[det_patch] &&
      32'(held_i[det_patch]) < DET_SLOTS));

endmodule
