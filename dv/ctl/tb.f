-F ../../rtl/common.f
-F ../../rtl/ctl/nv_ctl.f
+incdir+.
tb_nv_ctl.sv
../formal/ctl/nv_ctl_jobs_model.sv
../formal/ctl/nv_ctl_jobs_sva.sv
../formal/ctl/nv_ctl_err_sva.sv
