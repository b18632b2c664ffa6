nv_mvd_pkg.sv
nv_mvd_scale.sv
nv_mvd_search.sv
nv_mvd_pu.sv
nv_mvd_col.sv
nv_mvd_refs.sv
nv_mvd_store.sv
nv_mvd_pass.sv
nv_mvd.sv
