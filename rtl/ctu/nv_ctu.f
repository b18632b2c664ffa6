nv_ctu_pkg.sv
nv_ctu_step_cu.sv
nv_ctu_step_tu.sv
nv_ctu_step_req.sv
nv_ctu_tree_step.sv
nv_ctu_tree.sv
nv_ctu_pos.sv
nv_ctu_intake.sv
nv_ctu_decode.sv
nv_ctu.sv
