-F ../../rtl/lub_lean.f
-GPREEMPT_EN=0
-GGATE_EN=0
-F bench.f
