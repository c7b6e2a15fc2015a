+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/lub_recfg_holds.sv
tb_recfg_holds.sv
