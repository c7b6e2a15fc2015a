lub_ctrl_if.sv
lub_apb_if.sv
lub_port_if.sv
../model/lub_model_pkg.sv
+incdir+.
lub_tb_pkg.sv
tb.sv
