-F rtl/rbt_rams.f
-F rtl/rbt_files.f
dv/unit/buffer/tb_event_latency.sv
