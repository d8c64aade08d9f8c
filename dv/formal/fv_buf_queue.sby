# ============================================================================
# fv_buf_queue.sby : queue order and node ownership, 4 nodes, 4 queues
# ============================================================================
[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
!sed -e 's/NUM_CELLS *= 2048;/NUM_CELLS = 8;/' -e 's/CELL_W *= 11;/CELL_W = 3;/' -e 's/CELL_CNT_W *= 12;/CELL_CNT_W = 4;/' -e 's/NUM_NODES *= 4096;/NUM_NODES = 4;/' -e 's/NODE_W *= 12;/NODE_W = 2;/' -e 's/NODE_CNT_W *= 13;/NODE_CNT_W = 3;/' -e 's/NUM_PORTS *= 8;/NUM_PORTS = 2;/' -e 's/PORT_W *= 3;/PORT_W = 1;/' -e 's/NUM_CLASSES *= 8;/NUM_CLASSES = 2;/' -e 's/CLASS_W *= 3;/CLASS_W = 1;/' -e 's/QUEUE_W *= 6;/QUEUE_W = 2;/' -e 's/CHANNEL_W *= 4;/CHANNEL_W = 2;/' rbt_pkg.sv > rbt_pkg_small.sv
read_slang -D SYNTHESIS rbt_pkg_small.sv rbt_buf_pkg.sv rbt_fifo.sv rbt_ram_1r1w.sv rbt_buf_queue.sv fv_buf_queue.sv --top fv_buf_queue
prep -top fv_buf_queue

[files]
../../rtl/pkg/rbt_pkg.sv
../../rtl/buffer/rbt_buf_pkg.sv
../../rtl/common/rbt_fifo.sv
../../rtl/common/rbt_ram_1r1w.sv
../../rtl/buffer/rbt_buf_queue.sv
fv_buf_queue.sv
