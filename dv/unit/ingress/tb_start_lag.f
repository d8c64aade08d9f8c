rtl/pkg/rbt_pkg.sv
rtl/common/rbt_ram_1r1w.sv
rtl/common/rbt_fifo.sv
rtl/ingress/rbt_ingress_pkg.sv
rtl/ingress/rbt_rr_arbiter.sv
rtl/ingress/rbt_stream_hash.sv
rtl/ingress/rbt_rx_parser.sv
rtl/ingress/rbt_rx_frame.sv
rtl/ingress/rbt_stream_lookup.sv
rtl/ingress/rbt_stream_table.sv
rtl/ingress/rbt_ingress_regs.sv
rtl/ingress/rbt_ingress.sv
dv/unit/ingress/tb_start_lag.sv
