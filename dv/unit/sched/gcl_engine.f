rtl/pkg/rbt_pkg.sv
rtl/common/rbt_ram_1r1w.sv
rtl/common/rbt_divider.sv
rtl/common/rbt_gcl_pkg.sv
rtl/common/rbt_gcl_banks.sv
rtl/common/rbt_gcl_calc.sv
rtl/common/rbt_gcl_edges.sv
rtl/common/rbt_gcl_cycle.sv
rtl/common/rbt_gcl_show.sv
rtl/common/rbt_gcl_engine.sv
rtl/sched/rbt_sched_time.sv
