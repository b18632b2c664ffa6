../rtl/pkg/nv_pkg.sv
../rtl/pkg/nv_axi_pkg.sv
-F ../rtl/common/macros/macros.f
../dv/tb/tb_nv_pkg.sv
../dv/tb/tb_axi_mem.sv
../dv/tb/tb_axil_host.sv
+incdir+../dv/tb
../dv/tb/tb_job_queue.sv
../dv/tb/tb_nv_vdec_cover.sv
../dv/tb/tb_nv_vdec.sv
