rtl/pkg/rbt_pkg.sv
rtl/common/rbt_gcl_pkg.sv
rtl/sched/rbt_sched_time.sv
dv/unit/sched/tb_sched_time.sv
