nv_intra_pkg.sv
nv_intra_ctb_buf.sv
nv_intra_ctb_pair.sv
nv_intra_map.sv
nv_intra_inter.sv
nv_intra_ref.sv
nv_intra_blend.sv
nv_intra_pred.sv
nv_intra_nbr.sv
nv_intra_tu.sv
nv_intra_fwd.sv
nv_intra_dispatch.sv
nv_intra_seq.sv
nv_intra_out.sv
nv_intra_queue.sv
nv_intra.sv
