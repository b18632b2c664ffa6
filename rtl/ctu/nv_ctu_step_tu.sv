module nv_ctu_step_tu
  import nv_pkg::*;
  import nv_ctu_pkg::*;
(
  input  tree_state_t        i_state,
  input  tu_cfg_t            i_cfg,
  input  logic [3:0]         i_rsp_value,
  input  logic [2:0]         i_rsp_count,
  input  logic               i_cu_ready,
  input  logic               i_pred_ready,
  input  logic               i_lf_ready,
  input  logic               i_tu_ready,
  input  logic               i_tu_empty,
  input  logic               i_resid_busy,
  output tree_state_t        o_state,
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

  // ones in a unary bypass answer, and whether its last bin was the terminating zero
  logic [2:0] unary_ones;
  logic       unary_stop;
  assign unary_stop = !i_rsp_value[0];
  assign unary_ones = 3'(i_rsp_count) - 3'(unary_stop);

  tree_state_t s;
  tree_state_t n;
  logic        b;
  logic [6:0]  size;
  logic [6:0]  half;
  logic [2:0]  npu;
  logic [5:0]  acc_ones;
  logic [1:0]  pu_index;
  logic [7:0]  tt_x_wide;
  logic [7:0]  tt_y_wide;
  logic        last_leaf;
  logic        chroma_here;
  logic [5:0]  chroma_x;
  logic [5:0]  chroma_y;
  logic [2:0]  chroma_log2;
  logic [2:0]  tt_parent_depth;
  logic        parent_cb;
  logic        parent_cr;
  logic        parse_split;
  logic        infer_split;
  logic signed [8:0] qp_sum;
  logic signed [8:0] qp_bd;
  logic [17:0] abs_value;
  logic [7:0]  qpd_limit;
  logic [2:0]  suffix_bits;
  logic [1:0]  signs;
  logic        sign_first;
  logic [6:0]  nx;
  logic [6:0]  ny;
  cu_pu_t      cu_data;
  pred_tu_t    pred_tu;
  tu_header_t  tu_header;
  lf_tu_t      lf_tu;
  logic [4:0]  nref;
  logic [7:0]  qpd_cap;
  logic        split_now;
  logic        cb_now;
  logic        cr_now;

  // mvd of the current list, x or y
  function automatic tree_state_t put_mvd(input tree_state_t t, input logic y, input logic [MV_W-1:0] value);
    if (t.list) begin
      if (y) begin
        t.mvd_l1.y = value;
      end else begin
        t.mvd_l1.x = value;
      end
    end else if (y) begin
      t.mvd_l0.y = value;
    end else begin
      t.mvd_l0.x = value;
    end
    return t;
  endfunction

  always_comb begin
    s = i_state;
    n = s;
    b = i_rsp_value[0];
    o_cu_push = 1'b0;
    o_pred_push = 1'b0;
    o_lf_push = 1'b0;
    o_tu_push = 1'b0;
    o_stall = 1'b0;
    o_cu = '0;
    o_pred = '0;
    o_lf = '0;
    o_tu = '0;
    size = block_size(s.log2);
    half = size >> 1;
    npu = pu_count(s.part);
    // unary counts stay below 32, so six bits keep the late count path short
    acc_ones = s.acc[5:0] + 6'(unary_ones);

    // transform tree node
    tt_parent_depth = s.tt_depth == 3'd0 ? 3'd0 : s.tt_depth - 3'd1;
    parent_cb = s.tt_depth == 3'd0 ? 1'b1 : s.cbf_cb[tt_parent_depth];
    parent_cr = s.tt_depth == 3'd0 ? 1'b1 : s.cbf_cr[tt_parent_depth];
    parse_split = s.tt_log2 <= i_cfg.log2_max_tb && s.tt_log2 > i_cfg.log2_min_tb &&
                  s.tt_depth < s.max_tt && !(s.intra_split && s.tt_depth == 3'd0);
    infer_split = s.tt_log2 > i_cfg.log2_max_tb || (s.intra_split && s.tt_depth == 3'd0) ||
                  (i_cfg.max_th_inter == 3'd0 && !s.intra && s.part != PART_2NX2N && s.tt_depth == 3'd0);
    last_leaf = 1'b1;
    for (int d = 1; d <= 4; d++) begin
      if (3'(d) <= s.tt_depth && s.tt_child[d] != 2'd3) begin
        last_leaf = 1'b0;
      end
    end
    chroma_here = s.tt_log2 > 3'd2 || (s.tt_depth != 3'd0 && s.tt_child[s.tt_depth] == 2'd3);
    chroma_x = s.tt_log2 > 3'd2 ? s.tt_x : (s.tt_x & 6'b111000);
    chroma_y = s.tt_log2 > 3'd2 ? s.tt_y : (s.tt_y & 6'b111000);
    chroma_log2 = s.tt_log2 > 3'd2 ? s.tt_log2 - 3'd1 : 3'd2;
    tt_x_wide = 8'(s.tt_x);
    tt_y_wide = 8'(s.tt_y);
    pu_index = s.intra_split ? {tt_y_wide[s.log2 - 3'd1], tt_x_wide[s.log2 - 3'd1]} : 2'd0;

    qp_bd = 9'(6 * (int'(i_cfg.bit_depth_luma) - 8));
    qpd_cap = 8'd26 + 8'(qp_bd >>> 1);
    nx = 7'd0;
    ny = 7'd0;
    abs_value = '0;
    qpd_limit = '0;
    split_now = 1'b0;
    cb_now = 1'b0;
    cr_now = 1'b0;
    suffix_bits = '0;
    signs = '0;
    sign_first = 1'b0;
    qp_sum = '0;
    nref = '0;
    cu_data = '0;
    pred_tu = '0;
    tu_header = '0;
    lf_tu = '0;

    case (s.phase)
      // prediction units
      T_PU_START: begin
        n.pu_x = s.x;
        n.pu_y = s.y;
        n.pu_w = size;
        n.pu_h = size;
        case (s.part)
          PART_2NXN: begin
            n.pu_h = half;
            n.pu_y = s.y + (s.pu_idx[0] ? 6'(half) : 6'd0);
          end
          PART_NX2N: begin
            n.pu_w = half;
            n.pu_x = s.x + (s.pu_idx[0] ? 6'(half) : 6'd0);
          end
          PART_NXN: begin
            n.pu_w = half;
            n.pu_h = half;
            n.pu_x = s.x + (s.pu_idx[0] ? 6'(half) : 6'd0);
            n.pu_y = s.y + (s.pu_idx[1] ? 6'(half) : 6'd0);
          end
          PART_2NXNU: begin
            n.pu_h = s.pu_idx[0] ? size - (size >> 2) : size >> 2;
            n.pu_y = s.y + (s.pu_idx[0] ? 6'(size >> 2) : 6'd0);
          end
          PART_2NXND: begin
            n.pu_h = s.pu_idx[0] ? size >> 2 : size - (size >> 2);
            n.pu_y = s.y + (s.pu_idx[0] ? 6'(size - (size >> 2)) : 6'd0);
          end
          PART_NLX2N: begin
            n.pu_w = s.pu_idx[0] ? size - (size >> 2) : size >> 2;
            n.pu_x = s.x + (s.pu_idx[0] ? 6'(size >> 2) : 6'd0);
          end
          PART_NRX2N: begin
            n.pu_w = s.pu_idx[0] ? size >> 2 : size - (size >> 2);
            n.pu_x = s.x + (s.pu_idx[0] ? 6'(size - (size >> 2)) : 6'd0);
          end
          default: begin
          end
        endcase
        n.merge_idx = '0;
        n.inter_dir = 2'd1;
        n.ref_l0 = '0;
        n.ref_l1 = '0;
        n.mvd_l0 = '0;
        n.mvd_l1 = '0;
        n.mvp_l0 = 1'b0;
        n.mvp_l1 = 1'b0;
        n.list = 1'b0;
        n.acc = '0;
        if (s.skip) begin
          n.merge = 1'b1;
          n.phase = i_cfg.max_merge > 3'd1 ? T_MERGE_IDX_0 : T_PU_EMIT;
        end else begin
          n.merge = 1'b0;
          n.phase = T_MERGE_FLAG;
        end
      end
      T_MERGE_FLAG: begin
        n.merge = b;
        if (b) begin
          n.phase = i_cfg.max_merge > 3'd1 ? T_MERGE_IDX_0 : T_PU_EMIT;
        end else if (i_cfg.slice_type == SLICE_B) begin
          n.phase = (7'(s.pu_w) + s.pu_h == 7'd12) ? T_INTER_DIR_1 : T_INTER_DIR_0;
        end else begin
          n.list = 1'b0;
          n.phase = i_cfg.num_ref_l0 > 5'd1 ? T_REF_IDX_0 : T_MVD_GT0_X;
        end
      end
      T_MERGE_IDX_0: begin
        if (!b) begin
          n.merge_idx = '0;
          n.phase = T_PU_EMIT;
        end else if (i_cfg.max_merge == 3'd2) begin
          n.merge_idx = 3'd1;
          n.phase = T_PU_EMIT;
        end else begin
          n.acc = 18'd1;
          n.phase = T_MERGE_IDX_BYP;
        end
      end
      T_MERGE_IDX_BYP: begin
        n.acc = 18'(acc_ones);
        if (unary_stop || acc_ones == 6'(i_cfg.max_merge - 3'd1)) begin
          n.merge_idx = 3'(acc_ones);
          n.phase = T_PU_EMIT;
        end
      end
      T_INTER_DIR_0: begin
        if (b) begin
          n.inter_dir = 2'd3;
          n.list = 1'b0;
          n.phase = i_cfg.num_ref_l0 > 5'd1 ? T_REF_IDX_0 : T_MVD_GT0_X;
        end else begin
          n.phase = T_INTER_DIR_1;
        end
      end
      T_INTER_DIR_1: begin
        n.inter_dir = b ? 2'd2 : 2'd1;
        n.list = b;
        nref = b ? i_cfg.num_ref_l1 : i_cfg.num_ref_l0;
        n.phase = nref > 5'd1 ? T_REF_IDX_0 : T_MVD_GT0_X;
      end
      T_REF_IDX_0, T_REF_IDX_1, T_REF_IDX_BYP: begin
        nref = s.list ? i_cfg.num_ref_l1 : i_cfg.num_ref_l0;
        if (s.phase == T_REF_IDX_BYP) begin
          abs_value = 18'(acc_ones);
        end else begin
          abs_value = s.acc + 18'(b);
        end
        n.acc = abs_value;
        if ((s.phase == T_REF_IDX_BYP ? unary_stop : !b) || abs_value == 18'(nref - 5'd1)) begin
          if (s.list) begin
            n.ref_l1 = REF_IDX_W'(abs_value);
          end else begin
            n.ref_l0 = REF_IDX_W'(abs_value);
          end
          n.acc = '0;
          n.phase = (s.list && i_cfg.mvd_l1_zero && s.inter_dir == 2'd3) ? T_MVP : T_MVD_GT0_X;
        end else begin
          n.phase = s.phase == T_REF_IDX_0 ? T_REF_IDX_1 : T_REF_IDX_BYP;
        end
      end
      T_MVD_GT0_X: begin
        n.mvd_gt0[0] = b;
        n.mvd_gt1 = '0;
        n.phase = T_MVD_GT0_Y;
      end
      T_MVD_GT0_Y: begin
        n.mvd_gt0[1] = b;
        n.mvd_comp = '0;
        if (s.mvd_gt0[0]) begin
          n.phase = T_MVD_GT1_X;
        end else if (b) begin
          n.phase = T_MVD_GT1_Y;
        end else begin
          n.phase = T_MVP;
        end
      end
      T_MVD_GT1_X: begin
        n.mvd_gt1[0] = b;
        n.phase = s.mvd_gt0[1] ? T_MVD_GT1_Y : T_MVD_COMP;
      end
      T_MVD_GT1_Y: begin
        n.mvd_gt1[1] = b;
        n.phase = T_MVD_COMP;
      end
      T_MVD_COMP: begin
        // the sign of x is followed straight by the sign of y when y has no abs_mvd_minus2
        signs = (s.mvd_comp == 2'd0 && s.mvd_gt0[1] && !s.mvd_gt1[1]) ? 2'd2 : 2'd1;
        if (s.mvd_comp == 2'd2) begin
          n.phase = T_MVP;
        end else if (!s.mvd_gt0[s.mvd_comp[0]]) begin
          n.mvd_comp = s.mvd_comp + 2'd1;
        end else if (s.mvd_gt1[s.mvd_comp[0]]) begin
          n.eg_k = 5'd1;
          n.eg_val = '0;
          n.eg_base = 3'd2;
          n.eg_signs = signs;
          n.run_left = 5'd1 + 5'(signs);
          n.eg_ret = T_MVD_SIGN;
          n.phase = T_EG_PREFIX;
        end else begin
          n.run_left = 5'(signs);
          n.phase = T_MVD_SIGN;
        end
      end
      T_EG_PREFIX: begin
        n.eg_val = s.eg_val + 18'(((18'd1 << unary_ones) - 18'd1) << s.eg_k);
        n.eg_k = s.eg_k + 5'(unary_ones);
        // the suffix and the sign bins behind it are one bypass run; run_left follows eg_k plus the signs, so the
        // suffix request needs one add after the bins
        n.run_left = s.run_left + 5'(unary_ones);
        n.acc = '0;
        if (s.eg_k + 5'(unary_ones) > 5'd16) begin
          // the record names the bit after the one that took k past 16, not the end of the answer
          n.phase = T_ERROR;
          n.err_class = ERR_SYNTAX_RANGE;
          n.err_elem = s.eg_ret == T_MVD_SIGN ? SE_MVD : SE_QP_DELTA;
          n.err_back = i_rsp_count - 3'(5'd17 - s.eg_k);
        end else if (unary_stop) begin
          if (s.run_left + 5'(unary_ones) == 5'd0) begin
            n.phase = T_EG_SUM;
          end else begin
            n.phase = T_EG_SUFFIX;
          end
        end
      end
      T_EG_SUFFIX: begin
        suffix_bits = s.run_left > 5'd4 ? 3'd4 : 3'(s.run_left);
        abs_value = (s.acc << suffix_bits) | 18'(i_rsp_value[3:0] & 4'((5'd1 << suffix_bits) - 5'd1));
        n.run_left = s.run_left - 5'(suffix_bits);
        n.acc = abs_value;
        if (s.run_left == 5'(suffix_bits)) begin
          n.phase = T_EG_SUM;
        end
      end
      T_EG_SUM: begin
        // the prefix, suffix and offset are added in a cycle of their own, off the bin path
        abs_value = s.eg_val + (s.acc >> s.eg_signs) + 18'(s.eg_base);
        n.acc = abs_value;
        n.phase = s.eg_ret;
        if (s.eg_ret == T_MVD_SIGN) begin
          sign_first = s.eg_signs == 2'd2 ? s.acc[1] : s.acc[0];
          if (abs_value > 18'd32768 || (abs_value == 18'd32768 && !sign_first)) begin
            // with the sign of y behind it, the sign of x is one bin before the run's end
            n.phase = T_ERROR;
            n.err_class = ERR_SYNTAX_RANGE;
            n.err_elem = SE_MVD;
            n.err_back = s.eg_signs == 2'd2 ? 3'd1 : 3'd0;
          end else begin
            n = put_mvd(n, s.mvd_comp[0], MV_W'(sign_first ? -abs_value : abs_value));
            if (s.eg_signs == 2'd2) begin
              n = put_mvd(n, 1'b1, s.acc[0] ? -16'sd1 : 16'sd1);
            end
            n.mvd_comp = s.mvd_comp + s.eg_signs;
            n.phase = T_MVD_COMP;
          end
        end else begin
          // cu_qp_delta_sign_flag came last in the suffix run
          qpd_limit = s.acc[0] ? qpd_cap : qpd_cap - 8'd1;
          if (abs_value > 18'(qpd_limit)) begin
            n.phase = T_ERROR;
            n.err_class = ERR_SYNTAX_RANGE;
            n.err_elem = SE_QP_DELTA;
          end else begin
            n.qp_delta = s.acc[0] ? -QP_W'(abs_value) : QP_W'(abs_value);
            n.qp_delta_coded = 1'b1;
            n.phase = T_QP_UPDATE;
          end
        end
      end
      T_MVD_SIGN: begin
        // |mvd| is 1 here, and with two bins the first is the sign of x
        if (s.run_left == 5'd2) begin
          n = put_mvd(n, 1'b0, i_rsp_value[1] ? -16'sd1 : 16'sd1);
          n = put_mvd(n, 1'b1, b ? -16'sd1 : 16'sd1);
          n.mvd_comp = s.mvd_comp + 2'd2;
        end else begin
          n = put_mvd(n, s.mvd_comp[0], b ? -16'sd1 : 16'sd1);
          n.mvd_comp = s.mvd_comp + 2'd1;
        end
        n.phase = T_MVD_COMP;
      end
      T_MVP: begin
        if (s.list) begin
          n.mvp_l1 = b;
        end else begin
          n.mvp_l0 = b;
        end
        if (!s.list && s.inter_dir == 2'd3) begin
          n.list = 1'b1;
          n.acc = '0;
          if (i_cfg.num_ref_l1 > 5'd1) begin
            n.phase = T_REF_IDX_0;
          end else begin
            n.phase = i_cfg.mvd_l1_zero ? T_MVP : T_MVD_GT0_X;
          end
        end else begin
          n.phase = T_PU_EMIT;
        end
      end
      T_PU_EMIT: begin
        cu_data.cu_x = s.x;
        cu_data.cu_y = s.y;
        cu_data.log2_cb = s.log2;
        cu_data.pred_mode = s.skip ? PRED_SKIP : PRED_INTER;
        cu_data.part_mode = s.part;
        cu_data.part_idx = s.pu_idx;
        cu_data.pu_x = s.pu_x;
        cu_data.pu_y = s.pu_y;
        cu_data.pu_w = s.pu_w;
        cu_data.pu_h = s.pu_h;
        cu_data.merge_flag = s.merge;
        cu_data.merge_idx = s.merge_idx;
        cu_data.inter_dir = s.merge ? 2'd0 : s.inter_dir;
        cu_data.ref_idx_l0 = s.ref_l0;
        cu_data.ref_idx_l1 = s.ref_l1;
        cu_data.mvd_l0 = s.mvd_l0;
        cu_data.mvd_l1 = s.mvd_l1;
        cu_data.mvp_l0 = s.mvp_l0;
        cu_data.mvp_l1 = s.mvp_l1;
        cu_data.last_in_cu = 3'(s.pu_idx) + 3'd1 == npu;
        if (i_cu_ready) begin
          o_cu_push = 1'b1;
          o_cu.kind = K_DATA;
          o_cu.payload = CU_PAYLOAD_W'(cu_data);
          if (!cu_data.last_in_cu) begin
            n.pu_idx = s.pu_idx + 2'd1;
            n.phase = T_PU_START;
          end else if (s.skip) begin
            n.phase = T_CU_END;
          end else if (s.part == PART_2NX2N && s.merge) begin
            n.phase = T_TT_NODE;
            n.rqt_root = 1'b1;
            n.tt_x = s.x;
            n.tt_y = s.y;
            n.tt_log2 = s.log2;
            n.tt_depth = '0;
            n.max_tt = i_cfg.max_th_inter;
          end else begin
            n.phase = T_RQT_ROOT;
          end
        end else begin
          o_stall = 1'b1;
        end
      end
      T_RQT_ROOT: begin
        n.rqt_root = b;
        n.tt_x = s.x;
        n.tt_y = s.y;
        n.tt_log2 = s.log2;
        n.tt_depth = '0;
        n.max_tt = i_cfg.max_th_inter;
        n.phase = b ? T_TT_NODE : T_CU_END;
      end

      // transform tree
      T_TT_NODE, T_SPLIT_TU, T_CBF_CB, T_CBF_CR: begin
        split_now = s.phase == T_SPLIT_TU ? b : (s.phase == T_TT_NODE ? infer_split : s.tt_split);
        cb_now = s.cbf_cb[s.tt_depth];
        cr_now = s.cbf_cr[s.tt_depth];
        if (s.phase == T_TT_NODE || s.phase == T_SPLIT_TU) begin
          cb_now = s.tt_log2 > 3'd2 ? 1'b0 : parent_cb;
          cr_now = s.tt_log2 > 3'd2 ? 1'b0 : parent_cr;
        end
        if (s.phase == T_CBF_CB) begin
          cb_now = b;
        end
        if (s.phase == T_CBF_CR) begin
          cr_now = b;
        end
        n.tt_split = split_now;
        n.cbf_cb[s.tt_depth] = cb_now;
        n.cbf_cr[s.tt_depth] = cr_now;
        if (s.phase == T_TT_NODE && parse_split) begin
          n.phase = T_SPLIT_TU;
        end else if ((s.phase == T_TT_NODE || s.phase == T_SPLIT_TU) && s.tt_log2 > 3'd2 && parent_cb) begin
          n.phase = T_CBF_CB;
        end else if (s.phase != T_CBF_CR && s.tt_log2 > 3'd2 && parent_cr) begin
          n.phase = T_CBF_CR;
        end else if (split_now) begin
          n.phase = T_TT_NODE;
          n.tt_depth = s.tt_depth + 3'd1;
          n.tt_log2 = s.tt_log2 - 3'd1;
          n.tt_child[s.tt_depth + 3'd1] = 2'd0;
        end else if (s.intra || s.tt_depth != 3'd0 || cb_now || cr_now) begin
          n.phase = T_CBF_LUMA;
        end else begin
          // cbf_luma is inferred to be 1, so the unit is coded
          n.cbf_luma = 1'b1;
          n.cnt = '0;
          n.phase = (i_cfg.qp_delta_enabled && !s.qp_delta_coded) ? T_QPD_PREFIX : T_TU_Y;
        end
      end
      T_CBF_LUMA: begin
        n.cbf_luma = b;
        n.cnt = '0;
        n.phase = T_TU_Y;
        if ((b || s.cbf_cb[s.tt_depth] || s.cbf_cr[s.tt_depth]) && i_cfg.qp_delta_enabled && !s.qp_delta_coded) begin
          n.phase = T_QPD_PREFIX;
        end
      end
      T_QPD_PREFIX: begin
        // the truncated-unary prefix counts in cnt, which keeps the next context off the wide accumulator
        n.acc = 18'(s.cnt);
        if (b && s.cnt == 3'd4) begin
          n.acc = '0;
          n.eg_k = '0;
          n.eg_val = '0;
          n.eg_base = 3'd5;
          n.eg_signs = 2'd1;
          n.run_left = 5'd1;
          n.eg_ret = T_QPD_SIGN;
          n.phase = T_EG_PREFIX;
        end else if (b) begin
          n.cnt = s.cnt + 3'd1;
        end else if (s.cnt == '0) begin
          n.qp_delta = '0;
          n.qp_delta_coded = 1'b1;
          n.phase = T_QP_UPDATE;
        end else begin
          n.phase = T_QPD_SIGN;
        end
      end
      T_QPD_SIGN: begin
        qpd_limit = b ? qpd_cap : qpd_cap - 8'd1;
        if (s.acc > 18'(qpd_limit)) begin
          n.phase = T_ERROR;
          n.err_class = ERR_SYNTAX_RANGE;
          n.err_elem = SE_QP_DELTA;
        end else begin
          n.qp_delta = b ? -QP_W'(s.acc) : QP_W'(s.acc);
          n.qp_delta_coded = 1'b1;
          n.phase = T_QP_UPDATE;
        end
      end
      T_QP_UPDATE: begin
        qp_sum = 9'(s.qp_pred) + 9'(s.qp_delta);
        if (qp_sum < -qp_bd) begin
          qp_sum = qp_sum + 9'sd52 + qp_bd;
        end else if (qp_sum > 9'sd51) begin
          qp_sum = qp_sum - 9'sd52 - qp_bd;
        end
        n.qp_y = QP_W'(qp_sum);
        n.phase = T_QP_CHROMA;
      end
      T_QP_CHROMA: begin
        // one cycle for the component QPs of the new QpY
        n.phase = T_TU_Y;
      end
      T_TU_Y: begin
        tu_header.cmd.comp = COMP_Y;
        tu_header.cmd.x = s.tt_x;
        tu_header.cmd.y = s.tt_y;
        tu_header.cmd.log2_size = s.tt_log2;
        tu_header.cmd.cbf = s.cbf_luma;
        tu_header.cmd.intra = s.intra;
        tu_header.cmd.intra_mode = s.intra ? s.luma_mode[pu_index] : 6'd0;
        tu_header.cmd.qp = s.qp_prime_y;
        tu_header.cmd.transquant_bypass = s.tqb;
        tu_header.cmd.last_in_cu = last_leaf && !chroma_here;
        pred_tu.comp = COMP_Y;
        pred_tu.x = s.tt_x;
        pred_tu.y = s.tt_y;
        pred_tu.log2_size = s.tt_log2;
        pred_tu.intra_mode = tu_header.cmd.intra_mode;
        pred_tu.cbf = s.cbf_luma;
        lf_tu.x = s.tt_x;
        lf_tu.y = s.tt_y;
        lf_tu.log2_size = s.tt_log2;
        lf_tu.cbf_luma = s.cbf_luma;
        if (i_tu_ready && i_pred_ready && i_lf_ready) begin
          o_tu_push = 1'b1;
          o_tu.kind = K_DATA;
          o_tu.beat_kind = TU_HEADER;
          o_tu.payload = TU_PAYLOAD_W'(tu_header);
          o_pred_push = 1'b1;
          o_pred.kind = K_DATA;
          o_pred.beat_kind = PRED_TU;
          o_pred.payload = FRAME_W'(pred_tu);
          o_lf_push = 1'b1;
          o_lf.kind = K_DATA;
          o_lf.beat_kind = LF_TU;
          o_lf.payload = LF_PAYLOAD_W'(lf_tu);
          n.phase = chroma_here ? T_TU_CB : T_TT_NEXT;
          n.acc = '0;
          if (s.cbf_luma) begin
            n.wait_ret = n.phase;
            n.phase = T_RESID_WAIT;
          end
        end else begin
          o_stall = 1'b1;
        end
      end
      T_TU_CB, T_TU_CR: begin
        tu_header.cmd.comp = s.phase == T_TU_CB ? COMP_CB : COMP_CR;
        tu_header.cmd.x = chroma_x;
        tu_header.cmd.y = chroma_y;
        tu_header.cmd.log2_size = chroma_log2;
        tu_header.cmd.cbf = s.phase == T_TU_CB ? s.cbf_cb[s.tt_depth] : s.cbf_cr[s.tt_depth];
        tu_header.cmd.intra = s.intra;
        tu_header.cmd.intra_mode = s.intra ? s.chroma_mode : 6'd0;
        tu_header.cmd.qp = s.phase == T_TU_CB ? s.qp_prime_cb : s.qp_prime_cr;
        tu_header.cmd.transquant_bypass = s.tqb;
        tu_header.cmd.last_in_cu = last_leaf && s.phase == T_TU_CR;
        pred_tu.comp = tu_header.cmd.comp;
        pred_tu.x = chroma_x;
        pred_tu.y = chroma_y;
        pred_tu.log2_size = chroma_log2;
        pred_tu.intra_mode = tu_header.cmd.intra_mode;
        pred_tu.cbf = tu_header.cmd.cbf;
        if (i_tu_ready && i_pred_ready) begin
          o_tu_push = 1'b1;
          o_tu.kind = K_DATA;
          o_tu.beat_kind = TU_HEADER;
          o_tu.payload = TU_PAYLOAD_W'(tu_header);
          o_pred_push = 1'b1;
          o_pred.kind = K_DATA;
          o_pred.beat_kind = PRED_TU;
          o_pred.payload = FRAME_W'(pred_tu);
          n.phase = s.phase == T_TU_CB ? T_TU_CR : T_TT_NEXT;
          if (tu_header.cmd.cbf) begin
            n.wait_ret = n.phase;
            n.phase = T_RESID_WAIT;
          end
        end else begin
          o_stall = 1'b1;
        end
      end
      T_RESID_WAIT: begin
        // once the header has left the output register, nv_resid's busy already counts it
        if (i_tu_empty && !i_resid_busy) begin
          n.phase = s.wait_ret;
        end
      end
      T_TT_NEXT: begin
        if (s.tt_depth == 3'd0) begin
          n.phase = T_CU_END;
        end else if (s.tt_child[s.tt_depth] == 2'd3) begin
          n.tt_depth = s.tt_depth - 3'd1;
          n.tt_log2 = s.tt_log2 + 3'd1;
          n.tt_x = 6'((7'(s.tt_x) >> (s.tt_log2 + 3'd1)) << (s.tt_log2 + 3'd1));
          n.tt_y = 6'((7'(s.tt_y) >> (s.tt_log2 + 3'd1)) << (s.tt_log2 + 3'd1));
        end else begin
          nx = 7'((7'(s.tt_x) >> (s.tt_log2 + 3'd1)) << (s.tt_log2 + 3'd1));
          ny = 7'((7'(s.tt_y) >> (s.tt_log2 + 3'd1)) << (s.tt_log2 + 3'd1));
          if (s.tt_child[s.tt_depth][0] == 1'b0) begin
            nx = nx + block_size(s.tt_log2);
          end
          if (s.tt_child[s.tt_depth] != 2'd0) begin
            ny = ny + block_size(s.tt_log2);
          end
          n.tt_child[s.tt_depth] = s.tt_child[s.tt_depth] + 2'd1;
          n.tt_x = 6'(nx);
          n.tt_y = 6'(ny);
          n.phase = T_TT_NODE;
        end
      end

      default: begin
      end
    endcase

    o_state = n;
  end

endmodule
