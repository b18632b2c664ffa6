[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 11
reach: mode cover
reach: depth 11

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang --top formal_axi_rd nv_pkg.sv nv_axi_pkg.sv nv_skid.sv nv_fifo.sv nv_ram_1r1w.sv nv_axi_rd.sv formal_axi_rd.sv
prep -top formal_axi_rd

[files]
../../../rtl/pkg/nv_pkg.sv
../../../rtl/pkg/nv_axi_pkg.sv
../../../rtl/common/nv_skid.sv
../../../rtl/common/nv_fifo.sv
../../../rtl/common/nv_ram_1r1w.sv
../../../rtl/axi/nv_axi_rd.sv
formal_axi_rd.sv
