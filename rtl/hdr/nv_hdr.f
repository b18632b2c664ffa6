nv_hdr_pkg.sv
nv_hdr_bits.sv
nv_hdr_strps.sv
nv_hdr_lt.sv
nv_hdr_pwt.sv
nv_hdr_entry.sv
nv_hdr_lists.sv
nv_hdr_slice_tail.sv
nv_hdr_slice.sv
nv_hdr_scaling.sv
nv_hdr_hrd.sv
nv_hdr_vui.sv
nv_hdr_ptl.sv
nv_hdr_vps.sv
nv_hdr_pps.sv
nv_hdr_psw.sv
nv_hdr_sps_tail.sv
nv_hdr_sps.sv
nv_hdr_ps.sv
nv_hdr_mem.sv
nv_hdr_state.sv
nv_hdr_rps.sv
nv_hdr_dpb.sv
nv_hdr_params.sv
nv_hdr_act.sv
nv_hdr_seg.sv
nv_hdr_idq.sv
nv_hdr_ids.sv
nv_hdr_conv.sv
nv_hdr_out.sv
nv_hdr_seq.sv
nv_hdr_pics.sv
nv_hdr_parse.sv
nv_hdr_err.sv
nv_hdr_ctl.sv
nv_hdr.sv
