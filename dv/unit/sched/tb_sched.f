+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/lub_sched_shaper.sv
../../../rtl/lub_sched.sv
tb_sched.sv
