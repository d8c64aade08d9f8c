rtl/pkg/rbt_pkg.sv
rtl/common/rbt_fifo.sv
rtl/edit/rbt_edit_counter.sv
rtl/edit/rbt_edit_chan.sv
rtl/edit/rbt_edit.sv
dv/unit/edit/tb_edit.sv
