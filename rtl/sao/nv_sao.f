nv_sao_pkg.sv
nv_sao_region.sv
nv_sao_align.sv
nv_sao_burst.sv
nv_sao_write.sv
nv_sao_copy.sv
nv_sao_wr_arb.sv
nv_sao.sv
