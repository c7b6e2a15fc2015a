+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_fifo.sv
../../../rtl/common/lub_rr_arb.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/lub_sched_shaper.sv
../../../rtl/lub_sched.sv
../../../rtl/lub_tx_selq.sv
../../../rtl/lub_tx_egress.sv
../../../rtl/lub_tx_stream.sv
../../../rtl/lub_tx_port.sv
../../../rtl/lub_tx_engine.sv
../../../rtl/lub_tx.sv
formal_gate.sv
