+incdir+../../../rtl
../../../rtl/common/lub_ram_sp.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/macros/fakeram7_64x256.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/macros/fakeregfile_32x46.sv
tb_ram.sv
