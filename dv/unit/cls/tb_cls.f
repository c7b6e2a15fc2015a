+incdir+../../../rtl
../../../rtl/lub_pkg.sv
../../../rtl/common/lub_ram_1r1w.sv
../../../rtl/lub_cls_lookup.sv
../../../rtl/lub_cls_stage.sv
../../../rtl/lub_cls.sv
tb_cls_if.sv
tb_cls_pkg.sv
tb_cls.sv
