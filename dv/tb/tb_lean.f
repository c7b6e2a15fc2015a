-F ../../rtl/lub_lean.f
-F bench.f
