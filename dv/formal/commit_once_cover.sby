[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
! python3 proof_pkg.py fbp_pkg.sv fbp_pkg_proof.sv DETS_PER_ROUND=32 MECHS_PER_ROUND=128 HISTORY_ROUNDS=2 DET_SLOTS=4 MAX_WINDOW=4 ROUND_W=4 EPOCH_W=5 STAMP_W=4
read_slang -D FORMAL -D SYNTHESIS -G COVERS=7 fbp_pkg_proof.sv fbp_ram_1r1w_abstract.sv fbp_window_sender.sv fbp_window_mgr.sv fbp_commit.sv fbp_commit_once_check.sv fbp_proof_control.sv fbp_proof_stall.sv fbp_proof_rounds.sv fbp_proof_result_source.sv fbp_once_harness.sv fbp_commit_once_proof.sv --top fbp_commit_once_proof
prep -top fbp_commit_once_proof
flatten
cutpoint w:u_harness.u_window.u_sender.history_buf_q w:u_harness.u_window.u_sender.syndrome_buf_q w:u_harness.u_window.u_sender.enable_buf_q w:u_harness.u_window.tag_q w:u_harness.u_window.deadline_q w:u_commit.stage_data_q w:u_commit.observables_q
opt_clean
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/fbp_pkg.sv
dv/formal/proof_pkg.py
dv/formal/fbp_ram_1r1w_abstract.sv
rtl/fbp_window_sender.sv
rtl/fbp_window_mgr.sv
rtl/fbp_commit.sv
dv/formal/fbp_commit_once_check.sv
dv/formal/fbp_proof_control.sv
dv/formal/fbp_proof_stall.sv
dv/formal/fbp_proof_result_source.sv
dv/formal/fbp_proof_rounds.sv
dv/formal/fbp_commit_once_reach.svh
dv/formal/fbp_once_job_lemmas.svh
dv/formal/fbp_once_harness.sv
dv/formal/fbp_commit_once_proof.sv
