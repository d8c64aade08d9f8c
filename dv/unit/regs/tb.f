rtl/pkg/rbt_pkg.sv
rtl/regs/rbt_regs.sv
dv/unit/regs/tb_regs.sv
