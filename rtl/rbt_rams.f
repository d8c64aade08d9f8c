common/rbt_ram_1p.sv
common/rbt_ram_1r1w.sv
