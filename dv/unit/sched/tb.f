-f dv/unit/sched/sched_port.f
rtl/sched/rbt_sched_regs.sv
rtl/sched/rbt_sched_sum.sv
rtl/sched/rbt_sched.sv
dv/unit/sched/tb_sched.sv
