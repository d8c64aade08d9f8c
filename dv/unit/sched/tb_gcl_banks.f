rtl/pkg/rbt_pkg.sv
rtl/common/rbt_ram_1r1w.sv
rtl/common/rbt_gcl_banks.sv
dv/unit/sched/tb_gcl_banks.sv
