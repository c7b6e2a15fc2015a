-F formal_qm_mcast.f
tb_formal_qm_mcast.sv
