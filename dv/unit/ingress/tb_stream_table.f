rtl/pkg/rbt_pkg.sv
rtl/common/rbt_ram_1r1w.sv
rtl/ingress/rbt_ingress_pkg.sv
rtl/ingress/rbt_stream_hash.sv
rtl/ingress/rbt_stream_lookup.sv
rtl/ingress/rbt_stream_table.sv
dv/unit/ingress/tb_stream_table.sv
