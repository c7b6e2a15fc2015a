-F formal_qm.f
tb_formal_qm.sv
