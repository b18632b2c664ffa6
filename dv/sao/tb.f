-F ../../rtl/common.f
-F ../../rtl/dbf/nv_dbf.f
-F ../../rtl/sao/nv_sao.f
../tb/tb_nv_pkg.sv
../tb/tb_dump_pkg.sv
../tb/tb_model_pkg.sv
+incdir+.
+incdir+../dbf
tb_nv_sao.sv
tb_dbf_sao.sv
tb_sao_writers.sv
sao_wm_check.sv
