-F ../../rtl/common.f
-F ../../rtl/dbf/nv_dbf.f
+incdir+.
tb_nv_dbf.sv
