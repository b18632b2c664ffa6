module nv_ctu_tree_step
  import nv_pkg::*;
  import nv_ctu_pkg::*;
(
  input  tree_state_t        i_state,
  input  tree_cfg_t          i_cfg,
  input  nb_cfg_t            i_nb,
  input  logic               i_start,
  input  logic               i_rsp_ack,
  input  logic               i_rsp_error,
  input  logic [3:0]         i_rsp_value,
  input  logic [2:0]         i_rsp_count,
  input  logic               i_cu_ready,
  input  logic               i_pred_ready,
  input  logic               i_lf_ready,
  input  logic               i_tu_ready,
  input  logic               i_tu_empty,
  input  logic               i_resid_busy,
  output tree_state_t        o_state,
  output tree_state_t        o_advance,
  output logic               o_cu_push,
  output cu_rec_t            o_cu,
  output logic               o_pred_push,
  output pred_rec_t          o_pred,
  output logic               o_lf_push,
  output lf_rec_t            o_lf,
  output logic               o_tu_push,
  output tu_rec_t            o_tu,
  output logic               o_stall
);

  tree_state_t cu_next;
  tree_state_t tu_next;
  tree_state_t next_state;
  // the state after an acknowledged bin without error, which the request and a second step start from; an error
  // or an unacknowledged request only selects at the end
  tree_state_t advance;
  bin_req_t    next_req;
  logic        cu_group;
  logic        cu_stall;
  logic        tu_stall;
  logic        cu_cu_push;
  cu_rec_t     cu_cu;
  logic        cu_pred_push;
  pred_rec_t   cu_pred;
  logic        cu_lf_push;
  lf_rec_t     cu_lf;
  logic        cu_tu_push;
  tu_rec_t     cu_tu;
  logic        tu_cu_push;
  cu_rec_t     tu_cu;
  logic        tu_pred_push;
  pred_rec_t   tu_pred;
  logic        tu_lf_push;
  lf_rec_t     tu_lf;
  logic        tu_tu_push;
  tu_rec_t     tu_tu;
  logic        hold;
  logic        failed;

  // sao, quad tree, coding unit and intra modes
  nv_ctu_step_cu u_cu (
    .i_state(i_state),
    .i_cfg(i_cfg.cu),
    .i_nb(i_nb),
    .i_start(i_start),
    .i_rsp_value(i_rsp_value),
    .i_rsp_count(i_rsp_count),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .o_state(cu_next),
    .o_cu_push(cu_cu_push),
    .o_cu(cu_cu),
    .o_pred_push(cu_pred_push),
    .o_pred(cu_pred),
    .o_lf_push(cu_lf_push),
    .o_lf(cu_lf),
    .o_tu_push(cu_tu_push),
    .o_tu(cu_tu),
    .o_stall(cu_stall)
  );

  // prediction units, transform tree and quantization
  nv_ctu_step_tu u_tu (
    .i_state(i_state),
    .i_cfg(i_cfg.tu),
    .i_rsp_value(i_rsp_value),
    .i_rsp_count(i_rsp_count),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(i_resid_busy),
    .o_state(tu_next),
    .o_cu_push(tu_cu_push),
    .o_cu(tu_cu),
    .o_pred_push(tu_pred_push),
    .o_pred(tu_pred),
    .o_lf_push(tu_lf_push),
    .o_lf(tu_lf),
    .o_tu_push(tu_tu_push),
    .o_tu(tu_tu),
    .o_stall(tu_stall)
  );

  nv_ctu_step_req u_req (
    .i_phase(advance.phase),
    .i_x(advance.x),
    .i_y(advance.y),
    .i_depth(advance.depth),
    .i_row_depth(advance.row_depth),
    .i_col_depth(advance.col_depth),
    .i_row_skip(advance.row_skip),
    .i_col_skip(advance.col_skip),
    .i_sao_comp(advance.sao_comp),
    .i_run_left(advance.run_left),
    .i_acc(advance.acc[5:0]),
    .i_cnt(advance.cnt),
    .i_list(advance.list),
    .i_tt_log2(advance.tt_log2),
    .i_tt_depth(advance.tt_depth),
    .i_avail_left(i_nb.avail_left),
    .i_avail_up(i_nb.avail_up),
    .i_bit_depth_luma(i_cfg.cu.bit_depth_luma),
    .i_bit_depth_chroma(i_cfg.cu.bit_depth_chroma),
    .i_max_merge(i_cfg.tu.max_merge),
    .i_num_ref_l0(i_cfg.tu.num_ref_l0),
    .i_num_ref_l1(i_cfg.tu.num_ref_l1),
    .o_req(next_req)
  );

  assign cu_group = !(i_state.phase inside {T_PU_START, T_MERGE_FLAG, T_MERGE_IDX_0, T_MERGE_IDX_BYP, T_INTER_DIR_0,
                                            T_INTER_DIR_1, T_REF_IDX_0, T_REF_IDX_1, T_REF_IDX_BYP, T_MVD_GT0_X,
                                            T_MVD_GT0_Y, T_MVD_GT1_X, T_MVD_GT1_Y, T_MVD_COMP, T_EG_PREFIX,
                                            T_EG_SUFFIX, T_EG_SUM, T_MVD_SIGN, T_MVP, T_PU_EMIT, T_RQT_ROOT, T_TT_NODE,
                                            T_SPLIT_TU, T_CBF_CB, T_CBF_CR, T_CBF_LUMA, T_QPD_PREFIX,
                                            T_QPD_SIGN, T_QP_UPDATE, T_QP_CHROMA, T_TU_Y, T_TU_CB, T_TU_CR,
                                            T_RESID_WAIT, T_TT_NEXT});
  assign hold = i_state.req.valid && !i_rsp_ack;
  assign failed = i_state.req.valid && i_rsp_ack && i_rsp_error;

  assign advance = cu_group ? cu_next : tu_next;

  always_comb begin
    o_advance = advance;
    o_advance.req = next_req;
    o_advance.qp_prime_y = QP_W'(9'(i_state.qp_y) + 9'(6 * (int'(i_cfg.tu.bit_depth_luma) - 8)));
    o_advance.qp_prime_cb = chroma_qp_prime(i_state.qp_y, i_cfg.qp.cb_offset, i_cfg.qp.bit_depth_chroma);
    o_advance.qp_prime_cr = chroma_qp_prime(i_state.qp_y, i_cfg.qp.cr_offset, i_cfg.qp.bit_depth_chroma);
  end

  always_comb begin
    next_state = advance;
    next_state.req = next_req;
    if (failed) begin
      next_state = i_state;
      next_state.req = '0;
      next_state.phase = T_ERROR;
      // operations that read no bins name their class in the value field
      next_state.err_class = i_state.phase inside {T_PCM_ALIGN, T_PCM_INIT} ? err_class_e'(i_rsp_value) : ERR_TRUNCATED;
      next_state.err_elem = (i_state.phase inside {T_EG_PREFIX, T_EG_SUFFIX} && i_state.eg_ret == T_QPD_SIGN) ?
                            SE_QP_DELTA : elem_of(i_state.phase);
    end
    o_state = next_state;
    if (hold) begin
      o_state = i_state;
    end
    // component QPs follow QpY one cycle later in every phase
    o_state.qp_prime_y = QP_W'(9'(i_state.qp_y) + 9'(6 * (int'(i_cfg.tu.bit_depth_luma) - 8)));
    o_state.qp_prime_cb = chroma_qp_prime(i_state.qp_y, i_cfg.qp.cb_offset, i_cfg.qp.bit_depth_chroma);
    o_state.qp_prime_cr = chroma_qp_prime(i_state.qp_y, i_cfg.qp.cr_offset, i_cfg.qp.bit_depth_chroma);
  end

  // a phase that pushes records issues no request, so a held request never pushes
  assign o_cu_push = !hold && (cu_group ? cu_cu_push : tu_cu_push);
  assign o_cu = cu_group ? cu_cu : tu_cu;
  assign o_pred_push = !hold && (cu_group ? cu_pred_push : tu_pred_push);
  assign o_pred = cu_group ? cu_pred : tu_pred;
  assign o_lf_push = !hold && (cu_group ? cu_lf_push : tu_lf_push);
  assign o_lf = cu_group ? cu_lf : tu_lf;
  assign o_tu_push = !hold && (cu_group ? cu_tu_push : tu_tu_push);
  assign o_tu = cu_group ? cu_tu : tu_tu;
  assign o_stall = !hold && (cu_group ? cu_stall : tu_stall);

endmodule
