-F formal_alloc.f
tb_formal_alloc.sv
