-F ../../rtl/common.f
-F ../../rtl/mvd/nv_mvd.f
tb_nv_mvd.sv
../tb/tb_dump_pkg.sv
tb_nv_mvd_model.sv
tb_nv_param_shadow.sv
