module fbp_proof_control
  import fbp_pkg::*;
#(
    parameter int unsigned PATCHES = 2,
    parameter fbp_fault_e  CAUSE   = FAULT_MISSING
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [PATCHES-1:0] fault_i,
    input logic [PATCHES-1:0] flush_request_i,
    input logic [PATCHES-1:0] halt_request_i,
    input logic [PATCHES-1:0] flush_go_i,
    input logic [PATCHES-1:0] flush_block_i,

    output logic             [PATCHES-1:0] halt_o,
    output logic             [PATCHES-1:0] flush_o,
    output epoch_t           [PATCHES-1:0] epoch_o,
    output fbp_fault_event_t               fault_o
);

  localparam int unsigned PATCH_INDEX_W = (PATCHES > 1) ? $clog2(PATCHES) : 1;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  one_fault_m :
  assume property (@(posedge clk_i) (fault_i & (fault_i - 1'b1)) == '0);

  // a fault or a flush request halts the patch until its flush pulse
  logic [PATCHES-1:0] halt_q;
  epoch_t [PATCHES-1:0] epoch_q;
  logic [PATCH_INDEX_W-1:0] fault_patch;

  assign flush_o = halt_q & flush_go_i & ~flush_block_i;
  assign halt_o  = halt_q;
  assign epoch_o = epoch_q;

  always_comb begin
    fault_patch = '0;
    for (int p = PATCHES - 1; p >= 0; p--) begin
      if (fault_i[p]) begin
        fault_patch = PATCH_INDEX_W'(p);
      end
    end
    fault_o       = '0;
    fault_o.valid = |fault_i;
    fault_o.patch = patch_t'(fault_patch);
    fault_o.cause = CAUSE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q  <= '0;
      epoch_q <= '0;
    end else begin
      for (int p = 0; p < PATCHES; p++) begin
        if (flush_o[p]) begin
          halt_q[p]  <= 1'b0;
          epoch_q[p] <= epoch_q[p] + 1'b1;
        end else if (flush_request_i[p] || fault_i[p] || halt_request_i[p]) begin
          halt_q[p] <= 1'b1;
        end
      end
    end
  end

endmodule
