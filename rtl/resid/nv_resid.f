nv_resid_pkg.sv
nv_resid_level.sv
nv_resid_last.sv
nv_resid_group.sv
nv_resid_step_head.sv
nv_resid_step_flags.sv
nv_resid_step_level.sv
nv_resid_parse.sv
nv_resid_pcm.sv
nv_resid_out.sv
nv_resid.sv
