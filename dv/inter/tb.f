-F ../../rtl/common.f
-F ../../rtl/inter/nv_inter.f
tb_nv_inter.sv
../tb/tb_dump_pkg.sv
tb_nv_inter_model.sv
../formal/inter/nv_inter_cache_track.sv
../formal/inter/nv_inter_cache_sva.sv
