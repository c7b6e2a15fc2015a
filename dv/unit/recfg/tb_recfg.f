+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_rr_arb.sv
../../../rtl/lub_recfg_check.sv
../../../rtl/lub_recfg_holds.sv
../../../rtl/lub_recfg_flush.sv
../../../rtl/lub_recfg.sv
tb_recfg.sv
