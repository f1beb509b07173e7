[options]
mode bmc
depth 30

[engines]
# rewriting the AIG with dc2 first cut the check from about 120 s to 70 s of CPU
abc dc2; bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS fbp_pkg.sv fbp_fair_sched_order.sv fbp_fair_sched_choice.sv fbp_fair_sched_timetable.sv fbp_fair_sched.sv fbp_fair_sched_check.sv fbp_fair_sched_proof.sv --top fbp_fair_sched_proof
prep -top fbp_fair_sched_proof
opt -full
techmap
opt -fast
setundef -anyseq
# the lemmas of each engine are checked in sched_safety_lemma0 and sched_safety_lemma1, beside this task
select -assert-count 8 t:$check c:g_lemma* %i
chformal -assert -remove c:g_lemma*

[files]
rtl/fbp_pkg.sv
rtl/fbp_fair_sched_order.sv
rtl/fbp_fair_sched_choice.sv
rtl/fbp_fair_sched_timetable.sv
rtl/fbp_fair_sched.sv
dv/formal/fbp_fair_sched_check.sv
dv/formal/fbp_fair_sched_proof.sv
