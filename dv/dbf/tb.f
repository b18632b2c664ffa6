-F ../../rtl/common.f
-F ../../rtl/dbf/nv_dbf.f
tb_nv_dbf.sv
ref_dbf.c
+incdir+.
