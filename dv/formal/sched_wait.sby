[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G CHECK_SAFETY=0 -G CHECK_WAIT=1 fbp_pkg.sv fbp_fair_sched.sv fbp_fair_sched_check.sv fbp_fair_sched_proof.sv --top fbp_fair_sched_proof
prep -top fbp_fair_sched_proof

[files]
rtl/fbp_pkg.sv
rtl/fbp_fair_sched.sv
dv/formal/fbp_fair_sched_check.sv
dv/formal/fbp_fair_sched_proof.sv
