+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/common/lub_rr_arb.sv
../../../rtl/lub_gate_rem.sv
../../../rtl/lub_gate_pass.sv
../../../rtl/lub_gate_port_view.sv
../../../rtl/lub_gate_port.sv
../../../rtl/lub_gate_regs.sv
../../../rtl/lub_gate.sv
tb_formal_gate_hold.sv
