+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/lub_gate.sv
tb_gate.sv
