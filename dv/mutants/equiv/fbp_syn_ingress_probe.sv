module fbp_syn_ingress_probe #(
    parameter int unsigned INDEX_W = 3
) (
    input  logic                         open_q,
    input  logic                         end_q,
    input  logic                         flushed_q,
    input  logic                         commit,
    input  logic         [INDEX_W-1:0]   packet_index,
    input  logic                         slot_q,
    input  fbp_pkg::round_t              round_q,
    input  logic                         start_q,
    input  logic                         write,
    input  logic                         packet_slot,
    input  logic         [          2:0] beat_index,
    input  fbp_pkg::fbp_syn_req_t        syn_req_i,
    output logic                         end_open,
    output logic                         flushed_open,
    output logic         [INDEX_W+19:0]  commit_fields,
    output logic         [INDEX_W+67:0]  write_fields
);

  // registers that only an open packet reads, and what the share buffer takes when it takes it
  assign end_open      = open_q && end_q;
  assign flushed_open  = open_q && flushed_q;
  assign commit_fields = commit ? {packet_index, slot_q, round_q, start_q, end_q} : '0;
  assign write_fields  = write ? {packet_index, packet_slot, beat_index, syn_req_i.tdata} : '0;

endmodule

bind fbp_syn_ingress fbp_syn_ingress_probe #(
    .INDEX_W(INDEX_W)
) u_probe (
    .open_q       (open_q),
    .end_q        (end_q),
    .flushed_q    (flushed_q),
    .commit       (commit),
    .packet_index (packet_index),
    .slot_q       (slot_q),
    .round_q      (round_q),
    .start_q      (start_q),
    .write        (write),
    .packet_slot  (packet_slot),
    .beat_index   (beat_index),
    .syn_req_i    (syn_req_i),
    .end_open     (),
    .flushed_open (),
    .commit_fields(),
    .write_fields ()
);
