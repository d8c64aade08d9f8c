rtl/pkg/rbt_pkg.sv
rtl/common/rbt_ram_1r1w.sv
rtl/common/rbt_fifo.sv
rtl/admit/rbt_admit_pkg.sv
rtl/admit/rbt_admit_adder.sv
rtl/admit/rbt_admit_calc.sv
rtl/admit/rbt_admit_regs.sv
rtl/admit/rbt_admit_queue.sv
rtl/admit/rbt_admit_commit.sv
rtl/admit/rbt_admit.sv
dv/unit/admit/tb_admit.sv
