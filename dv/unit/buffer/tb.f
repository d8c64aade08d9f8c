rtl/pkg/rbt_pkg.sv
rtl/buffer/rbt_buf_pkg.sv
rtl/common/rbt_ram_1p.sv
rtl/common/rbt_ram_1r1w.sv
rtl/common/rbt_fifo.sv
rtl/buffer/rbt_buf_arb.sv
rtl/buffer/rbt_buf_slot_arb.sv
rtl/buffer/rbt_buf_data.sv
rtl/buffer/rbt_buf_cells.sv
rtl/buffer/rbt_buf_wr.sv
rtl/buffer/rbt_buf_admit.sv
rtl/buffer/rbt_buf_enq.sv
rtl/buffer/rbt_buf_queue.sv
rtl/buffer/rbt_buf_release.sv
rtl/buffer/rbt_buf_rd.sv
rtl/buffer/rbt_buf_regs.sv
rtl/buffer/rbt_buf_prog.sv
rtl/buffer/rbt_buf_look.sv
rtl/buffer/rbt_buffer.sv
dv/unit/buffer/tb_buffer.sv
