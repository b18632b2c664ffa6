[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 9
reach: mode cover
reach: depth 9

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang --top formal_axi_wr_beats nv_pkg.sv nv_axi_pkg.sv nv_skid.sv nv_fifo.sv nv_ram_1r1w.sv formal_axi_wport.sv nv_axi_wr.sv formal_axi_wr_beats.sv
prep -top formal_axi_wr_beats

[files]
../../../rtl/pkg/nv_pkg.sv
../../../rtl/pkg/nv_axi_pkg.sv
../../../rtl/common/nv_skid.sv
../../../rtl/common/nv_fifo.sv
../../../rtl/common/nv_ram_1r1w.sv
formal_axi_wport.sv
../../../rtl/axi/nv_axi_wr.sv
formal_axi_wr_beats.sv
