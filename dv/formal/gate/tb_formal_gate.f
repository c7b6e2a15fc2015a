-F formal_gate.f
tb_formal_gate.sv
