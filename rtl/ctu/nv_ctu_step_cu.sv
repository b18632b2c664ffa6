module nv_ctu_step_cu
  import nv_pkg::*;
  import nv_ctu_pkg::*;
(
  input  tree_state_t        i_state,
  input  cu_cfg_t            i_cfg,
  input  nb_cfg_t            i_nb,
  input  logic               i_start,
  input  logic [3:0]         i_rsp_value,
  input  logic [2:0]         i_rsp_count,
  input  logic               i_cu_ready,
  input  logic               i_pred_ready,
  input  logic               i_lf_ready,
  input  logic               i_tu_ready,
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
  logic        at_min_cb;
  logic        node_inside;
  logic [5:0]  cmax6;
  logic [5:0]  acc_ones;
  logic        sao_band;
  sao_comp_t   sao_c;
  logic [8:0]  run_bits;
  logic [3:0]  run_at;
  logic [1:0][5:0] half_x;
  logic [1:0][5:0] half_y;
  logic        pb_row;
  logic        pb_col;
  logic [6:0]  pb_size;
  logic [5:0]  cand_a;
  logic [5:0]  cand_b;
  logic [2:0][5:0] cand;
  logic [2:0][5:0] sorted;
  logic [5:0]  mode;
  logic [5:0]  chroma_pick;
  logic signed [8:0] qp_sum;
  logic signed [QP_W-1:0] qp_pred_now;
  logic signed [8:0] qp_bd;
  logic [6:0]  nx;
  logic [6:0]  ny;
  cu_pu_t      cu_data;
  pred_cu_t    pred_cu;
  pred_tu_t    pred_tu;
  tu_header_t  tu_header;
  lf_cu_t      lf_cu;
  lf_tu_t      lf_tu;

  always_comb begin
    s = i_state;
    n = s;
    b = i_rsp_value[0];
    run_bits = '0;
    run_at = '0;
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
    at_min_cb = s.log2 == i_cfg.log2_min_cb;
    node_inside = (9'(s.x) + 9'(size) <= 9'(i_nb.rem_w)) && (9'(s.y) + 9'(size) <= 9'(i_nb.rem_h));
    // unary counts stay below 32, so six bits keep the late count path short
    acc_ones = s.acc[5:0] + 6'(unary_ones);

    // sao component in work
    sao_c = s.sao_comp == 2'd0 ? s.sao.luma : (s.sao_comp == 2'd1 ? s.sao.cb : s.sao.cr);
    sao_band = sao_c.type_idx == 2'd1;
    cmax6 = sao_cmax(s.sao_comp == 2'd0 ? i_cfg.bit_depth_luma : i_cfg.bit_depth_chroma);

    // intra prediction block and its candidates
    // place and cover of the block come from the state, set in T_PREV_INTRA, to keep them off the mode path
    pb_size = s.intra_split ? half : size;
    half_x = {s.x + 6'(half), s.x};
    half_y = {s.y + 6'(half), s.y};
    pb_row = s.intra_split && s.cnt[1];
    pb_col = s.intra_split && s.cnt[0];
    cand_a = (s.pb_left_edge[pb_col] && !i_nb.avail_left) ? MODE_DC : s.row_mode[s.pb_row_index[pb_row]];
    cand_b = s.pb_top_edge[pb_row] ? MODE_DC : s.col_mode[s.pb_col_index[pb_col]];

    // candModeList of 8.4.2 and its ascending order
    if (cand_a == cand_b) begin
      if (cand_a < 6'd2) begin
        cand = {MODE_VER, MODE_DC, MODE_PLANAR};
      end else begin
        cand[0] = cand_a;
        cand[1] = 6'd2 + ((cand_a + 6'd29) & 6'd31);
        cand[2] = 6'd2 + ((cand_a - 6'd2 + 6'd1) & 6'd31);
      end
    end else begin
      cand[0] = cand_a;
      cand[1] = cand_b;
      if (cand_a != MODE_PLANAR && cand_b != MODE_PLANAR) begin
        cand[2] = MODE_PLANAR;
      end else if (cand_a != MODE_DC && cand_b != MODE_DC) begin
        cand[2] = MODE_DC;
      end else begin
        cand[2] = MODE_VER;
      end
    end
    sorted = cand;
    if (sorted[0] > sorted[1]) begin
      {sorted[0], sorted[1]} = {sorted[1], sorted[0]};
    end
    if (sorted[0] > sorted[2]) begin
      {sorted[0], sorted[2]} = {sorted[2], sorted[0]};
    end
    if (sorted[1] > sorted[2]) begin
      {sorted[1], sorted[2]} = {sorted[2], sorted[1]};
    end


    qp_bd = 9'(6 * (int'(i_cfg.bit_depth_luma) - 8));
    nx = 7'd0;
    ny = 7'd0;
    mode = '0;
    chroma_pick = '0;
    qp_sum = '0;
    qp_pred_now = '0;
    cu_data = '0;
    pred_cu = '0;
    pred_tu = '0;
    tu_header = '0;
    lf_cu = '0;
    lf_tu = '0;

    case (s.phase)
      T_IDLE, T_DONE, T_ERROR: begin
        if (i_start) begin
          n.phase = T_SAO_START;
          n.sao = '0;
          n.err_elem = SE_NONE;
          n.err_back = '0;
          if (i_nb.qp_reset) begin
            n.last_qp = i_cfg.slice_qp;
          end
          for (int i = 0; i < 8; i++) begin
            n.col_depth[i] = i_nb.up_depth_skip[3 * i +: 2];
            n.col_skip[i] = i_nb.up_depth_skip[3 * i + 2];
          end
        end
      end

      // sample adaptive offset syntax
      T_SAO_START: begin
        if (!(i_cfg.sao_luma || i_cfg.sao_chroma)) begin
          n.phase = T_SAO_EMIT;
        end else if (i_nb.avail_left) begin
          n.phase = T_SAO_MERGE_LEFT;
        end else if (i_nb.avail_up) begin
          n.phase = T_SAO_MERGE_UP;
        end else begin
          n.phase = T_SAO_COMP;
          n.sao_comp = 2'd0;
        end
      end
      T_SAO_MERGE_LEFT: begin
        if (b) begin
          n.sao = i_nb.left_sao;
          n.phase = T_SAO_EMIT;
        end else begin
          n.phase = i_nb.avail_up ? T_SAO_MERGE_UP : T_SAO_COMP;
          n.sao_comp = 2'd0;
        end
      end
      T_SAO_MERGE_UP: begin
        if (b) begin
          n.sao = i_nb.up_sao;
          n.phase = T_SAO_EMIT;
        end else begin
          n.phase = T_SAO_COMP;
          n.sao_comp = 2'd0;
        end
      end
      T_SAO_COMP: begin
        n.sao_k = 2'd0;
        n.acc = '0;
        if (s.sao_comp == 2'd3) begin
          n.phase = T_SAO_EMIT;
        end else if (!(s.sao_comp == 2'd0 ? i_cfg.sao_luma : i_cfg.sao_chroma)) begin
          n.sao_comp = s.sao_comp + 2'd1;
        end else if (s.sao_comp == 2'd2) begin
          n.sao.cr.type_idx = s.sao.cb.type_idx;
          n.sao.cr.eo_class = s.sao.cb.eo_class;
          if (s.sao.cb.type_idx == 2'd0) begin
            n.sao_comp = 2'd3;
          end else begin
            n.phase = T_SAO_ABS;
          end
        end else begin
          n.phase = T_SAO_TYPE;
        end
      end
      T_SAO_TYPE: begin
        if (b) begin
          n.phase = T_SAO_TYPE_BYP;
        end else begin
          n.phase = T_SAO_COMP;
          n.sao_comp = s.sao_comp + 2'd1;
        end
      end
      T_SAO_TYPE_BYP: begin
        sao_c.type_idx = b ? 2'd2 : 2'd1;
        n.phase = T_SAO_ABS;
      end
      T_SAO_ABS: begin
        if (unary_stop || acc_ones == cmax6) begin
          case (s.sao_k)
            2'd0: sao_c.offset_0 = 6'(acc_ones);
            2'd1: sao_c.offset_1 = 6'(acc_ones);
            2'd2: sao_c.offset_2 = 6'(acc_ones);
            default: sao_c.offset_3 = 6'(acc_ones);
          endcase
          n.acc = '0;
          n.sao_k = s.sao_k + 2'd1;
          if (s.sao_k == 2'd3) begin
            if (sao_band) begin
              // the signs of the non-zero offsets and the band position form one bypass run of 5 to 9 bins
              n.phase = T_SAO_RUN_FIRST;
            end else begin
              sao_c.offset_2 = -sao_c.offset_2;
              sao_c.offset_3 = -sao_c.offset_3;
              if (s.sao_comp == 2'd2) begin
                n.phase = T_SAO_COMP;
                n.sao_comp = 2'd3;
              end else begin
                n.phase = T_SAO_EO;
              end
            end
          end
        end else begin
          n.acc = 18'(acc_ones);
        end
      end
      T_SAO_RUN_FIRST: begin
        // the length of the rest comes from the stored offsets, so no request waits on the offsets' bins
        n.acc = 18'(i_rsp_value[3:0]);
        n.run_left = 5'd1 + 5'(sao_c.offset_0 != '0) + 5'(sao_c.offset_1 != '0) + 5'(sao_c.offset_2 != '0) +
                     5'(sao_c.offset_3 != '0);
        n.phase = T_SAO_RUN;
      end
      T_SAO_RUN: begin
        run_bits = (s.acc[8:0] << s.req.count[2:0]) | 9'(i_rsp_value[3:0] & 4'((5'd1 << s.req.count[2:0]) - 5'd1));
        n.acc = 18'(run_bits);
        n.run_left = s.run_left - s.req.count;
        if (s.run_left == s.req.count) begin
          // signs first, in offset order, then the band position
          run_at = 4'd4 + 4'(sao_c.offset_0 != '0) + 4'(sao_c.offset_1 != '0) + 4'(sao_c.offset_2 != '0) +
                   4'(sao_c.offset_3 != '0);
          if (sao_c.offset_0 != '0) begin
            sao_c.offset_0 = run_bits[run_at] ? -sao_c.offset_0 : sao_c.offset_0;
            run_at = run_at - 4'd1;
          end
          if (sao_c.offset_1 != '0) begin
            sao_c.offset_1 = run_bits[run_at] ? -sao_c.offset_1 : sao_c.offset_1;
            run_at = run_at - 4'd1;
          end
          if (sao_c.offset_2 != '0) begin
            sao_c.offset_2 = run_bits[run_at] ? -sao_c.offset_2 : sao_c.offset_2;
            run_at = run_at - 4'd1;
          end
          if (sao_c.offset_3 != '0) begin
            sao_c.offset_3 = run_bits[run_at] ? -sao_c.offset_3 : sao_c.offset_3;
          end
          sao_c.band_position = run_bits[4:0];
          n.phase = T_SAO_COMP;
          n.sao_comp = s.sao_comp + 2'd1;
        end
      end
      T_SAO_EO: begin
        sao_c.eo_class = i_rsp_value[1:0];
        n.phase = T_SAO_COMP;
        n.sao_comp = s.sao_comp + 2'd1;
      end
      T_SAO_EMIT: begin
        if (i_lf_ready) begin
          o_lf_push = 1'b1;
          o_lf.kind = K_DATA;
          o_lf.beat_kind = LF_SAO;
          o_lf.payload = LF_PAYLOAD_W'(s.sao);
          n.phase = T_CQT_NODE;
          n.x = '0;
          n.y = '0;
          n.log2 = i_cfg.log2_ctb;
          n.depth = '0;
        end else begin
          o_stall = 1'b1;
        end
      end

      // coding quad tree
      T_CQT_NODE: begin
        if (s.log2 >= i_cfg.log2_min_qg) begin
          n.qg_new = 1'b1;
          n.qp_delta_coded = 1'b0;
          n.qp_delta = '0;
        end
        if (node_inside && s.log2 > i_cfg.log2_min_cb) begin
          n.phase = T_SPLIT_CU;
        end else if (s.log2 > i_cfg.log2_min_cb) begin
          n.depth = s.depth + 2'd1;
          n.log2 = s.log2 - 3'd1;
          n.cqt_child[s.depth + 2'd1] = 2'd0;
        end else begin
          n.phase = T_CU_START;
        end
      end
      T_SPLIT_CU: begin
        if (b) begin
          n.phase = T_CQT_NODE;
          n.depth = s.depth + 2'd1;
          n.log2 = s.log2 - 3'd1;
          n.cqt_child[s.depth + 2'd1] = 2'd0;
        end else begin
          n.phase = T_CU_START;
        end
      end
      T_CQT_NEXT: begin
        if (s.depth == 2'd0) begin
          n.phase = T_DONE;
        end else if (s.cqt_child[s.depth] == 2'd3) begin
          n.depth = s.depth - 2'd1;
          n.log2 = s.log2 + 3'd1;
          n.x = 6'((7'(s.x) >> (s.log2 + 3'd1)) << (s.log2 + 3'd1));
          n.y = 6'((7'(s.y) >> (s.log2 + 3'd1)) << (s.log2 + 3'd1));
        end else begin
          nx = 7'((7'(s.x) >> (s.log2 + 3'd1)) << (s.log2 + 3'd1));
          ny = 7'((7'(s.y) >> (s.log2 + 3'd1)) << (s.log2 + 3'd1));
          if (s.cqt_child[s.depth][0] == 1'b0) begin
            nx = nx + size;
          end
          if (s.cqt_child[s.depth] != 2'd0) begin
            ny = ny + size;
          end
          n.cqt_child[s.depth] = s.cqt_child[s.depth] + 2'd1;
          n.x = 6'(nx);
          n.y = 6'(ny);
          if (9'(nx) < 9'(i_nb.rem_w) && 9'(ny) < 9'(i_nb.rem_h)) begin
            n.phase = T_CQT_NODE;
          end
        end
      end

      // coding unit
      T_CU_START: begin
        n.tqb = 1'b0;
        n.skip = 1'b0;
        n.pcm = 1'b0;
        n.intra = i_cfg.slice_type == SLICE_I;
        n.part = PART_2NX2N;
        n.intra_split = 1'b0;
        n.merge = 1'b0;
        n.prev_flag = '0;
        n.luma_mode = {4{MODE_DC}};
        n.chroma_mode = MODE_DC;
        n.pu_idx = '0;
        n.cnt = '0;
        // qPY_PRED of a new quantization group, then QpY with the group's current CuQpDeltaVal
        qp_pred_now = s.qp_pred;
        if (s.qg_new) begin
          n.qg_new = 1'b0;
          qp_sum = 9'(s.x == 6'd0 ? s.last_qp : s.row_qp[s.y[5:3]]) +
                   9'(s.y == 6'd0 ? s.last_qp : s.col_qp[s.x[5:3]]) + 9'sd1;
          qp_pred_now = QP_W'(qp_sum >>> 1);
        end
        n.qp_pred = qp_pred_now;
        qp_sum = 9'(qp_pred_now) + 9'(s.qp_delta);
        if (qp_sum < -qp_bd) begin
          qp_sum = qp_sum + 9'sd52 + qp_bd;
        end else if (qp_sum > 9'sd51) begin
          qp_sum = qp_sum - 9'sd52 - qp_bd;
        end
        n.qp_y = QP_W'(qp_sum);
        if (i_cfg.tqb_enabled) begin
          n.phase = T_CU_TQB;
        end else if (i_cfg.slice_type != SLICE_I) begin
          n.phase = T_CU_SKIP;
        end else begin
          n.phase = at_min_cb ? T_PART_0 : T_PREV_INTRA;
          if (!at_min_cb && i_cfg.pcm_enabled && s.log2 >= i_cfg.log2_min_pcm && s.log2 <= i_cfg.log2_max_pcm) begin
            n.phase = T_PCM_FLAG;
          end
        end
      end
      T_CU_TQB: begin
        n.tqb = b;
        if (i_cfg.slice_type != SLICE_I) begin
          n.phase = T_CU_SKIP;
        end else begin
          n.phase = at_min_cb ? T_PART_0 : T_PREV_INTRA;
          if (!at_min_cb && i_cfg.pcm_enabled && s.log2 >= i_cfg.log2_min_pcm && s.log2 <= i_cfg.log2_max_pcm) begin
            n.phase = T_PCM_FLAG;
          end
        end
      end
      T_CU_SKIP: begin
        if (b) begin
          n.skip = 1'b1;
          n.merge = 1'b1;
          n.phase = T_CU_EMIT;
        end else begin
          n.phase = T_PRED_MODE;
        end
      end
      T_PRED_MODE: begin
        n.intra = b;
        if (!b || at_min_cb) begin
          n.phase = T_PART_0;
        end else begin
          n.phase = T_PREV_INTRA;
          if (i_cfg.pcm_enabled && s.log2 >= i_cfg.log2_min_pcm && s.log2 <= i_cfg.log2_max_pcm) begin
            n.phase = T_PCM_FLAG;
          end
        end
      end
      T_PART_0: begin
        if (b) begin
          n.part = PART_2NX2N;
          if (s.intra) begin
            n.phase = T_PREV_INTRA;
            if (i_cfg.pcm_enabled && s.log2 >= i_cfg.log2_min_pcm && s.log2 <= i_cfg.log2_max_pcm) begin
              n.phase = T_PCM_FLAG;
            end
          end else begin
            n.phase = T_CU_EMIT;
          end
        end else if (s.intra) begin
          n.part = PART_NXN;
          n.intra_split = 1'b1;
          n.phase = T_PREV_INTRA;
        end else begin
          n.phase = T_PART_1;
        end
      end
      T_PART_1: begin
        n.cnt[0] = b;
        if (b) begin
          if (at_min_cb || !i_cfg.amp_enabled) begin
            n.part = PART_2NXN;
            n.phase = T_CU_EMIT;
          end else begin
            n.phase = T_PART_AMP;
          end
        end else if (at_min_cb) begin
          if (s.log2 == 3'd3) begin
            n.part = PART_NX2N;
            n.phase = T_CU_EMIT;
          end else begin
            n.phase = T_PART_2;
          end
        end else if (!i_cfg.amp_enabled) begin
          n.part = PART_NX2N;
          n.phase = T_CU_EMIT;
        end else begin
          n.phase = T_PART_AMP;
        end
      end
      T_PART_2: begin
        n.part = b ? PART_NX2N : PART_NXN;
        n.phase = T_CU_EMIT;
      end
      T_PART_AMP: begin
        if (b) begin
          n.part = s.cnt[0] ? PART_2NXN : PART_NX2N;
          n.phase = T_CU_EMIT;
        end else begin
          n.phase = T_PART_AMP_BYP;
        end
      end
      T_PART_AMP_BYP: begin
        if (s.cnt[0]) begin
          n.part = b ? PART_2NXND : PART_2NXNU;
        end else begin
          n.part = b ? PART_NRX2N : PART_NLX2N;
        end
        n.cnt = '0;
        n.phase = T_CU_EMIT;
      end

      // pcm
      T_PCM_FLAG: begin
        if (b) begin
          n.pcm = 1'b1;
          n.phase = T_PCM_ALIGN;
        end else begin
          n.phase = T_PREV_INTRA;
        end
      end
      T_PCM_ALIGN: begin
        n.phase = T_CU_EMIT;
        n.cnt = '0;
      end
      T_PCM_EMIT: begin
        tu_header.cmd.comp = comp_e'(s.cnt[1:0]);
        tu_header.cmd.x = s.x;
        tu_header.cmd.y = s.y;
        tu_header.cmd.log2_size = s.cnt == 3'd0 ? s.log2 : s.log2 - 3'd1;
        tu_header.cmd.intra = 1'b1;
        tu_header.cmd.intra_mode = MODE_DC;
        tu_header.cmd.qp = s.cnt == 3'd0 ? s.qp_prime_y : (s.cnt == 3'd1 ? s.qp_prime_cb : s.qp_prime_cr);
        tu_header.cmd.transquant_bypass = s.tqb;
        tu_header.cmd.pcm = 1'b1;
        tu_header.cmd.last_in_cu = s.cnt == 3'd2;
        pred_tu.comp = comp_e'(s.cnt[1:0]);
        pred_tu.x = s.x;
        pred_tu.y = s.y;
        pred_tu.log2_size = tu_header.cmd.log2_size;
        pred_tu.intra_mode = MODE_DC;
        lf_tu.x = s.x;
        lf_tu.y = s.y;
        lf_tu.log2_size = s.log2;
        if (i_tu_ready && i_pred_ready && (s.cnt != 3'd0 || i_lf_ready)) begin
          o_tu_push = 1'b1;
          o_tu.kind = K_DATA;
          o_tu.beat_kind = TU_HEADER;
          o_tu.payload = TU_PAYLOAD_W'(tu_header);
          o_pred_push = 1'b1;
          o_pred.kind = K_DATA;
          o_pred.beat_kind = PRED_TU;
          o_pred.payload = FRAME_W'(pred_tu);
          if (s.cnt == 3'd0) begin
            o_lf_push = 1'b1;
            o_lf.kind = K_DATA;
            o_lf.beat_kind = LF_TU;
            o_lf.payload = LF_PAYLOAD_W'(lf_tu);
          end
          n.phase = T_RESID_WAIT;
          n.wait_ret = s.cnt == 3'd2 ? T_PCM_INIT : T_PCM_EMIT;
          n.cnt = s.cnt + 3'd1;
        end else begin
          o_stall = 1'b1;
        end
      end
      T_PCM_INIT: begin
        n.phase = T_CU_END;
      end

      // intra luma and chroma modes
      T_PREV_INTRA: begin
        n.prev_flag[s.cnt[1:0]] = b;
        for (int k = 0; k < 2; k++) begin
          n.pb_row_cover[k] = cover4(half_y[k], pb_size);
          n.pb_col_cover[k] = cover4(half_x[k], pb_size);
          n.pb_row_index[k] = half_y[k][5:2];
          n.pb_col_index[k] = half_x[k][5:2];
          n.pb_top_edge[k] = half_y[k] == 6'd0;
          n.pb_left_edge[k] = half_x[k] == 6'd0;
        end
        if (s.cnt + 3'd1 == (s.intra_split ? 3'd4 : 3'd1)) begin
          n.cnt = '0;
          n.phase = (s.intra_split ? s.prev_flag[0] : b) ? T_MPM_IDX : T_REM_HI;
        end else begin
          n.cnt = s.cnt + 3'd1;
        end
      end
      // the mode is derived in the cycle of its last bin, from candidates formed from registers
      T_MPM_IDX, T_REM_LO: begin
        if (s.phase == T_MPM_IDX) begin
          mode = i_rsp_count == 3'd1 ? cand[0] : (i_rsp_value[0] ? cand[2] : cand[1]);
        end else begin
          mode = {1'b0, s.acc[3:0], b};
          if (mode >= s.rem_sorted[0]) begin
            mode = mode + 6'd1;
          end
          if (mode >= s.rem_sorted[1]) begin
            mode = mode + 6'd1;
          end
          if (mode >= s.rem_sorted[2]) begin
            mode = mode + 6'd1;
          end
        end
        n.luma_mode[s.cnt[1:0]] = mode;
        for (int i = 0; i < 16; i++) begin
          if (s.pb_row_cover[pb_row][i]) begin
            n.row_mode[i] = mode;
          end
          if (s.pb_col_cover[pb_col][i]) begin
            n.col_mode[i] = mode;
          end
        end
        if (s.cnt + 3'd1 == (s.intra_split ? 3'd4 : 3'd1)) begin
          n.cnt = '0;
          n.phase = T_CHROMA_0;
        end else begin
          n.cnt = s.cnt + 3'd1;
          n.phase = s.prev_flag[s.cnt[1:0] + 2'd1] ? T_MPM_IDX : T_REM_HI;
        end
      end
      // the candidates are sorted here, a cycle ahead of the mode they adjust
      T_REM_HI: begin
        n.acc = 18'(i_rsp_value[3:0]);
        n.rem_sorted = sorted;
        n.phase = T_REM_LO;
      end
      T_CHROMA_0: begin
        if (b) begin
          n.phase = T_CHROMA_1;
        end else begin
          n.chroma_mode = s.luma_mode[0];
          n.phase = T_CU_EMIT;
        end
      end
      T_CHROMA_1: begin
        case (i_rsp_value[1:0])
          2'd0: chroma_pick = MODE_PLANAR;
          2'd1: chroma_pick = MODE_VER;
          2'd2: chroma_pick = MODE_HOR;
          default: chroma_pick = MODE_DC;
        endcase
        n.chroma_mode = chroma_pick == s.luma_mode[0] ? MODE_DIAG : chroma_pick;
        n.phase = T_CU_EMIT;
      end

      // prediction record of the coding unit
      T_CU_EMIT: begin
        pred_cu.x = s.x;
        pred_cu.y = s.y;
        pred_cu.log2_size = s.log2;
        pred_cu.pred_mode = s.pcm ? PRED_PCM : (s.intra ? PRED_INTRA : (s.skip ? PRED_SKIP : PRED_INTER));
        pred_cu.part_mode = s.part;
        pred_cu.transquant_bypass = s.tqb;
        pred_cu.luma_mode_0 = s.luma_mode[0];
        pred_cu.luma_mode_1 = s.luma_mode[1];
        pred_cu.luma_mode_2 = s.luma_mode[2];
        pred_cu.luma_mode_3 = s.luma_mode[3];
        pred_cu.chroma_mode = s.chroma_mode;
        cu_data.cu_x = s.x;
        cu_data.cu_y = s.y;
        cu_data.log2_cb = s.log2;
        cu_data.pred_mode = pred_cu.pred_mode;
        cu_data.part_mode = s.part;
        cu_data.pu_x = s.x;
        cu_data.pu_y = s.y;
        cu_data.pu_w = size;
        cu_data.pu_h = size;
        cu_data.last_in_cu = 1'b1;
        if (i_pred_ready && (!s.intra || i_cu_ready)) begin
          o_pred_push = 1'b1;
          o_pred.kind = K_DATA;
          o_pred.beat_kind = PRED_CU;
          o_pred.payload = FRAME_W'(pred_cu);
          if (s.intra) begin
            o_cu_push = 1'b1;
            o_cu.kind = K_DATA;
            o_cu.payload = CU_PAYLOAD_W'(cu_data);
          end
          n.cnt = '0;
          n.pu_idx = '0;
          if (s.pcm) begin
            n.phase = T_PCM_EMIT;
          end else if (s.intra) begin
            n.phase = T_TT_NODE;
            n.rqt_root = 1'b1;
            n.tt_x = s.x;
            n.tt_y = s.y;
            n.tt_log2 = s.log2;
            n.tt_depth = '0;
            n.max_tt = i_cfg.max_th_intra + 3'(s.intra_split);
          end else begin
            n.phase = T_PU_START;
          end
        end else begin
          o_stall = 1'b1;
        end
      end

      // end of the coding unit
      T_CU_END: begin
        lf_cu.x = s.x;
        lf_cu.y = s.y;
        lf_cu.log2_size = s.log2;
        lf_cu.qp_y = s.qp_y;
        lf_cu.intra = s.intra;
        lf_cu.pcm = s.pcm;
        lf_cu.transquant_bypass = s.tqb;
        if (i_lf_ready) begin
          o_lf_push = 1'b1;
          o_lf.kind = K_DATA;
          o_lf.beat_kind = LF_CU;
          o_lf.payload = LF_PAYLOAD_W'(lf_cu);
          for (int i = 0; i < 8; i++) begin
            if (cover8(s.y, size)[i]) begin
              n.row_depth[i] = s.depth;
              n.row_skip[i] = s.skip;
              n.row_qp[i] = s.qp_y;
            end
            if (cover8(s.x, size)[i]) begin
              n.col_depth[i] = s.depth;
              n.col_skip[i] = s.skip;
              n.col_qp[i] = s.qp_y;
            end
          end
          if (!s.intra || s.pcm) begin
            for (int i = 0; i < 16; i++) begin
              if (cover4(s.y, size)[i]) begin
                n.row_mode[i] = MODE_DC;
              end
              if (cover4(s.x, size)[i]) begin
                n.col_mode[i] = MODE_DC;
              end
            end
          end
          n.last_qp = s.qp_y;
          n.phase = T_CQT_NEXT;
        end else begin
          o_stall = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // write back the sao component in work
    if (s.phase inside {T_SAO_TYPE_BYP, T_SAO_ABS, T_SAO_RUN, T_SAO_EO}) begin
      case (s.sao_comp)
        2'd0: n.sao.luma = sao_c;
        2'd1: n.sao.cb = sao_c;
        default: n.sao.cr = sao_c;
      endcase
    end

    o_state = n;
  end

endmodule
