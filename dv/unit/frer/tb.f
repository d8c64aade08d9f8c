rtl/pkg/rbt_pkg.sv
rtl/common/rbt_ram_1p.sv
rtl/common/rbt_ram_1r1w.sv
rtl/common/rbt_fifo.sv
rtl/frer/rbt_frer_pkg.sv
rtl/frer/rbt_frer_sel.sv
rtl/frer/rbt_frer_gen.sv
rtl/frer/rbt_frer_timer.sv
rtl/frer/rbt_frer_step.sv
rtl/frer/rbt_frer_count.sv
rtl/frer/rbt_frer_rcv.sv
rtl/frer/rbt_frer.sv
dv/unit/frer/tb_frer.sv
