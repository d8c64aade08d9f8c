rtl/buffer/rbt_buf_arb.sv
rtl/buffer/rbt_buf_slot_arb.sv
dv/unit/buffer/tb_slot_arb.sv
