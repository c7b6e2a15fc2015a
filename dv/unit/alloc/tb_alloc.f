+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/lub_alloc_bank.sv
../../../rtl/lub_alloc.sv
tb_alloc_if.sv
tb_alloc_pkg.sv
tb_alloc.sv
