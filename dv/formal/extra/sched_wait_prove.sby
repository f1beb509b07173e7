[options]
mode prove

[engines]
abc pdr

[script]
! python3 proof_pkg.py fbp_pkg.sv fbp_pkg_proof.sv CHARGE_LOAD=3 CHARGE_UNLOAD=3 PIPE_DEPTH=4 WIND_DOWN=4 MAX_EXTRA=2 BEATS_PER_SLICE=4
read_slang -D FORMAL -D SYNTHESIS -G CHECK_SAFETY=0 -G CHECK_WAIT=1 -G GUARANTEED_LIMIT=1 -G MAXIMUM_LIMIT=2 -G WINDOW_LIMIT=1 -G DEADLINE_SPAN=40 -G REQUEST_GAP=12 -G WAIT_BOUND=24 -G JOB_FLITS=1 fbp_pkg_proof.sv fbp_fair_sched_order.sv fbp_fair_sched_choice.sv fbp_fair_sched_timetable.sv fbp_fair_sched.sv fbp_fair_sched_check.sv fbp_fair_sched_proof.sv --top fbp_fair_sched_proof
prep -top fbp_fair_sched_proof
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/fbp_pkg.sv
dv/formal/proof_pkg.py
rtl/fbp_fair_sched_order.sv
rtl/fbp_fair_sched_choice.sv
rtl/fbp_fair_sched_timetable.sv
rtl/fbp_fair_sched.sv
dv/formal/fbp_fair_sched_check.sv
dv/formal/fbp_fair_sched_proof.sv
