+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_fifo.sv
../../../rtl/common/lub_rr_arb.sv
../../../rtl/lub_merge.sv
tb_merge.sv
