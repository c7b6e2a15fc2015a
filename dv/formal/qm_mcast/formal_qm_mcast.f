+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_fifo.sv
../../../rtl/common/lub_rr_arb.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/common/lub_ram_2r2w.sv
../../../rtl/lub_qm_slots.sv
../../../rtl/lub_qm_copies.sv
../../../rtl/lub_qm_count.sv
../../../rtl/lub_qm_queues.sv
../../../rtl/lub_qm_walker.sv
../../../rtl/lub_qm_holds.sv
../../../rtl/lub_qm.sv
formal_qm_mcast.sv
