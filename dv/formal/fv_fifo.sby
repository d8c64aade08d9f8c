# ============================================================================
# fv_fifo.sby : FIFO order and flags, k-induction
# ============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rbt_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
../../rtl/common/rbt_fifo.sv
fv_fifo.sv
