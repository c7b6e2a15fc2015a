+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_ram_sp.sv
../../../rtl/lub_buf_sched.sv
../../../rtl/lub_buf.sv
tb_buf_if.sv
tb_buf_pkg.sv
tb_buf.sv
