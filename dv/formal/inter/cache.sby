[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 15
reach: mode cover
reach: depth 15

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang --top formal_inter_cache nv_pkg.sv nv_axi_pkg.sv nv_inter_pkg.sv nv_fifo.sv formal_ram_1r1w.sv nv_inter_caps.sv nv_inter_fill.sv nv_inter_cache.sv nv_inter_cache_track.sv formal_inter_cache_check.sv formal_inter_cache.sv
prep -top formal_inter_cache

[files]
../../../rtl/pkg/nv_pkg.sv
../../../rtl/pkg/nv_axi_pkg.sv
small/nv_inter_pkg.sv
../../../rtl/common/nv_fifo.sv
formal_ram_1r1w.sv
../../../rtl/inter/nv_inter_caps.sv
../../../rtl/inter/nv_inter_fill.sv
../../../rtl/inter/nv_inter_cache.sv
nv_inter_cache_track.sv
formal_inter_cache_check.sv
formal_inter_cache.sv
