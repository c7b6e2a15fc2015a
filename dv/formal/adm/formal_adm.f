+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_fifo.sv
../../../rtl/lub_adm_count.sv
../../../rtl/lub_adm_pipe.sv
../../../rtl/lub_adm_xoff.sv
../../../rtl/lub_adm_copies.sv
../../../rtl/lub_adm.sv
formal_adm_carve.sv
formal_adm.sv
