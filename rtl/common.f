pkg/nv_pkg.sv
pkg/nv_axi_pkg.sv
common/nv_fifo.sv
common/nv_skid.sv
common/nv_param_shadow.sv
common/nv_ram_1p.sv
common/nv_ram_1r1w.sv
