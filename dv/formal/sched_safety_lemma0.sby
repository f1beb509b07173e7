[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_pkg.sv fbp_fair_sched_order.sv fbp_fair_sched_choice.sv fbp_fair_sched_timetable.sv fbp_fair_sched.sv fbp_fair_sched_check.sv fbp_fair_sched_proof.sv --top fbp_fair_sched_proof
prep -top fbp_fair_sched_proof
opt -full
techmap
opt -fast
setundef -anyseq
# the other assertions are checked in sched_safety
select -assert-count 4 t:$check c:g_lemma[0].* %i
chformal -assert -remove c:g_lemma[0].* %n

[files]
rtl/fbp_pkg.sv
rtl/fbp_fair_sched_order.sv
rtl/fbp_fair_sched_choice.sv
rtl/fbp_fair_sched_timetable.sv
rtl/fbp_fair_sched.sv
dv/formal/fbp_fair_sched_check.sv
dv/formal/fbp_fair_sched_proof.sv
