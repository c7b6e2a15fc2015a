+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_fifo.sv
../../../rtl/common/lub_ram_2r2w.sv
../../../rtl/lub_qm_count.sv
tb_qm_count.sv
