-f dv/unit/sched/gcl_engine.f
rtl/sched/rbt_sched_chan.sv
rtl/sched/rbt_sched_cbs.sv
rtl/sched/rbt_sched_guard.sv
rtl/sched/rbt_sched_analyzer.sv
rtl/sched/rbt_sched_port.sv
