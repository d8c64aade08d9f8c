-GFRER_EN=1
-GPREEMPT_EN=0
-F rbt_rams.f
-F rbt_files.f
