-GFRER_EN=1
-GPREEMPT_EN=1
-F rbt_rams.f
-F rbt_files.f
