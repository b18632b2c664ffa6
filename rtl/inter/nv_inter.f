nv_inter_pkg.sv
nv_inter_caps.sv
nv_inter_fill.sv
nv_inter_cache.sv
nv_inter_filter.sv
nv_inter_weight.sv
nv_inter_out.sv
nv_inter.sv
