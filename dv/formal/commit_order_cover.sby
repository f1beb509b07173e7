[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
! python3 proof_pkg.py fbp_pkg.sv fbp_pkg_proof.sv DETS_PER_ROUND=32 MECHS_PER_ROUND=128 HISTORY_ROUNDS=2 DET_SLOTS=4 MAX_WINDOW=4 ROUND_W=4 STAMP_W=4
read_slang -D FORMAL -D SYNTHESIS -G RESPONSE_BOUND=8 fbp_pkg_proof.sv fbp_ram_1r1w_abstract.sv fbp_commit.sv fbp_commit_check.sv fbp_proof_control.sv fbp_proof_stall.sv fbp_proof_result_source.sv fbp_commit_proof.sv --top fbp_commit_proof
prep -top fbp_commit_proof
flatten
cutpoint w:u_commit.stage_data_q w:u_commit.observables_q
opt_clean
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/fbp_pkg.sv
dv/formal/proof_pkg.py
dv/formal/fbp_ram_1r1w_abstract.sv
rtl/fbp_commit.sv
dv/formal/fbp_commit_check.sv
dv/formal/fbp_proof_control.sv
dv/formal/fbp_proof_stall.sv
dv/formal/fbp_proof_result_source.sv
dv/formal/fbp_commit_proof.sv
