nv_dbf_pkg.sv
nv_dbf_luma_filter.sv
nv_dbf_chroma_filter.sv
nv_dbf_collect.sv
nv_dbf_neighbours.sv
nv_dbf_bank_write.sv
nv_dbf_engine.sv
nv_dbf_out.sv
nv_dbf.sv
