lub_ctrl_if.sv
lub_apb_if.sv
lub_port_if.sv
+incdir+.
+incdir+../model
../model/lub_model_pkg.sv
lub_tb_pkg.sv
tb.sv
