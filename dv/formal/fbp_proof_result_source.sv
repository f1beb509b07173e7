module fbp_proof_result_source
  import fbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     start_i,
    input fbp_result_header_t       header_i,
    input engine_t                  source_i,
    input logic                     flit_go_i,
    input logic               [7:0] noise_i,

    output logic             busy_o,
    output logic             valid_o,
    input  logic             ready_i,
    output fbp_result_flit_t flit_o,
    output logic             done_o
);

  localparam int unsigned FLIT_COUNT_W = $clog2(MAX_RESULT_FLITS + 1);

  // one whole packet at a time, with gaps between flits, held while stalled
  logic sending_q;
  logic held_q;
  engine_t source_q;
  fbp_result_header_t header_q;
  logic [FLIT_COUNT_W-1:0] flit_q;
  logic [FLIT_COUNT_W-1:0] length_q;
  logic last;

  assign busy_o  = sending_q;
  assign valid_o = sending_q && (flit_go_i || held_q);
  assign last    = (flit_q + 1'b1) == length_q;
  assign done_o  = valid_o && ready_i && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      held_q    <= 1'b0;
      source_q  <= '0;
      header_q  <= '0;
      flit_q    <= '0;
      length_q  <= '0;
    end else begin
      held_q <= valid_o && !ready_i;
      if (start_i && !sending_q) begin
        sending_q <= 1'b1;
        source_q  <= source_i;
        header_q  <= header_i;
        flit_q    <= '0;
        length_q  <= FLIT_COUNT_W'(result_flits(32'(header_i.commit_rounds)));
      end else if (valid_o && ready_i) begin
        flit_q <= flit_q + 1'b1;
        if (last) begin
          sending_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    flit_o        = '0;
    flit_o.source = source_q;
    flit_o.last   = last;
    flit_o.data   = (flit_q == '0) ? FLIT_W'(header_q) : {FLIT_W / 8{noise_i}};
  end

endmodule
