+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/lub_csr_pkg.sv
../../../rtl/common/lub_sync2.sv
../../../rtl/common/lub_reset_sync.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/common/lub_rr_arb.sv
../../../rtl/lub_csr_apb.sv
../../../rtl/lub_csr_bridge.sv
../../../rtl/lub_csr_count_bank.sv
../../../rtl/lub_csr_count_mirror.sv
../../../rtl/lub_csr_counters.sv
../../../rtl/lub_csr_hist.sv
../../../rtl/lub_csr_cfg.sv
../../../rtl/lub_csr_regs.sv
../../../rtl/lub_csr.sv
../../../rtl/lub_recfg_check.sv
../../../rtl/lub_recfg_holds.sv
../../../rtl/lub_recfg_flush.sv
../../../rtl/lub_recfg.sv
tb_csr_apb_if.sv
tb_csr_pkg.sv
tb_csr.sv
