-F ../../rtl/nv_vdec.f
+incdir+../tb
../formal/ctl/nv_ctl_jobs_model.sv
../formal/ctl/nv_ctl_jobs_sva.sv
../formal/ctl/nv_ctl_err_sva.sv
../formal/axi/nv_axi_rd_sva.sv
../formal/axi/nv_axi_wr_sva.sv
../formal/inter/nv_inter_cache_track.sv
../formal/inter/nv_inter_cache_sva.sv
../tb/tb_nv_pkg.sv
../tb/tb_axi_mem.sv
../tb/tb_axil_host.sv
../tb/tb_job_queue.sv
../tb/tb_nv_vdec_cover.sv
../tb/tb_nv_vdec.sv
../tb/tb_front_end_check.sv
../top/tb_nv_vdec_reuse.sv
../top/nv_vdec_wm_check.sv
