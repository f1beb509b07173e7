rtl/fbp_pkg.sv
rtl/fbp_fair_sched_order.sv
rtl/fbp_fair_sched_choice.sv
rtl/fbp_fair_sched_timetable.sv
rtl/fbp_fair_sched.sv
dv/unit/fair_sched/lint.vlt
dv/unit/fair_sched/tb_fair_sched.sv
dv/formal/fbp_fair_sched_check.sv
dv/tb/sva/fbp_sched_bind.sv
