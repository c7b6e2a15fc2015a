+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/lub_alloc_bank.sv
../../../rtl/lub_alloc.sv
formal_alloc.sv
