-F ../../rtl/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/axi/nv_axi.f
tb_nv_ram.sv
tb_nv_axi.sv
../formal/axi/nv_axi_rd_sva.sv
../formal/axi/nv_axi_wr_sva.sv
