-F lub.f
-GMCAST_EN=0
-GSHAPER_EN=0
-GHIST_EN=0
-GPREEMPT_EN=0
-GGATE_EN=0
