[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 13
reach: mode cover
reach: depth 13

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang --top formal_err nv_pkg.sv nv_fifo.sv nv_ram_1r1w.sv nv_ctl_recfifo.sv nv_ctl_err.sv formal_err.sv
prep -top formal_err

[files]
../../../rtl/pkg/nv_pkg.sv
../../../rtl/common/nv_fifo.sv
../../../rtl/common/nv_ram_1r1w.sv
../../../rtl/ctl/nv_ctl_recfifo.sv
../../../rtl/ctl/nv_ctl_err.sv
formal_err.sv
