  // slice segment opening: concealment query, then context and engine initialization
  function automatic void seg_open(int next_ts, int conceal, bin_op_e ctx_op, int escaped);
    expect_query(next_ts, 0, conceal, 0);
    b_op(ctx_op, "context initialization");
    b_op(BIN_INIT_ENGINE, "engine initialization", escaped);
  endfunction

  function automatic void seg_close();
    b_term(1, "end_of_slice_segment_flag");
    b_op(BIN_SAVE_DEP, "dependent-slice store");
    b_op(BIN_FINISH, "slice trailing bits");
  endfunction

  function automatic void pic_close(int next_ts, int conceal);
    expect_query(next_ts, 1, conceal, 0);
    send_pic_end();
    e_all(K_PIC_END, '0, "K_PIC_END");
  endfunction

  function automatic void skip_cu_expect(int x, int y, int log2, int depth, int merge_idx, int skip_inc, int qp);
    cu_pu_t c;
    int modes[4] = '{1, 1, 1, 1};
    if (pic.transquant_bypass_enabled) begin
      b_reg(CTX_TRANSQUANT_BYPASS, cur_tqb, "cu_transquant_bypass_flag");
    end
    b_reg(CTX_SKIP + skip_inc, 1, $sformatf("cu_skip_flag (%0d,%0d)", x, y));
    if (merge_idx == 0) begin
      b_reg(CTX_MERGE_IDX, 0, "merge_idx");
    end else begin
      b_reg(CTX_MERGE_IDX, 1, "merge_idx");
      b_unary(3, merge_idx < 4 ? merge_idx : 3, merge_idx < 4 ? ((1 << (merge_idx - 1)) - 1) << 1 : 7, "merge_idx suffix");
    end
    pred_cu_expect(x, y, log2, PRED_SKIP, PART_2NX2N, modes, 1);
    c = '0;
    c.cu_x = 6'(x);
    c.cu_y = 6'(y);
    c.log2_cb = 3'(log2);
    c.pred_mode = PRED_SKIP;
    c.part_mode = PART_2NX2N;
    c.pu_x = 6'(x);
    c.pu_y = 6'(y);
    c.pu_w = 7'(1 << log2);
    c.pu_h = 7'(1 << log2);
    c.merge_flag = 1'b1;
    c.merge_idx = 3'(merge_idx);
    c.last_in_cu = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), $sformatf("skip PU (%0d,%0d)", x, y));
    lf_cu_expect(x, y, log2, qp, 0);
    cu_done(x, y, log2, depth, 1, 0, qp);
  endfunction

  function automatic cu_pu_t inter_pu(int x, int y, int log2, part_mode_e part, int idx, int px, int py, int pw, int ph,
                                      bit last);
    cu_pu_t c;
    c = '0;
    c.cu_x = 6'(x);
    c.cu_y = 6'(y);
    c.log2_cb = 3'(log2);
    c.pred_mode = PRED_INTER;
    c.part_mode = part;
    c.part_idx = 2'(idx);
    c.pu_x = 6'(px);
    c.pu_y = 6'(py);
    c.pu_w = 7'(pw);
    c.pu_h = 7'(ph);
    c.last_in_cu = last;
    return c;
  endfunction

  task automatic test_intra_split();
    int serial = 0;
    mk_pic(64, 64);
    mk_slice(SLICE_I, 0, 1, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    // hand-worked start of the CTU: root, 32x32 and 16x16 splits have no neighbours
    if (split_ctx(0, 0, 0) != CTX_SPLIT_CU || split_ctx(0, 0, 1) != CTX_SPLIT_CU) begin
      fail("neighbour model: split context at the picture corner");
    end
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 3, serial);
    // hand-worked modes: first CU mpm_idx 0 of {planar, DC, vertical}, second CU left vertical... see model checks
    if (mode_map[0][0] != 0) fail($sformatf("neighbour model: first CU mode %0d, expected planar", mode_map[0][0]));
    seg_close();
    pic_close(1, 0);
  endtask

  task automatic test_edge_split();
    int serial = 0;
    int ts = 0;
    mk_pic(200, 120);
    mk_slice(SLICE_I, 0, 8, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    for (int cy = 0; cy < 2; cy++) begin
      for (int cx = 0; cx < 4; cx++) begin
        intra_ctu(ts, cx, cy, cx > 0, cy > 0, cx > 0 && cy > 0, cy > 0 && cx < 3, ts == 0, 5, serial);
        if (ts < 7) begin
          b_term(0, "end_of_slice_segment_flag");
        end
        ts++;
      end
    end
    seg_close();
    pic_close(8, 0);
  endtask

  task automatic test_inter();
    int modes[4] = '{1, 1, 1, 1};
    cu_pu_t c;
    mk_pic(64, 64);
    pic.amp_enabled = 1'b1;
    mk_slice(SLICE_B, 0, 1, 30);
    slc.num_ref_idx_l1 = 5'd2;
    cur_qp = 30;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 1, "split_cu_flag root");

    // skip CU, merge_idx 2
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,0)");
    skip_cu_expect(0, 0, 5, 1, 2, 0, 30);

    // AMP 2NxnU: merge PU on top, AMVP PU from list 1 below
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (32,0)");
    b_reg(CTX_SKIP + 1, 0, "cu_skip_flag (32,0)");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 0, "part_mode bin 0");
    b_reg(CTX_PART_MODE + 1, 1, "part_mode bin 1");
    b_reg(CTX_PART_MODE + 3, 0, "part_mode bin 2");
    b_byp(1, 0, "part_mode bin 3");
    pred_cu_expect(32, 0, 5, PRED_INTER, PART_2NXNU, modes, 1);
    b_reg(CTX_MERGE_FLAG, 1, "merge_flag PU 0");
    b_reg(CTX_MERGE_IDX, 0, "merge_idx PU 0");
    c = inter_pu(32, 0, 5, PART_2NXNU, 0, 32, 0, 32, 8, 0);
    c.merge_flag = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "AMP PU 0");
    b_reg(CTX_MERGE_FLAG, 0, "merge_flag PU 1");
    b_reg(CTX_INTER_PRED_IDC + 1, 0, "inter_pred_idc bin 0");
    b_reg(CTX_INTER_PRED_IDC + 4, 1, "inter_pred_idc bin 1");
    b_reg(CTX_REF_IDX, 1, "ref_idx_l1");
    b_reg(CTX_MVD_GT0, 1, "abs_mvd_greater0_flag x");
    b_reg(CTX_MVD_GT0, 1, "abs_mvd_greater0_flag y");
    b_reg(CTX_MVD_GT1, 1, "abs_mvd_greater1_flag x");
    b_reg(CTX_MVD_GT1, 0, "abs_mvd_greater1_flag y");
    // abs_mvd_minus2 = 3 as EG1: prefix 10, suffix 01
    b_unary(4, 2, 2, "abs_mvd_minus2 prefix");
    // the suffix and both signs are one bypass run
    b_byp(4, 'b0110, "abs_mvd_minus2 suffix, mvd_sign_flag x and y");
    b_reg(CTX_MVP_FLAG, 1, "mvp_l1_flag");
    c = inter_pu(32, 0, 5, PART_2NXNU, 1, 32, 8, 32, 24, 1);
    c.inter_dir = 2'd2;
    c.ref_idx_l1 = 4'd1;
    c.mvd_l1.x = -16'sd5;
    c.mvd_l1.y = 16'sd1;
    c.mvp_l1 = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "AMP PU 1");
    b_reg(CTX_RQT_ROOT_CBF, 0, "rqt_root_cbf");
    lf_cu_expect(32, 0, 5, 30, 0);
    cu_done(32, 0, 5, 1, 0, 0, 30);

    // two skip CUs below
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,32)");
    skip_cu_expect(0, 32, 5, 1, 0, 1, 30);
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (32,32)");
    skip_cu_expect(32, 32, 5, 1, 0, 1, 30);
    e_all(K_CTU_END, '0, "K_CTU_END");
    seg_close();
    pic_close(1, 0);
  endtask

  task automatic test_qp_delta(int bit_depth);
    int modes[4] = '{1, 1, 1, 1};
    cu_pu_t c;
    int bd = 6 * (bit_depth - 8);
    mk_pic(64, 64);
    pic.bit_depth_luma = 4'(bit_depth);
    pic.bit_depth_chroma = 4'(bit_depth);
    pic.cu_qp_delta_enabled = 1'b1;
    pic.diff_cu_qp_delta_depth = 3'd1;
    mk_slice(SLICE_P, 0, 1, 30);
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 1, "split_cu_flag root");
    b_reg(CTX_SPLIT_CU, 1, "split_cu_flag (0,0) 32");

    // quantization group (0,0): a skipped CU ahead of the delta keeps the predicted QP
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,0) 16");
    skip_cu_expect(0, 0, 4, 2, 0, 0, 30);
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (16,0) 16");
    b_reg(CTX_SKIP + 1, 0, "cu_skip_flag (16,0)");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(16, 0, 4, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 1, "merge_flag");
    b_reg(CTX_MERGE_IDX, 0, "merge_idx");
    c = inter_pu(16, 0, 4, PART_2NX2N, 0, 16, 0, 16, 16, 1);
    c.merge_flag = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "merge PU (16,0)");
    b_reg(CTX_SPLIT_TRANSFORM + 1, 0, "split_transform_flag");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cb");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cr");
    b_reg(CTX_CU_QP_DELTA, 1, "cu_qp_delta_abs bin 0");
    b_reg(CTX_CU_QP_DELTA + 1, 1, "cu_qp_delta_abs bin 1");
    b_reg(CTX_CU_QP_DELTA + 1, 1, "cu_qp_delta_abs bin 2");
    b_reg(CTX_CU_QP_DELTA + 1, 0, "cu_qp_delta_abs bin 3");
    b_byp(1, 0, "cu_qp_delta_sign_flag");
    tu_expect(0, 16, 0, 4, 1, 0, 0, 33 + bd, 0);
    tu_expect(1, 16, 0, 3, 0, 0, 0, chroma_qp(33, 0) + bd, 0);
    tu_expect(2, 16, 0, 3, 0, 0, 0, chroma_qp(33, 0) + bd, 1);
    lf_cu_expect(16, 0, 4, 33, 0);
    cu_done(16, 0, 4, 2, 0, 0, 33);
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,16) 16");
    skip_cu_expect(0, 16, 4, 2, 0, 1, 33);
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (16,16) 16");
    skip_cu_expect(16, 16, 4, 2, 0, 1, 33);

    // quantization group (32,0): predicted from the left CU and the previous group
    b_reg(CTX_SPLIT_CU + 1, 0, "split_cu_flag (32,0) 32");
    skip_cu_expect(32, 0, 5, 1, 0, 0, 33);

    // quantization group (0,32): delta -5 through the EG0 suffix
    b_reg(CTX_SPLIT_CU + 1, 0, "split_cu_flag (0,32) 32");
    b_reg(CTX_SKIP + 1, 0, "cu_skip_flag (0,32)");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(0, 32, 5, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 0, "merge_flag");
    b_reg(CTX_MVD_GT0, 0, "abs_mvd_greater0_flag x");
    b_reg(CTX_MVD_GT0, 0, "abs_mvd_greater0_flag y");
    b_reg(CTX_MVP_FLAG, 0, "mvp_l0_flag");
    c = inter_pu(0, 32, 5, PART_2NX2N, 0, 0, 32, 32, 32, 1);
    c.inter_dir = 2'd1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "AMVP PU (0,32)");
    b_reg(CTX_RQT_ROOT_CBF, 1, "rqt_root_cbf");
    b_reg(CTX_SPLIT_TRANSFORM, 0, "split_transform_flag");
    b_reg(CTX_CBF_CHROMA, 1, "cbf_cb");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cr");
    b_reg(CTX_CBF_LUMA + 1, 0, "cbf_luma");
    b_reg(CTX_CU_QP_DELTA, 1, "cu_qp_delta_abs bin 0");
    for (int i = 1; i < 5; i++) begin
      b_reg(CTX_CU_QP_DELTA + 1, 1, "cu_qp_delta_abs prefix");
    end
    b_unary(4, 1, 0, "cu_qp_delta_abs EG0 prefix");
    b_byp(1, 1, "cu_qp_delta_sign_flag");
    tu_expect(0, 0, 32, 5, 0, 0, 0, 28 + bd, 0);
    tu_expect(1, 0, 32, 4, 1, 0, 0, chroma_qp(28, 0) + bd, 0);
    tu_expect(2, 0, 32, 4, 0, 0, 0, chroma_qp(28, 0) + bd, 1);
    lf_cu_expect(0, 32, 5, 28, 0);
    cu_done(0, 32, 5, 1, 0, 0, 28);

    // quantization group (32,32): (28 + 33 + 1) >> 1
    // and delta -7 from an EG0 suffix of one bin, which shares its request with the sign
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (32,32) 32");
    b_reg(CTX_SKIP + 1, 0, "cu_skip_flag (32,32)");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(32, 32, 5, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 1, "merge_flag");
    b_reg(CTX_MERGE_IDX, 0, "merge_idx");
    c = inter_pu(32, 32, 5, PART_2NX2N, 0, 32, 32, 32, 32, 1);
    c.merge_flag = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "merge PU (32,32)");
    b_reg(CTX_SPLIT_TRANSFORM, 0, "split_transform_flag");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cb");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cr");
    b_reg(CTX_CU_QP_DELTA, 1, "cu_qp_delta_abs bin 0");
    for (int i = 1; i < 5; i++) begin
      b_reg(CTX_CU_QP_DELTA + 1, 1, "cu_qp_delta_abs prefix");
    end
    b_unary(4, 2, 'b10, "cu_qp_delta_abs EG0 prefix 10");
    b_byp(2, 'b11, "cu_qp_delta_abs EG0 suffix 1, cu_qp_delta_sign_flag 1");
    tu_expect(0, 32, 32, 5, 1, 0, 0, 24 + bd, 0);
    tu_expect(1, 32, 32, 4, 0, 0, 0, chroma_qp(24, 0) + bd, 0);
    tu_expect(2, 32, 32, 4, 0, 0, 0, chroma_qp(24, 0) + bd, 1);
    lf_cu_expect(32, 32, 5, 24, 0);
    cu_done(32, 32, 5, 1, 0, 0, 24);
    e_all(K_CTU_END, '0, "K_CTU_END");
    seg_close();
    pic_close(1, 0);
  endtask

  task automatic test_pcm();
    int serial = 0;
    int modes[4] = '{1, 1, 1, 1};
    bit prev[4] = '{1, 1, 1, 1};
    int idx[4] = '{2, 0, 0, 0};
    mk_pic(64, 64);
    pic.pcm_enabled = 1'b1;
    pic.log2_min_pcm = 3'd3;
    pic.log2_max_pcm = 3'd5;
    pic.pcm_bit_depth_luma = 4'd8;
    pic.pcm_bit_depth_chroma = 4'd8;
    mk_slice(SLICE_I, 0, 1, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 1, "split_cu_flag root");
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,0)");
    b_term(1, "pcm_flag");
    b_op(BIN_ALIGN, "pcm_alignment_zero_bit");
    pred_cu_expect(0, 0, 5, PRED_PCM, PART_2NX2N, modes, 1);
    cu_intra_record(0, 0, 5, PRED_PCM, PART_2NX2N);
    tu_expect(0, 0, 0, 5, 0, 1, 1, 26, 0, 1);
    tu_expect(1, 0, 0, 4, 0, 1, 1, 26, 0, 1);
    tu_expect(2, 0, 0, 4, 0, 1, 1, 26, 1, 1);
    b_op(BIN_INIT_ENGINE, "engine initialization after PCM samples");
    lf_cu_expect(0, 0, 5, 26, 1, 1);
    cu_done(0, 0, 5, 1, 0, 0, 26);
    // the PCM CU counts as DC for the most probable modes of its right neighbour
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (32,0)");
    intra_cu(32, 0, 5, 1, 0, prev, idx, 4);
    if (mode_map[8][0] != 26) fail($sformatf("neighbour model: CU right of PCM has mode %0d, expected 26", mode_map[8][0]));
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,32)");
    idx[0] = 1;
    intra_cu(0, 32, 5, 1, 0, prev, idx, 1);
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (32,32)");
    prev[0] = 0;
    idx[0] = 17;
    intra_cu(32, 32, 5, 1, 0, prev, idx, 0);
    e_all(K_CTU_END, '0, "K_CTU_END");
    seg_close();
    pic_close(1, 0);
  endtask

  // WPP: substreams checked against the entry points; a one-CTU-wide picture reinitializes each row
  task automatic test_wpp(int width, int height);
    int serial = 0;
    int ts = 0;
    int wc;
    int hc;
    int start;
    int pos;
    int entries[$];
    mk_pic(width, height);
    pic.entropy_coding_sync = 1'b1;
    wc = int'(pic.width_ctbs);
    hc = int'(pic.height_ctbs);
    mk_slice(SLICE_I, 0, wc * hc, 26);
    cur_qp = 26;
    for (int r = 1; r < hc; r++) begin
      entries.push_back(40 + 7 * r);
    end
    send_pic();
    send_slice(entries);
    start = 10;
    pos = start;
    seg_open(0, 0, BIN_INIT_CTX, start + 1);
    for (int cy = 0; cy < hc; cy++) begin
      for (int cx = 0; cx < wc; cx++) begin
        if (cx == 0 && cy > 0) begin
          b_term(1, "end_of_subset_one_bit");
          pos = pos + entries[cy - 1];
          b_op(BIN_ALIGN, "byte_alignment", pos);
          b_op(wc > 1 ? BIN_LOAD_WPP : BIN_INIT_CTX, "row start contexts");
          b_op(BIN_INIT_ENGINE, "engine initialization");
        end
        intra_ctu(ts, cx, cy, cx > 0, cy > 0, cx > 0 && cy > 0, cy > 0 && cx + 1 < wc, ts == 0, 6, serial);
        if (cx == 1) begin
          b_op(BIN_SAVE_WPP, "WPP store after the second CTU");
        end
        if (ts + 1 < wc * hc) begin
          b_term(0, "end_of_slice_segment_flag");
        end
        ts++;
      end
    end
    seg_close();
    pic_close(wc * hc, 0);
  endtask

  // 4096 samples wide in 16x16 CTBs: 256 columns through the walker, the neighbour line and the above right
  task automatic test_wide();
    int serial = 0;
    int ts = 0;
    int wc;
    int hc;
    ctb_log2 = 4;
    mk_pic(4096, 32);
    wc = int'(pic.width_ctbs);
    hc = int'(pic.height_ctbs);
    if (wc != 256) begin
      fail($sformatf("the picture has %0d CTB columns, not 256", wc));
    end
    mk_slice(SLICE_I, 0, wc * hc, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    for (int cy = 0; cy < hc; cy++) begin
      for (int cx = 0; cx < wc; cx++) begin
        intra_ctu(ts, cx, cy, cx > 0, cy > 0, cx > 0 && cy > 0, cy > 0 && cx + 1 < wc, ts == 0, 3 + (ts % 2), serial);
        if (ts + 1 < wc * hc) begin
          b_term(0, "end_of_slice_segment_flag");
        end
        ts++;
      end
    end
    seg_close();
    pic_close(wc * hc, 0);
  endtask

  // an error inside the second CTU aborts the slice; the next slice's query conceals it
  task automatic test_abort_conceal();
    int serial = 0;
    err_event_t e;
    ctu_info_t info;
    cu_pu_t c;
    pred_cu_t p;
    lf_cu_t l;
    mk_pic(192, 64);
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag");
    ctu_open(mk_info(1, 1, 0, 1, 1, 0, 0, 0, 0, 0));
    sao_off();
    b_push(BIN_REGULAR, split_ctx(64, 0, 0), 1, 0, 1, "split_cu_flag with a read error", 1);
    e_all(K_ABORT, '0, "K_ABORT");
    b_op(BIN_FINISH, "NAL unit given back");
    e = '0;
    e.err_class = ERR_TRUNCATED;
    e.detail = SE_SPLIT_CU;
    e.job = pic.job;
    e.slice_addr = '0;
    e.ctb_addr = 16'd1;
    exp_err.push_back(e);

    // second slice: the query names its address, and CTU 1 is concealed first
    mk_slice(SLICE_I, 2, 3, 28);
    send_slice(no_entries);
    expect_query(2, 0, 1, 0);
    info = mk_info(1, 1, 0, 1, 0, 0, 0, 0, 0, 1);
    e_all(K_CTU, PAY_W'(info), "concealed K_CTU");
    c = '0;
    c.log2_cb = 3'd6;
    c.pred_mode = PRED_INTER;
    c.part_mode = PART_2NX2N;
    c.pu_w = 7'd64;
    c.pu_h = 7'd64;
    c.inter_dir = 2'd1;
    c.last_in_cu = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "concealed CU");
    p = '0;
    p.log2_size = 3'd6;
    p.pred_mode = PRED_INTER;
    p.part_mode = PART_2NX2N;
    p.luma_mode_0 = 6'd1;
    p.luma_mode_1 = 6'd1;
    p.luma_mode_2 = 6'd1;
    p.luma_mode_3 = 6'd1;
    e_push(exp_pred, K_DATA, PRED_CU, PAY_W'(p), "concealed PRED_CU");
    e_push(exp_lf, K_DATA, LF_SAO, '0, "concealed LF_SAO");
    l = '0;
    l.log2_size = 3'd6;
    l.qp_y = 7'd28;
    e_push(exp_lf, K_DATA, LF_CU, PAY_W'(l), "concealed LF_CU");
    e_all(K_CTU_END, '0, "concealed K_CTU_END");
    b_op(BIN_INIT_CTX, "context initialization");
    b_op(BIN_INIT_ENGINE, "engine initialization", 11);
    cur_qp = 28;
    intra_ctu(2, 2, 0, 0, 0, 0, 0, 1, 6, serial);
    seg_close();
    pic_close(3, 0);
  endtask


  function automatic void expect_err(err_class_e cls, syntax_elem_e elem, int ctb_rs, int slice_rs);
    err_event_t e;
    e = '0;
    e.err_class = cls;
    e.detail = elem;
    e.job = pic.job;
    e.slice_addr = CTB_ADDR_W'(slice_rs);
    e.ctb_addr = CTB_ADDR_W'(ctb_rs);
    exp_err.push_back(e);
  endfunction

  // records of one concealed CTU
  function automatic void conceal_expect(int ts, int x, int y, int rs, int qp);
    ctu_info_t info;
    cu_pu_t c;
    pred_cu_t p;
    lf_cu_t l;
    info = mk_info(ts, x, y, rs, 0, 0, 0, 0, 0, 1);
    info.tile_idx = 9'(cur_tile);
    e_all(K_CTU, PAY_W'(info), $sformatf("concealed K_CTU ts %0d", ts));
    c = '0;
    c.log2_cb = 3'd6;
    c.pred_mode = PRED_INTER;
    c.part_mode = PART_2NX2N;
    c.pu_w = 7'd64;
    c.pu_h = 7'd64;
    c.inter_dir = 2'd1;
    c.last_in_cu = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "concealed CU");
    p = '0;
    p.log2_size = 3'd6;
    p.pred_mode = PRED_INTER;
    p.part_mode = PART_2NX2N;
    p.luma_mode_0 = 6'd1;
    p.luma_mode_1 = 6'd1;
    p.luma_mode_2 = 6'd1;
    p.luma_mode_3 = 6'd1;
    e_push(exp_pred, K_DATA, PRED_CU, PAY_W'(p), "concealed PRED_CU");
    e_push(exp_lf, K_DATA, LF_SAO, '0, "concealed LF_SAO");
    l = '0;
    l.log2_size = 3'd6;
    l.qp_y = QP_W'(qp);
    e_push(exp_lf, K_DATA, LF_CU, PAY_W'(l), "concealed LF_CU");
    e_all(K_CTU_END, '0, "concealed K_CTU_END");
  endfunction

  // picture end with the rest of the picture concealed (no tiles)
  function automatic void pic_close_conceal(int next_ts, int count, int qp);
    expect_query(next_ts, 1, count, 0);
    send_pic_end();
    for (int ts = next_ts; ts < next_ts + count; ts++) begin
      conceal_expect(ts, ts % int'(pic.width_ctbs), ts / int'(pic.width_ctbs), ts, qp);
    end
    e_all(K_PIC_END, '0, "K_PIC_END");
  endfunction

  // the watchdog (hold 1) or a kill (hold 2) hits a CTU whose bin never comes
  task automatic test_stopped(int hold);
    int serial = 0;
    bin_item_t item;
    mk_pic(128, 64);
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag");
    ctu_open(mk_info(1, 1, 0, 1, 1, 0, 0, 0, 0, 0));
    sao_off();
    b_reg(split_ctx(64, 0, 0), 0, "split_cu_flag that never completes");
    bin_script[$].hold = hold;
    e_all(K_ABORT, '0, "K_ABORT");
    b_op(BIN_FINISH, "NAL unit given back");
    if (hold == 2) begin
      // after a kill the picture's further segments are dropped without a query
      mk_slice(SLICE_I, 1, 2, 26);
      send_slice(no_entries);
      b_op(BIN_FINISH, "killed segment given back");
    end
    pic_close_conceal(1, 1, 26);
  endtask

  // one-CTB segments with CTU 1 and CTU 3 lost: the segment after the first gap follows a segment that ended cleanly
  // and is recorded at its slice_segment_address, the one after the second gap follows a refused segment and is not
  task automatic test_slice_gap();
    int serial = 0;
    err_event_t e;
    mk_pic(320, 64);
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    seg_close();

    mk_slice(SLICE_I, 2, 4, 26);
    slc.nal_offset = 32'd1413;
    slc.addr_bit = 32'd20;
    send_slice(no_entries);
    seg_open(2, 1, BIN_INIT_CTX, 11);
    conceal_expect(1, 1, 0, 1, 26);
    e = '0;
    e.err_class = ERR_SLICE_ORDER;
    e.detail = SE_SEGMENT_ADDR;
    e.job = pic.job;
    e.slice_addr = 16'd2;
    e.ctb_addr = 16'd2;
    e.nal_offset = 32'd1413;
    e.bit_offset = 32'd20;
    exp_err.push_back(e);
    intra_ctu(2, 2, 0, 0, 0, 0, 0, 1, 6, serial);
    seg_close();

    mk_slice(SLICE_I, 4, 5, 26);
    slc.nal_offset = 32'd2100;
    slc.addr_bit = 32'd20;
    slc.follows_refused = 1'b1;
    send_slice(no_entries);
    seg_open(4, 1, BIN_INIT_CTX, 11);
    conceal_expect(3, 3, 0, 3, 26);
    intra_ctu(4, 4, 0, 0, 0, 0, 0, 1, 6, serial);
    seg_close();
    pic_close(5, 0);
  endtask

  // a kill names the job of the next picture while this unit still decodes the one before: that picture's segment
  // is given back unread, so the end of its data raises nothing, and the whole picture is concealed
  task automatic test_kill_ahead();
    int serial = 0;
    mk_pic(64, 64);
    mk_slice(SLICE_I, 0, 1, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(1, "end_of_slice_segment_flag, held while the next job is killed");
    bin_script[$].hold = 3;
    b_op(BIN_SAVE_DEP, "dependent-slice store");
    b_op(BIN_FINISH, "slice trailing bits");
    pic_close(1, 0);
    mk_pic(128, 64);
    pic.job = 4'd4;
    kill_ahead_job = 4;
    mk_slice(SLICE_I, 0, 2, 26);
    send_pic();
    send_slice(no_entries);
    b_push(BIN_FINISH, 0, 0, 0, 0, "killed segment given back at the end of its data", 1);
    pic_close_conceal(0, 2, 26);
  endtask

  // a kill while the trailing bits are checked: the check fails at the end of the killed job's data, and no record
  // is raised for it
  task automatic test_kill_finish();
    int serial = 0;
    mk_pic(64, 64);
    mk_slice(SLICE_I, 0, 1, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(1, "end_of_slice_segment_flag");
    b_op(BIN_SAVE_DEP, "dependent-slice store");
    b_push(BIN_FINISH, 0, 0, 0, 0, "trailing bits cut by the kill", 1);
    bin_script[$].hold = 2;
    pic_close(1, 0);
  endtask

  // the segment reaches the next segment's address without end_of_slice_segment_flag: the record names the
  // CTU whose flag was 0
  task automatic test_end_of_slice();
    int serial = 0;
    mk_pic(128, 64);
    mk_slice(SLICE_I, 0, 1, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag missing");
    expect_err(ERR_END_OF_SLICE, SE_SLICE_BOUND, 0, 0);
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(1, 1, 26);
  endtask

  // the last CTU of the picture has end_of_slice_segment_flag 0: the record names that CTU, not one past it
  task automatic test_end_of_picture();
    int serial = 0;
    mk_pic(128, 64);
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag");
    intra_ctu(1, 1, 0, 1, 0, 0, 0, 0, 6, serial);
    b_term(0, "end_of_slice_segment_flag missing at the picture end");
    expect_err(ERR_END_OF_SLICE, SE_SLICE_BOUND, 1, 0);
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close(2, 0);
  endtask

  // a WPP substream ends off its entry point
  task automatic test_entry_mismatch();
    int serial = 0;
    int entries[$] = '{60};
    mk_pic(64, 128);
    pic.entropy_coding_sync = 1'b1;
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(entries);
    seg_open(0, 0, BIN_INIT_CTX, 21);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag");
    b_term(1, "end_of_subset_one_bit");
    b_op(BIN_ALIGN, "byte_alignment one byte late", 20 + 60 + 1);
    expect_err(ERR_RBSP_LEFTOVER, SE_ENTRY_POINT, 0, 0);
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(1, 1, 26);
  endtask

  // end_of_slice_segment_flag leaves the read position at the next substream's entry point: legal on a byte
  // boundary in row 0, an overrun one bit past it in row 1, raised before end_of_subset_one_bit is read
  task automatic test_entry_overrun();
    int serial = 0;
    int entries[$] = '{60, 40};
    mk_pic(64, 192);
    pic.entropy_coding_sync = 1'b1;
    mk_slice(SLICE_I, 0, 3, 26);
    cur_qp = 26;
    send_pic();
    send_slice(entries);
    seg_open(0, 0, BIN_INIT_CTX, 21);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_push(BIN_TERMINATE, 0, 1, 0, 1, "end_of_slice_segment_flag ending on the entry point", 0, 80);
    bin_script[$].at_bit = 2000;
    b_term(1, "end_of_subset_one_bit");
    b_op(BIN_ALIGN, "byte_alignment", 80);
    b_op(BIN_INIT_CTX, "row start contexts");
    b_op(BIN_INIT_ENGINE, "engine initialization");
    intra_ctu(1, 0, 1, 0, 1, 0, 0, 0, 6, serial);
    b_push(BIN_TERMINATE, 0, 1, 0, 1, "end_of_slice_segment_flag one bit into the next substream", 0, 120);
    bin_script[$].at_bit = 4001;
    expect_err(ERR_RBSP_LEFTOVER, SE_ENTRY_POINT, 1, 0);
    exp_err[$].bit_offset = 4001;
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(2, 1, 26);
  endtask

  // cu_qp_delta_abs of 26 with a plus sign is outside -26..25 at 8 bits
  task automatic test_syntax_range();
    int modes[4] = '{1, 1, 1, 1};
    cu_pu_t c;
    mk_pic(64, 64);
    pic.cu_qp_delta_enabled = 1'b1;
    mk_slice(SLICE_P, 0, 1, 30);
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag root");
    b_reg(CTX_SKIP, 0, "cu_skip_flag");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(0, 0, 6, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 1, "merge_flag");
    b_reg(CTX_MERGE_IDX, 0, "merge_idx");
    c = inter_pu(0, 0, 6, PART_2NX2N, 0, 0, 0, 64, 64, 1);
    c.merge_flag = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "merge PU");
    // 64x64 inter CU: the transform tree splits without a flag, chroma cbfs at depth 0
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cb");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cr");
    b_reg(CTX_CBF_LUMA, 1, "cbf_luma of the first 32x32 block");
    b_reg(CTX_CU_QP_DELTA, 1, "cu_qp_delta_abs bin 0");
    for (int i = 1; i < 5; i++) begin
      b_reg(CTX_CU_QP_DELTA + 1, 1, "cu_qp_delta_abs prefix");
    end
    b_unary(4, 4, 15, "EG0 prefix 1111");
    b_unary(4, 1, 0, "EG0 prefix 0");
    b_byp(4, 6, "EG0 suffix");
    b_byp(1, 0, "cu_qp_delta_sign_flag");
    expect_err(ERR_SYNTAX_RANGE, SE_QP_DELTA, 0, 0);
    e_all(K_ABORT, '0, "K_ABORT");
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(0, 1, 30);
  endtask

  // the EG0 prefix of cu_qp_delta_abs passes k = 16 with the first bin of an answer of four ones: the record
  // names the bit after that bin, three bits before the answer's end
  task automatic test_qp_delta_prefix();
    int modes[4] = '{1, 1, 1, 1};
    cu_pu_t c;
    err_event_t e;
    mk_pic(64, 64);
    pic.cu_qp_delta_enabled = 1'b1;
    mk_slice(SLICE_P, 0, 1, 30);
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag root");
    b_reg(CTX_SKIP, 0, "cu_skip_flag");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(0, 0, 6, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 1, "merge_flag");
    b_reg(CTX_MERGE_IDX, 0, "merge_idx");
    c = inter_pu(0, 0, 6, PART_2NX2N, 0, 0, 0, 64, 64, 1);
    c.merge_flag = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "merge PU");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cb");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cr");
    b_reg(CTX_CBF_LUMA, 1, "cbf_luma of the first 32x32 block");
    b_reg(CTX_CU_QP_DELTA, 1, "cu_qp_delta_abs bin 0");
    for (int i = 1; i < 5; i++) begin
      b_reg(CTX_CU_QP_DELTA + 1, 1, "cu_qp_delta_abs prefix");
    end
    for (int i = 0; i < 4; i++) begin
      b_unary(4, 4, 15, "EG0 prefix 1111");
    end
    b_unary(4, 4, 15, "EG0 prefix 1111, k passes 16 at its first bin");
    bin_script[$].at_bit = 300;
    e = '0;
    e.err_class = ERR_SYNTAX_RANGE;
    e.detail = SE_QP_DELTA;
    e.job = pic.job;
    e.bit_offset = 32'd297;
    exp_err.push_back(e);
    e_all(K_ABORT, '0, "K_ABORT");
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(0, 1, 30);
  endtask

  // mvd of -32768 (the lowest legal value) for x, then +32768 for y: abs_mvd_minus2 32766 in EG1 is 14 prefix
  // ones, a zero and 15 suffix zeros
  task automatic test_mvd_range();
    int modes[4] = '{1, 1, 1, 1};
    mk_pic(64, 64);
    mk_slice(SLICE_P, 0, 1, 30);
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag root");
    b_reg(CTX_SKIP, 0, "cu_skip_flag");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(0, 0, 6, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 0, "merge_flag");
    b_reg(CTX_MVD_GT0, 1, "abs_mvd_greater0_flag x");
    b_reg(CTX_MVD_GT0, 1, "abs_mvd_greater0_flag y");
    b_reg(CTX_MVD_GT1, 1, "abs_mvd_greater1_flag x");
    b_reg(CTX_MVD_GT1, 1, "abs_mvd_greater1_flag y");
    for (int c = 0; c < 2; c++) begin
      string axis;
      axis = c == 0 ? "x" : "y";
      for (int i = 0; i < 3; i++) begin
        b_unary(4, 4, 15, {"abs_mvd_minus2 prefix ones ", axis});
      end
      b_unary(4, 3, 6, {"abs_mvd_minus2 prefix 110 ", axis});
      for (int i = 0; i < 3; i++) begin
        b_byp(4, 0, {"abs_mvd_minus2 suffix ", axis});
      end
      b_byp(4, c == 0 ? 1 : 0, {"abs_mvd_minus2 suffix and mvd_sign_flag ", axis});
    end
    expect_err(ERR_SYNTAX_RANGE, SE_MVD, 0, 0);
    e_all(K_ABORT, '0, "K_ABORT");
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(0, 1, 30);
  endtask

  // mvd x of +32768 while y has no abs_mvd_minus2, so the sign of y closes the run after the sign of x: the
  // record names the bit after the sign of x, one before the run's end
  task automatic test_mvd_range_x();
    int modes[4] = '{1, 1, 1, 1};
    err_event_t e;
    mk_pic(64, 64);
    mk_slice(SLICE_P, 0, 1, 30);
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag root");
    b_reg(CTX_SKIP, 0, "cu_skip_flag");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(0, 0, 6, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 0, "merge_flag");
    b_reg(CTX_MVD_GT0, 1, "abs_mvd_greater0_flag x");
    b_reg(CTX_MVD_GT0, 1, "abs_mvd_greater0_flag y");
    b_reg(CTX_MVD_GT1, 1, "abs_mvd_greater1_flag x");
    b_reg(CTX_MVD_GT1, 0, "abs_mvd_greater1_flag y");
    for (int i = 0; i < 3; i++) begin
      b_unary(4, 4, 15, "abs_mvd_minus2 prefix ones x");
    end
    b_unary(4, 3, 6, "abs_mvd_minus2 prefix 110 x");
    for (int i = 0; i < 3; i++) begin
      b_byp(4, 0, "abs_mvd_minus2 suffix x");
    end
    b_byp(4, 0, "abs_mvd_minus2 suffix and mvd_sign_flag x");
    b_byp(1, 0, "mvd_sign_flag y");
    bin_script[$].at_bit = 500;
    e = '0;
    e.err_class = ERR_SYNTAX_RANGE;
    e.detail = SE_MVD;
    e.job = pic.job;
    e.bit_offset = 32'd499;
    exp_err.push_back(e);
    e_all(K_ABORT, '0, "K_ABORT");
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(0, 1, 30);
  endtask

  // end_of_subset_one_bit 0 after the first CTU row of a WPP picture: the record names the CTU that ended
  task automatic test_end_of_subset();
    int serial = 0;
    int entries[$] = '{60};
    mk_pic(64, 128);
    pic.entropy_coding_sync = 1'b1;
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(entries);
    seg_open(0, 0, BIN_INIT_CTX, 21);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag");
    b_term(0, "end_of_subset_one_bit of 0");
    expect_err(ERR_END_OF_SLICE, SE_END_OF_SUBSET, 0, 0);
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close_conceal(1, 1, 26);
  endtask

  // BIN_FINISH finds a 1 after rbsp_slice_segment_trailing_bits: the record names the segment's last CTU, which
  // stays decoded
  task automatic test_trailing();
    int serial = 0;
    mk_pic(128, 64);
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag");
    intra_ctu(1, 1, 0, 1, 0, 0, 0, 0, 6, serial);
    b_term(1, "end_of_slice_segment_flag");
    b_op(BIN_SAVE_DEP, "dependent-slice store");
    b_push(BIN_FINISH, 0, 0, 0, 0, "trailing bits with a 1 after the stop bit", 1);
    expect_err(ERR_RBSP_LEFTOVER, SE_TRAILING, 1, 0);
    pic_close(2, 0);
  endtask

  // ivlOffset 510 at the segment start, then a segment the concealment control skips
  task automatic test_init_errors();
    mk_pic(128, 64);
    mk_slice(SLICE_I, 0, 1, 26);
    send_pic();
    send_slice(no_entries);
    expect_query(0, 0, 0, 0);
    b_op(BIN_INIT_CTX, "context initialization");
    b_push(BIN_INIT_ENGINE, 0, 0, int'(ERR_CABAC_OFFSET), 0, "engine initialization at 510", 1);
    expect_err(ERR_CABAC_OFFSET, SE_ENGINE_INIT, 0, 0);
    b_op(BIN_FINISH, "NAL unit given back");
    mk_slice(SLICE_I, 0, 2, 26);
    send_slice(no_entries);
    expect_query(0, 0, 0, 1);
    b_op(BIN_FINISH, "skipped segment given back");
    pic_close_conceal(0, 2, 26);
  endtask

  // an independent segment and a dependent one that continues its contexts and slice identity
  task automatic test_dependent();
    int serial = 0;
    mk_pic(128, 64);
    mk_slice(SLICE_I, 0, 1, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    seg_close();
    mk_slice(SLICE_I, 0, 2, 26);
    slc.segment_addr_ts = 16'd1;
    slc.dependent = 1'b1;
    send_slice(no_entries);
    seg_open(1, 0, BIN_LOAD_DEP, 31);
    intra_ctu(1, 1, 0, 1, 0, 0, 0, 1, 6, serial);
    seg_close();
    pic_close(2, 0);
  endtask

  // a dependent segment that resumes after a concealed CTU: the CTU above left of its first CTU is still of its
  // slice and decoded, so it is available
  task automatic test_conceal_up_left();
    int serial = 0;
    mk_pic(128, 128);
    mk_slice(SLICE_I, 0, 2, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag");
    intra_ctu(1, 1, 0, 1, 0, 0, 0, 0, 6, serial);
    seg_close();
    mk_slice(SLICE_I, 0, 4, 26);
    slc.segment_addr_ts = 16'd3;
    slc.dependent = 1'b1;
    send_slice(no_entries);
    seg_open(3, 1, BIN_LOAD_DEP, 31);
    conceal_expect(2, 0, 1, 2, 26);
    // the segment before the gap ended cleanly, so the lost segment is recorded, with the dependent segment's slice
    expect_err(ERR_SLICE_ORDER, SE_SEGMENT_ADDR, 3, 0);
    intra_ctu(3, 1, 1, 0, 1, 1, 0, 1, 6, serial);
    seg_close();
    pic_close(4, 0);
  endtask

  // a record raised in a dependent segment names its slice (SliceAddrRs 0), not the segment's first CTU
  task automatic test_dependent_error();
    int serial = 0;
    mk_pic(128, 64);
    mk_slice(SLICE_I, 0, 1, 26);
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    intra_ctu(0, 0, 0, 0, 0, 0, 0, 1, 6, serial);
    seg_close();
    mk_slice(SLICE_I, 0, 2, 26);
    slc.segment_addr_ts = 16'd1;
    slc.dependent = 1'b1;
    send_slice(no_entries);
    seg_open(1, 0, BIN_LOAD_DEP, 31);
    intra_ctu(1, 1, 0, 1, 0, 0, 0, 1, 6, serial);
    b_term(0, "end_of_slice_segment_flag missing at the picture end");
    expect_err(ERR_END_OF_SLICE, SE_SLICE_BOUND, 1, 0);
    b_op(BIN_FINISH, "NAL unit given back");
    pic_close(2, 0);
  endtask

  // two tile columns of 2x2 CTBs: tile scan, a substream per tile, no prediction across the boundary
  task automatic test_tiles();
    int serial = 0;
    int entries[$] = '{90};
    int order[8][2] = '{'{0, 0}, '{1, 0}, '{0, 1}, '{1, 1}, '{2, 0}, '{3, 0}, '{2, 1}, '{3, 1}};
    ctu_info_t info;
    int cx;
    int cy;
    mk_pic(256, 128);
    pic.tiles_enabled = 1'b1;
    pic.num_tile_cols = 5'd2;
    pic.num_tile_rows = 5'd1;
    pic.tile_col_start[CTB_X_W +: CTB_X_W] = 8'd2;
    pic.loop_filter_across_tiles = 1'b1;
    mk_slice(SLICE_I, 0, 8, 26);
    cur_qp = 26;
    send_pic();
    send_slice(entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    for (int ts = 0; ts < 8; ts++) begin
      cx = order[ts][0];
      cy = order[ts][1];
      if (ts == 4) begin
        b_term(1, "end_of_subset_one_bit");
        b_op(BIN_ALIGN, "byte_alignment", 10 + 90);
        b_op(BIN_INIT_CTX, "tile start contexts");
        b_op(BIN_INIT_ENGINE, "engine initialization");
      end
      info = mk_info(ts, cx, cy, cy * 4 + cx, cx != 0 && cx != 2, cy > 0, cx == 1 || cx == 3 ? cy > 0 : 0,
                     cy > 0 && (cx == 0 || cx == 2), ts == 0, 0);
      info.first_in_tile = ts == 0 || ts == 4;
      info.tile_idx = ts >= 4 ? 9'd1 : 9'd0;
      info.tile_left = cx == 2;
      info.filter_left = cx != 0;
      ctu_open(info);
      sao_off();
      cqt_uniform(cx * 64, cy * 64, 6, 0, 6, serial);
      e_all(K_CTU_END, '0, $sformatf("K_CTU_END ts %0d", ts));
      if (ts < 7) begin
        b_term(0, "end_of_slice_segment_flag");
      end
    end
    seg_close();
    pic_close(8, 0);
  endtask


  // SAO: band and edge parameters coded in the first CTU, merged left and up, then switched off
  task automatic test_sao();
    int serial = 0;
    sao_param_t sao;
    sao_param_t none;
    mk_pic(128, 128);
    pic.sao_enabled = 1'b1;
    mk_slice(SLICE_I, 0, 4, 26);
    slc.sao_luma = 1'b1;
    slc.sao_chroma = 1'b1;
    cur_qp = 26;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);

    // CTU 0: luma band offsets -3 0 7 -1 at band 13, chroma edge class 3 with 2 1 0 -4 and 0 0 -1 -1
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    b_reg(CTX_SAO_TYPE, 1, "sao_type_idx_luma bin 0");
    b_byp(1, 0, "sao_type_idx_luma bin 1");
    b_unary(4, 4, 14, "sao_offset_abs 3");
    b_unary(4, 1, 0, "sao_offset_abs 0");
    b_unary(4, 4, 15, "sao_offset_abs 7, first four");
    b_unary(3, 3, 7, "sao_offset_abs 7, last three");
    b_unary(4, 2, 2, "sao_offset_abs 1");
    // signs 1 0 1 and band 13 are one run of 8 bypass bins
    b_byp(4, 'b1010, "sao_offset_sign 0, 2, 3, sao_band_position bit 4");
    b_byp(4, 'b1101, "sao_band_position bits 3 to 0");
    b_reg(CTX_SAO_TYPE, 1, "sao_type_idx_chroma bin 0");
    b_byp(1, 1, "sao_type_idx_chroma bin 1");
    b_unary(4, 3, 6, "sao_offset_abs cb 2");
    b_unary(4, 2, 2, "sao_offset_abs cb 1");
    b_unary(4, 1, 0, "sao_offset_abs cb 0");
    b_unary(4, 4, 15, "sao_offset_abs cb 4, first four");
    b_unary(3, 1, 0, "sao_offset_abs cb 4, stop");
    b_byp(2, 3, "sao_eo_class_chroma");
    b_unary(4, 1, 0, "sao_offset_abs cr 0");
    b_unary(4, 1, 0, "sao_offset_abs cr 0");
    b_unary(4, 2, 2, "sao_offset_abs cr 1");
    b_unary(4, 2, 2, "sao_offset_abs cr 1");
    sao = '0;
    sao.luma.type_idx = 2'd1;
    sao.luma.band_position = 5'd13;
    sao.luma.offset_0 = -6'sd3;
    sao.luma.offset_1 = 6'sd0;
    sao.luma.offset_2 = 6'sd7;
    sao.luma.offset_3 = -6'sd1;
    sao.cb.type_idx = 2'd2;
    sao.cb.eo_class = 2'd3;
    sao.cb.offset_0 = 6'sd2;
    sao.cb.offset_1 = 6'sd1;
    sao.cb.offset_2 = 6'sd0;
    sao.cb.offset_3 = -6'sd4;
    sao.cr.type_idx = 2'd2;
    sao.cr.eo_class = 2'd3;
    sao.cr.offset_2 = -6'sd1;
    sao.cr.offset_3 = -6'sd1;
    e_push(exp_lf, K_DATA, LF_SAO, PAY_W'(sao), "LF_SAO coded");
    cqt_uniform(0, 0, 6, 0, 6, serial);
    e_all(K_CTU_END, '0, "K_CTU_END ts 0");
    b_term(0, "end_of_slice_segment_flag");

    // CTU 1 merges left
    ctu_open(mk_info(1, 1, 0, 1, 1, 0, 0, 0, 0, 0));
    b_reg(CTX_SAO_MERGE, 1, "sao_merge_left_flag");
    e_push(exp_lf, K_DATA, LF_SAO, PAY_W'(sao), "LF_SAO merged left");
    cqt_uniform(64, 0, 6, 0, 6, serial);
    e_all(K_CTU_END, '0, "K_CTU_END ts 1");
    b_term(0, "end_of_slice_segment_flag");

    // CTU 2 has no left neighbour and merges up
    ctu_open(mk_info(2, 0, 1, 2, 0, 1, 0, 1, 0, 0));
    b_reg(CTX_SAO_MERGE, 1, "sao_merge_up_flag");
    e_push(exp_lf, K_DATA, LF_SAO, PAY_W'(sao), "LF_SAO merged up");
    cqt_uniform(0, 64, 6, 0, 6, serial);
    e_all(K_CTU_END, '0, "K_CTU_END ts 2");
    b_term(0, "end_of_slice_segment_flag");

    // CTU 3 merges neither and switches SAO off
    ctu_open(mk_info(3, 1, 1, 3, 1, 1, 1, 0, 0, 0));
    b_reg(CTX_SAO_MERGE, 0, "sao_merge_left_flag");
    b_reg(CTX_SAO_MERGE, 0, "sao_merge_up_flag");
    b_reg(CTX_SAO_TYPE, 0, "sao_type_idx_luma");
    b_reg(CTX_SAO_TYPE, 0, "sao_type_idx_chroma");
    none = '0;
    e_push(exp_lf, K_DATA, LF_SAO, PAY_W'(none), "LF_SAO off");
    cqt_uniform(64, 64, 6, 0, 6, serial);
    e_all(K_CTU_END, '0, "K_CTU_END ts 3");
    seg_close();
    pic_close(4, 0);
  endtask


  // sao_offset_abs as a truncated unary of cMax (1 << (Min(bitDepth, 10) - 5)) - 1, served in runs of up to four bins
  function automatic void sao_abs(int abs_value, int bit_depth, string what);
    int cmax = (1 << ((bit_depth < 10 ? bit_depth : 10) - 5)) - 1;
    int acc = 0;
    int count;
    while (acc < cmax) begin
      count = cmax - acc > 4 ? 4 : cmax - acc;
      if (abs_value - acc < count) begin
        b_unary(count, abs_value - acc + 1, ((1 << (abs_value - acc)) - 1) << 1, what);
        return;
      end
      b_unary(count, count, (1 << count) - 1, what);
      acc += count;
    end
  endfunction

  // SAO offsets where luma and chroma bit depths differ: each component codes the largest offset of its own depth
  task automatic test_sao_depths(int depth_luma, int depth_chroma);
    int luma_abs[4];
    int cb_abs[4];
    int cr_abs[4];
    int luma_max = (1 << ((depth_luma < 10 ? depth_luma : 10) - 5)) - 1;
    int chroma_max = (1 << ((depth_chroma < 10 ? depth_chroma : 10) - 5)) - 1;
    sao_param_t sao;
    luma_abs = '{luma_max, 0, luma_max - 2, luma_max};
    cb_abs = '{chroma_max, chroma_max / 2 + 1, 0, chroma_max - 1};
    cr_abs = '{chroma_max / 3, chroma_max / 2, chroma_max, 1};
    mk_pic(64, 64);
    pic.bit_depth_luma = 4'(depth_luma);
    pic.bit_depth_chroma = 4'(depth_chroma);
    pic.sao_enabled = 1'b1;
    mk_slice(SLICE_P, 0, 1, 30);
    slc.sao_luma = 1'b1;
    slc.sao_chroma = 1'b1;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));

    // luma band offsets at band 22, signs + 0 - -
    b_reg(CTX_SAO_TYPE, 1, "sao_type_idx_luma bin 0");
    b_byp(1, 0, "sao_type_idx_luma bin 1");
    foreach (luma_abs[i]) begin
      sao_abs(luma_abs[i], depth_luma, $sformatf("sao_offset_abs luma %0d", i));
    end
    // signs 0 1 1 and band 22 are one run of 8 bypass bins
    b_byp(4, 'b0111, "sao_offset_sign luma 0, 2, 3, sao_band_position bit 4");
    b_byp(4, 'b0110, "sao_band_position bits 3 to 0");

    // chroma edge offsets of class 1
    b_reg(CTX_SAO_TYPE, 1, "sao_type_idx_chroma bin 0");
    b_byp(1, 1, "sao_type_idx_chroma bin 1");
    foreach (cb_abs[i]) begin
      sao_abs(cb_abs[i], depth_chroma, $sformatf("sao_offset_abs cb %0d", i));
    end
    b_byp(2, 1, "sao_eo_class_chroma");
    foreach (cr_abs[i]) begin
      sao_abs(cr_abs[i], depth_chroma, $sformatf("sao_offset_abs cr %0d", i));
    end

    sao = '0;
    sao.luma.type_idx = 2'd1;
    sao.luma.band_position = 5'd22;
    sao.luma.offset_0 = 6'(luma_abs[0]);
    sao.luma.offset_1 = 6'(luma_abs[1]);
    sao.luma.offset_2 = 6'(-luma_abs[2]);
    sao.luma.offset_3 = 6'(-luma_abs[3]);
    sao.cb.type_idx = 2'd2;
    sao.cb.eo_class = 2'd1;
    sao.cb.offset_0 = 6'(cb_abs[0]);
    sao.cb.offset_1 = 6'(cb_abs[1]);
    sao.cb.offset_2 = 6'(-cb_abs[2]);
    sao.cb.offset_3 = 6'(-cb_abs[3]);
    sao.cr.type_idx = 2'd2;
    sao.cr.eo_class = 2'd1;
    sao.cr.offset_0 = 6'(cr_abs[0]);
    sao.cr.offset_1 = 6'(cr_abs[1]);
    sao.cr.offset_2 = 6'(-cr_abs[2]);
    sao.cr.offset_3 = 6'(-cr_abs[3]);
    e_push(exp_lf, K_DATA, LF_SAO, PAY_W'(sao), $sformatf("LF_SAO luma %0d-bit chroma %0d-bit", depth_luma, depth_chroma));

    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag root");
    skip_cu_expect(0, 0, 6, 0, 0, 0, 30);
    e_all(K_CTU_END, '0, "K_CTU_END");
    seg_close();
    pic_close(1, 0);
  endtask


  // cu_transquant_bypass_flag reaches the prediction, transform and loop-filter records of its CU
  task automatic test_transquant_bypass();
    int serial = 0;
    mk_pic(64, 64);
    pic.transquant_bypass_enabled = 1'b1;
    mk_slice(SLICE_P, 0, 1, 30);
    cur_qp = 30;
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 1, "split_cu_flag root");
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,0)");
    cur_tqb = 1;
    skip_cu_expect(0, 0, 5, 1, 0, 0, 30);
    cur_tqb = 0;
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (32,0)");
    skip_cu_expect(32, 0, 5, 1, 1, 1, 30);
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (0,32)");
    cur_tqb = 1;
    b_reg(CTX_TRANSQUANT_BYPASS, 1, "cu_transquant_bypass_flag");
    b_reg(CTX_SKIP + 1, 0, "cu_skip_flag (0,32)");
    b_reg(CTX_PRED_MODE, 1, "pred_mode_flag intra");
    pic.transquant_bypass_enabled = 1'b0;
    begin
      bit prev[4] = '{1, 1, 1, 1};
      int idx[4] = '{1, 0, 0, 0};
      // the flags before the intra mode syntax were scripted above
      intra_cu(0, 32, 5, 1, 0, prev, idx, 2);
    end
    pic.transquant_bypass_enabled = 1'b1;
    cur_tqb = 0;
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag (32,32)");
    skip_cu_expect(32, 32, 5, 1, 3, 1, 30);
    e_all(K_CTU_END, '0, "K_CTU_END");
    seg_close();
    pic_close(1, 0);
  endtask

  // 64x64 merge CU whose four 32x32 luma blocks carry residual_bits each from the residual parser
  task automatic test_ctu_bits(int residual_bits, bit over);
    int modes[4] = '{1, 1, 1, 1};
    int used;
    int limit3;
    cu_pu_t c;
    err_event_t e;
    mk_pic(64, 64);
    mk_slice(SLICE_P, 0, 1, 30);
    send_pic();
    send_slice(no_entries);
    seg_open(0, 0, BIN_INIT_CTX, 11);
    resid_bits = residual_bits;

    // RawCtuBits of a 64x64 CTB at 8 bits, 4:2:0
    limit3 = 5 * (64 * 64 * 8 + 2 * 32 * 32 * 8);
    // nine bins up to the first cbf_luma, three more cbf_luma, four residual blocks
    used = 12 + 4 * residual_bits;
    if ((3 * used > limit3) != over) begin
      fail($sformatf("test set-up: %0d bits against 5 x RawCtuBits / 3 = %0d", used, limit3 / 3));
    end

    ctu_open(mk_info(0, 0, 0, 0, 0, 0, 0, 0, 1, 0));
    sao_off();
    b_reg(CTX_SPLIT_CU, 0, "split_cu_flag root");
    b_reg(CTX_SKIP, 0, "cu_skip_flag");
    b_reg(CTX_PRED_MODE, 0, "pred_mode_flag");
    b_reg(CTX_PART_MODE, 1, "part_mode");
    pred_cu_expect(0, 0, 6, PRED_INTER, PART_2NX2N, modes, 1);
    b_reg(CTX_MERGE_FLAG, 1, "merge_flag");
    b_reg(CTX_MERGE_IDX, 0, "merge_idx");
    c = inter_pu(0, 0, 6, PART_2NX2N, 0, 0, 0, 64, 64, 1);
    c.merge_flag = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), "merge PU");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cb");
    b_reg(CTX_CBF_CHROMA, 0, "cbf_cr");
    for (int i = 0; i < 4; i++) begin
      b_reg(CTX_CBF_LUMA, 1, $sformatf("cbf_luma of 32x32 block %0d", i));
      tu_expect(0, (i % 2) * 32, (i / 2) * 32, 5, 1, 0, 0, 30, 0);
      tu_expect(1, (i % 2) * 32, (i / 2) * 32, 4, 0, 0, 0, chroma_qp(30, 0), 0);
      tu_expect(2, (i % 2) * 32, (i / 2) * 32, 4, 0, 0, 0, chroma_qp(30, 0), i == 3);
    end

    lf_cu_expect(0, 0, 6, 30, 0);
    cu_done(0, 0, 6, 0, 0, 0, 30);
    if (over) begin
      // the excess is only seen after the last block, and the record still names the CTU start
      e = '0;
      e.err_class = ERR_CTU_BITS;
      e.detail = SE_CTU_SIZE;
      e.job = pic.job;
      // bin server positions start at 16, the CTU begins after the two initialization answers
      e.bit_offset = 32'd17;
      exp_err.push_back(e);
      e_all(K_ABORT, '0, "K_ABORT");
      b_op(BIN_FINISH, "NAL unit given back");
      pic_close_conceal(0, 1, 30);
    end else begin
      e_all(K_CTU_END, '0, "K_CTU_END");
      seg_close();
      pic_close(1, 0);
    end
  endtask

  task automatic run_test(string name);
    case (name)
      "intra_split": test_intra_split();
      "edge_split": test_edge_split();
      "inter": test_inter();
      "qp_delta": test_qp_delta(8);
      "qp_delta_10bit": test_qp_delta(10);
      "pcm": test_pcm();
      "wpp_narrow": test_wpp(64, 192);
      "wpp_wide": test_wpp(128, 128);
      "abort_conceal": test_abort_conceal();
      "watchdog": test_stopped(1);
      "kill": test_stopped(2);
      "kill_ahead": test_kill_ahead();
      "slice_gap": test_slice_gap();
      "kill_finish": test_kill_finish();
      "end_of_slice": test_end_of_slice();
      "end_of_picture": test_end_of_picture();
      "wide": test_wide();
      "entry_mismatch": test_entry_mismatch();
      "entry_overrun": test_entry_overrun();
      "mvd_range": test_mvd_range();
      "mvd_range_x": test_mvd_range_x();
      "trailing": test_trailing();
      "end_of_subset": test_end_of_subset();
      "syntax_range": test_syntax_range();
      "qp_delta_prefix": test_qp_delta_prefix();
      "init_errors": test_init_errors();
      "dependent": test_dependent();
      "dependent_error": test_dependent_error();
      "conceal_up_left": test_conceal_up_left();
      "tiles": test_tiles();
      "sao": test_sao();
      "sao_luma8_chroma10": test_sao_depths(8, 10);
      "sao_luma10_chroma9": test_sao_depths(10, 9);
      "transquant_bypass": test_transquant_bypass();
      "ctu_bits_under": test_ctu_bits(20400, 0);
      "ctu_bits_over": test_ctu_bits(20480, 1);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
