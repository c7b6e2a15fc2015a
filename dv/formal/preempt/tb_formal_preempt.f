-F formal_preempt.f
tb_formal_preempt.sv
