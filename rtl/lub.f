+incdir+.
lub_pkg.sv
lub_csr_pkg.sv
common/lub_fifo.sv
common/lub_ram_1r1w.sv
common/lub_ram_2r2w.sv
common/lub_ram_sp.sv
common/lub_reset_sync.sv
common/lub_rr_arb.sv
common/lub_sync2.sv
lub_adm.sv
lub_adm_carve.sv
lub_adm_copies.sv
lub_adm_count.sv
lub_adm_pipe.sv
lub_adm_xoff.sv
lub_alloc.sv
lub_alloc_bank.sv
lub_buf.sv
lub_buf_sched.sv
lub_cls.sv
lub_cls_lookup.sv
lub_cls_stage.sv
lub_csr.sv
lub_csr_apb.sv
lub_csr_bridge.sv
lub_csr_cfg.sv
lub_csr_count_bank.sv
lub_csr_count_mirror.sv
lub_csr_counters.sv
lub_csr_hist.sv
lub_csr_regs.sv
lub_merge.sv
lub_qm.sv
lub_qm_copies.sv
lub_qm_count.sv
lub_qm_holds.sv
lub_qm_queues.sv
lub_qm_slots.sv
lub_qm_walker.sv
lub_recfg.sv
lub_recfg_check.sv
lub_recfg_flush.sv
lub_recfg_holds.sv
lub_rx.sv
lub_sched.sv
lub_sched_shaper.sv
lub_tx.sv
lub_tx_egress.sv
lub_tx_engine.sv
lub_tx_port.sv
lub_tx_selq.sv
lub_tx_stream.sv
lub_gate_rem.sv
lub_gate_pass.sv
lub_gate_port_view.sv
lub_gate_port.sv
lub_gate_regs.sv
lub_gate.sv
lub_top.sv
