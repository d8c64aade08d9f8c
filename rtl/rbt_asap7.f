-GFRER_EN=1
-GPREEMPT_EN=1
asap7/rbt_ram_select.sv
asap7/rbt_ram_1p.sv
asap7/rbt_ram_1r1w.sv
-F rbt_files.f
