# ============================================================================
# fv_buf_cells.sby : buffer cell count and ownership at 8 cells
# ============================================================================
[tasks]
count
own

[options]
count: mode prove
count: depth 6
own: mode bmc
own: depth 14

[engines]
count: smtbmc yices
own: abc bmc3

[script]
!sed -e 's/NUM_CELLS *= 2048;/NUM_CELLS = 8;/' -e 's/CELL_W *= 11;/CELL_W = 3;/' -e 's/CELL_CNT_W *= 12;/CELL_CNT_W = 4;/' rbt_pkg.sv > rbt_pkg_small.sv
count: read_slang -D SYNTHESIS rbt_pkg_small.sv rbt_buf_pkg.sv rbt_fifo.sv rbt_ram_1r1w.sv rbt_buf_arb.sv rbt_buf_cells.sv fv_buf_cells.sv --top fv_buf_cells
own: read_slang -D SYNTHESIS -D OWNERSHIP rbt_pkg_small.sv rbt_buf_pkg.sv rbt_fifo.sv rbt_ram_1r1w.sv rbt_buf_arb.sv rbt_buf_cells.sv fv_buf_cells.sv --top fv_buf_cells
prep -top fv_buf_cells

[files]
../../rtl/pkg/rbt_pkg.sv
../../rtl/buffer/rbt_buf_pkg.sv
../../rtl/common/rbt_fifo.sv
../../rtl/common/rbt_ram_1r1w.sv
../../rtl/buffer/rbt_buf_arb.sv
../../rtl/buffer/rbt_buf_cells.sv
fv_buf_cells.sv
