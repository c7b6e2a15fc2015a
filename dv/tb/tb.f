-F ../../rtl/lub.f
-F bench.f
