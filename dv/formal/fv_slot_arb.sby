# ============================================================================
# fv_slot_arb.sby : cell store slot arbiters against the buffer arbiter
# ============================================================================
[tasks]
write
read

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
write: read_slang -D SYNTHESIS rbt_buf_arb.sv rbt_buf_slot_arb.sv fv_slot_arb.sv --top fv_slot_arb -G N=8 -G SLOT_PHASE=0
read: read_slang -D SYNTHESIS rbt_buf_arb.sv rbt_buf_slot_arb.sv fv_slot_arb.sv --top fv_slot_arb -G N=16 -G RST_URGENT=16'h0303 -G SLOT_PHASE=1
prep -top fv_slot_arb

[files]
../../rtl/buffer/rbt_buf_arb.sv
../../rtl/buffer/rbt_buf_slot_arb.sv
fv_slot_arb.sv
