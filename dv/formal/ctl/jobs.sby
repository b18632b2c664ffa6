[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 22
reach: mode cover
reach: depth 22

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang --top formal_jobs nv_pkg.sv nv_axi_pkg.sv nv_ram_1r1w.sv nv_ctl_jobs.sv nv_ctl_jobs_model.sv formal_jobs.sv
prep -top formal_jobs

[files]
../../../rtl/pkg/nv_pkg.sv
../../../rtl/pkg/nv_axi_pkg.sv
../../../rtl/common/nv_ram_1r1w.sv
../../../rtl/ctl/nv_ctl_jobs.sv
nv_ctl_jobs_model.sv
formal_jobs.sv
