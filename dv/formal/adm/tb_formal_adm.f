-F formal_adm.f
tb_formal_adm.sv
