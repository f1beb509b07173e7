[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_pkg.sv fbp_fair_sched_order.sv fbp_fair_sched_choice.sv fbp_fair_sched_timetable.sv fbp_fair_sched.sv fbp_fair_sched_check.sv fbp_fair_sched_proof.sv --top fbp_fair_sched_proof
prep -top fbp_fair_sched_proof
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/fbp_pkg.sv
rtl/fbp_fair_sched_order.sv
rtl/fbp_fair_sched_choice.sv
rtl/fbp_fair_sched_timetable.sv
rtl/fbp_fair_sched.sv
dv/formal/fbp_fair_sched_check.sv
dv/formal/fbp_fair_sched_proof.sv
