-f dv/unit/sched/gcl_engine.f
+incdir+dv/unit/sched
dv/unit/sched/tb_gcl_moves.sv
