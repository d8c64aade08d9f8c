-f dv/unit/sched/sched_port.f
+incdir+dv/unit/sched
dv/unit/sched/tb_sched_hold.sv
