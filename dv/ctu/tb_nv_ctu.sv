module tb_nv_ctu;
  import nv_pkg::*;
  import nv_ctu_pkg::*;

  localparam int unsigned PAY_W = 300;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  `include "ctu_dut.svh"

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the first request of a coded block goes out with its header: checked in order against the headers that
  // leave on the tu stream, with the contexts of 9.3.4.2.3 and 9.3.4.2.1 for transform_skip_flag
  slice_rec_t slice_q[$];
  bin_req_t first_queue [$];
  int       first_checked = 0;

  function automatic bin_req_t first_rule(tu_cmd_t c, bit ts_enabled);
    bin_req_t r;
    int log2;
    log2 = c.log2_size < 2 ? 2 : (c.log2_size > 5 ? 5 : int'(c.log2_size));
    r = '0;
    r.valid = 1'b1;
    r.op = BIN_REGULAR;
    r.count = 5'd1;
    if (ts_enabled && !c.transquant_bypass && log2 == 2) r.ctx = CTX_IDX_W'(CTX_TRANSFORM_SKIP + (c.comp != COMP_Y));
    else if (c.comp != COMP_Y) r.ctx = CTX_IDX_W'(CTX_LAST_X_PREFIX + 15);
    else r.ctx = CTX_IDX_W'(CTX_LAST_X_PREFIX + 3 * (log2 - 2) + ((log2 - 1) >> 2));
    return r;
  endfunction

  int errors = 0;
  int cycles = 0;
  string test_name;
  bit backpressure = 0;

  // scripted bin server
  typedef struct {
    bin_op_e     op;
    logic [7:0]  ctx;
    logic [4:0]  count;
    logic [15:0] value;
    logic [4:0]  rsp_count;
    logic        error;
    logic [31:0] escaped;
    int          hold;
    int          at_bit;
    string       what;
  } bin_item_t;

  bin_item_t bin_script[$];
  bin_item_t cur;
  logic      cur_valid = 1'b0;
  int        stall = 0;
  logic [31:0] bit_pos = 32'd16;
  int        resid_bits = 0;
  int        bins_served = 0;

  // expected records, payloads zero-extended
  typedef struct {
    rec_kind_e      kind;
    logic [1:0]     beat;
    logic [PAY_W-1:0] payload;
    string          what;
  } rec_t;

  rec_t exp_cu[$];
  rec_t exp_pred[$];
  rec_t exp_lf[$];
  rec_t exp_tu[$];
  err_event_t exp_err[$];
  conceal_query_t exp_query[$];
  conceal_rsp_t conceal_plan[$];
  int progress_count = 0;
  int records_checked = 0;
  int no_entries[$];

  // slice stream

  // residual parser stand-in
  int busy_left = 0;
  int headers_with_bins = 0;

  function automatic void fail(string msg);
    $error("%s", msg);
    errors++;
  endfunction

  // bin script helpers
  function automatic void b_push(bin_op_e op, int ctx, int count, int value, int rsp_count, string what,
                                 bit error = 0, int escaped = 0);
    bin_item_t item;
    item.op = op;
    item.ctx = 8'(ctx);
    item.count = 5'(count);
    item.value = 16'(value);
    item.rsp_count = 5'(rsp_count);
    item.error = error;
    item.escaped = 32'(escaped);
    item.hold = 0;
    item.at_bit = -1;
    item.what = what;
    bin_script.push_back(item);
  endfunction

  function automatic void b_reg(int ctx, int value, string what);
    b_push(BIN_REGULAR, ctx, 1, value, 1, what);
  endfunction

  function automatic void b_byp(int count, int value, string what);
    b_push(BIN_BYPASS, 0, count, value, count, what);
  endfunction

  function automatic void b_unary(int count, int rsp_count, int value, string what);
    b_push(BIN_BYPASS_UNARY, 0, count, value, rsp_count, what);
  endfunction

  function automatic void b_term(int value, string what);
    b_push(BIN_TERMINATE, 0, 1, value, 1, what);
  endfunction

  function automatic void b_op(bin_op_e op, string what, int escaped = 0);
    b_push(op, 0, 0, 0, 0, what, 0, escaped);
  endfunction

  // expected record helpers
  function automatic void e_push(ref rec_t q[$], input rec_kind_e kind, int beat, logic [PAY_W-1:0] payload, string what);
    rec_t r;
    r.kind = kind;
    r.beat = 2'(beat);
    r.payload = payload;
    r.what = what;
    q.push_back(r);
  endfunction

  function automatic void e_all(rec_kind_e kind, logic [PAY_W-1:0] payload, string what);
    e_push(exp_cu, kind, 0, payload, what);
    e_push(exp_pred, kind, 0, payload, what);
    e_push(exp_lf, kind, 0, payload, what);
    e_push(exp_tu, kind, 0, payload, what);
  endfunction

  // picture and slice parameters
  pic_param_t   pic;
  slice_param_t slc;

  // CTB size of the pictures a test makes
  int ctb_log2 = 6;

  function automatic void mk_pic(int width, int height);
    int ctb;
    ctb = 1 << ctb_log2;
    pic = '0;
    pic.job = 4'd3;
    pic.width = X_W'(width);
    pic.height = Y_W'(height);
    pic.width_ctbs = CTB_X_W'((width + ctb - 1) / ctb);
    pic.height_ctbs = CTB_Y_W'((height + ctb - 1) / ctb);
    pic.size_ctbs = CTB_ADDR_W'(((width + ctb - 1) / ctb) * ((height + ctb - 1) / ctb));
    pic.log2_ctb = 3'(ctb_log2);
    pic.log2_min_cb = 3'd3;
    pic.log2_min_tb = 3'd2;
    pic.transform_skip_enabled = 1'b1;
    pic.log2_max_tb = 3'(ctb_log2 < 5 ? ctb_log2 : 5);
    pic.max_th_depth_inter = 3'd1;
    pic.max_th_depth_intra = 3'd0;
    pic.bit_depth_luma = 4'd8;
    pic.bit_depth_chroma = 4'd8;
    pic.num_tile_cols = 5'd1;
    pic.num_tile_rows = 5'd1;
  endfunction

  function automatic void mk_slice(slice_type_e slice_type, int addr, int end_addr, int qp);
    slc = '0;
    slc.slice_addr_rs = CTB_ADDR_W'(addr);
    slc.segment_addr_ts = CTB_ADDR_W'(addr);
    slc.end_addr_ts = CTB_ADDR_W'(end_addr);
    slc.slice_type = slice_type;
    slc.slice_qp = QP_W'(qp);
    slc.cabac_init_type = slice_type == SLICE_I ? 2'd0 : 2'd1;
    slc.max_num_merge_cand = 3'd5;
    slc.num_ref_idx_l0 = 5'd1;
    slc.num_ref_idx_l1 = 5'd1;
    slc.loop_filter_across_slices = 1'b1;
  endfunction

  task automatic send_pic();
    logic [PIC_PARAM_BEATS*PARAM_W-1:0] bits;
    slice_rec_t r;
    bits = (PIC_PARAM_BEATS * PARAM_W)'(pic);
    for (int i = 0; i < PIC_PARAM_BEATS; i++) begin
      r = '0;
      r.kind = K_PIC;
      r.beat.index = PARAM_IDX_W'(i);
      r.beat.word = bits[PARAM_W * i +: PARAM_W];
      slice_q.push_back(r);
      e_all(K_PIC, PAY_W'(r.beat), $sformatf("K_PIC beat %0d", i));
    end
  endtask

  task automatic send_slice(int entries[$]);
    logic [SLICE_PARAM_BEATS*PARAM_W-1:0] bits;
    slice_rec_t r;
    slc.num_entry_points = 9'(entries.size());
    bits = (SLICE_PARAM_BEATS * PARAM_W)'(slc);
    for (int i = 0; i < SLICE_PARAM_BEATS; i++) begin
      r = '0;
      r.kind = K_SLICE;
      r.beat.index = PARAM_IDX_W'(i);
      r.beat.word = bits[PARAM_W * i +: PARAM_W];
      slice_q.push_back(r);
      e_push(exp_cu, K_SLICE, 0, PAY_W'(r.beat), $sformatf("K_SLICE beat %0d", i));
      e_push(exp_lf, K_SLICE, 0, PAY_W'(r.beat), $sformatf("K_SLICE beat %0d", i));
    end
    foreach (entries[i]) begin
      r = '0;
      r.kind = K_AUX;
      r.beat.aux = AUX_ENTRY;
      r.beat.index = PARAM_IDX_W'(i);
      r.beat.word = PARAM_W'(entries[i]);
      slice_q.push_back(r);
    end
  endtask

  function automatic void send_pic_end();
    slice_rec_t r;
    r = '0;
    r.kind = K_PIC_END;
    slice_q.push_back(r);
  endfunction

  function automatic void expect_query(int next_ts, bit pic_end, int count, bit skip);
    conceal_query_t q;
    conceal_rsp_t rsp;
    q.job = pic.job;
    q.next_ts = CTB_ADDR_W'(next_ts);
    q.size_ctbs = pic.size_ctbs;
    q.pic_end = pic_end;
    exp_query.push_back(q);
    rsp.count = CTB_ADDR_W'(count);
    rsp.skip_slice = skip;
    conceal_plan.push_back(rsp);
  endfunction

  // neighbour model of the picture, written from 6.4.1, 9.3.4.2.2 and 8.4.2
  int depth_map[512][64];
  int skip_map[512][64];
  int mode_map[1024][128];
  int qp_map[512][64];
  int ctu_avail_left = 0;
  int ctu_avail_up = 0;
  int cur_ctb_x = 0;
  int cur_ctb_y = 0;
  int cur_tile = 0;

  function automatic bit nb_avail(int x, int y);
    int cx;
    int cy;
    if (x < 0 || y < 0) begin
      return 0;
    end
    cx = x >> ctb_log2;
    cy = y >> ctb_log2;
    if (cx == cur_ctb_x && cy == cur_ctb_y) begin
      return 1;
    end
    if (cx == cur_ctb_x - 1 && cy == cur_ctb_y) begin
      return ctu_avail_left != 0;
    end
    if (cx == cur_ctb_x && cy == cur_ctb_y - 1) begin
      return ctu_avail_up != 0;
    end
    return 0;
  endfunction

  function automatic int split_ctx(int x, int y, int depth);
    int inc = 0;
    if (nb_avail(x - 1, y) && depth_map[(x - 1) / 8][y / 8] > depth) inc++;
    if (nb_avail(x, y - 1) && depth_map[x / 8][(y - 1) / 8] > depth) inc++;
    return CTX_SPLIT_CU + inc;
  endfunction

  function automatic int skip_ctx(int x, int y);
    int inc = 0;
    if (nb_avail(x - 1, y) && skip_map[(x - 1) / 8][y / 8] != 0) inc++;
    if (nb_avail(x, y - 1) && skip_map[x / 8][(y - 1) / 8] != 0) inc++;
    return CTX_SKIP + inc;
  endfunction

  function automatic void cu_done(int x, int y, int log2, int depth, bit skip, bit intra_mode_valid, int qp);
    for (int i = x / 8; i < (x + (1 << log2)) / 8; i++) begin
      for (int j = y / 8; j < (y + (1 << log2)) / 8; j++) begin
        depth_map[i][j] = depth;
        skip_map[i][j] = skip;
        qp_map[i][j] = qp;
      end
    end
    if (!intra_mode_valid) begin
      for (int i = x / 4; i < (x + (1 << log2)) / 4; i++) begin
        for (int j = y / 4; j < (y + (1 << log2)) / 4; j++) begin
          mode_map[i][j] = 1;
        end
      end
    end
  endfunction

  function automatic int derive_mode(int x, int y, int size, bit prev, int idx_or_rem);
    int a;
    int b;
    int cand[3];
    int t;
    int mode;
    a = nb_avail(x - 1, y) ? mode_map[(x - 1) / 4][y / 4] : 1;
    b = (nb_avail(x, y - 1) && (y % (1 << ctb_log2)) != 0) ? mode_map[x / 4][(y - 1) / 4] : 1;
    if (a == b) begin
      if (a < 2) begin
        cand = '{0, 1, 26};
      end else begin
        cand = '{a, 2 + ((a + 29) % 32), 2 + ((a - 2 + 1) % 32)};
      end
    end else begin
      cand[0] = a;
      cand[1] = b;
      cand[2] = (a != 0 && b != 0) ? 0 : ((a != 1 && b != 1) ? 1 : 26);
    end
    if (prev) begin
      mode = cand[idx_or_rem];
    end else begin
      if (cand[0] > cand[1]) begin t = cand[0]; cand[0] = cand[1]; cand[1] = t; end
      if (cand[0] > cand[2]) begin t = cand[0]; cand[0] = cand[2]; cand[2] = t; end
      if (cand[1] > cand[2]) begin t = cand[1]; cand[1] = cand[2]; cand[2] = t; end
      mode = idx_or_rem;
      for (int i = 0; i < 3; i++) begin
        if (mode >= cand[i]) mode++;
      end
    end
    for (int i = x / 4; i < (x + size) / 4; i++) begin
      for (int j = y / 4; j < (y + size) / 4; j++) begin
        mode_map[i][j] = mode;
      end
    end
    return mode;
  endfunction

  function automatic int chroma_mode_of(int syntax, int luma);
    int pick;
    if (syntax == 4) return luma;
    case (syntax)
      0: pick = 0;
      1: pick = 26;
      2: pick = 10;
      default: pick = 1;
    endcase
    return pick == luma ? 34 : pick;
  endfunction

  function automatic int chroma_qp(int qp_y, int offset);
    int qpi;
    int table_c[14] = '{29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};
    qpi = qp_y + offset;
    if (qpi < 30) return qpi;
    if (qpi > 43) return qpi - 6;
    return table_c[qpi - 30];
  endfunction

  // expected records of one CU
  int cur_qp = 26;
  bit cur_tqb = 0;

  function automatic ctu_info_t mk_info(int ts, int x, int y, int rs, bit avail_left, bit avail_up, bit avail_ul,
                                       bit avail_ur, bit first_in_slice, bit concealed);
    ctu_info_t info;
    info = '0;
    info.job = pic.job;
    info.ctb_x = CTB_X_W'(x);
    info.ctb_y = CTB_Y_W'(y);
    info.addr_rs = CTB_ADDR_W'(rs);
    info.addr_ts = CTB_ADDR_W'(ts);
    info.slice_addr_rs = concealed ? '1 : slc.slice_addr_rs;
    info.concealed = concealed;
    info.first_in_slice = first_in_slice;
    info.first_in_tile = ts == 0;
    info.last_in_pic = ts + 1 == int'(pic.size_ctbs);
    info.avail_left = avail_left;
    info.avail_up = avail_up;
    info.avail_up_left = avail_ul;
    info.avail_up_right = avail_ur;
    info.filter_left = !concealed && avail_left;
    info.filter_top = !concealed && avail_up;
    return info;
  endfunction

  function automatic void ctu_open(ctu_info_t info);
    e_all(K_CTU, PAY_W'(info), $sformatf("K_CTU ts %0d", info.addr_ts));
    cur_ctb_x = info.ctb_x;
    cur_ctb_y = info.ctb_y;
    ctu_avail_left = info.avail_left;
    ctu_avail_up = info.avail_up;
  endfunction

  function automatic void sao_off();
    e_push(exp_lf, K_DATA, LF_SAO, '0, "LF_SAO off");
  endfunction

  function automatic void tu_expect(int comp, int x, int y, int log2, bit cbf, bit intra, int mode, int qp, bit last,
                                    bit pcm = 0);
    tu_header_t h;
    pred_tu_t p;
    lf_tu_t l;
    h = '0;
    h.cmd.comp = comp_e'(comp);
    h.cmd.x = 6'(x);
    h.cmd.y = 6'(y);
    h.cmd.log2_size = 3'(log2);
    h.cmd.cbf = cbf;
    h.cmd.intra = intra;
    h.cmd.intra_mode = 6'(mode);
    h.cmd.qp = QP_W'(qp);
    h.cmd.pcm = pcm;
    h.cmd.transquant_bypass = cur_tqb;
    h.cmd.last_in_cu = last;
    e_push(exp_tu, K_DATA, TU_HEADER, PAY_W'(h), $sformatf("TU_HEADER c%0d (%0d,%0d) log2 %0d", comp, x, y, log2));
    p = '0;
    p.comp = comp_e'(comp);
    p.x = 6'(x);
    p.y = 6'(y);
    p.log2_size = 3'(log2);
    p.intra_mode = 6'(mode);
    p.cbf = pcm ? 1'b0 : cbf;
    e_push(exp_pred, K_DATA, PRED_TU, PAY_W'(p), $sformatf("PRED_TU c%0d (%0d,%0d)", comp, x, y));
    if (comp == 0) begin
      l = '0;
      l.x = 6'(x);
      l.y = 6'(y);
      l.log2_size = 3'(log2);
      l.cbf_luma = pcm ? 1'b0 : cbf;
      e_push(exp_lf, K_DATA, LF_TU, PAY_W'(l), $sformatf("LF_TU (%0d,%0d)", x, y));
    end
  endfunction

  function automatic void lf_cu_expect(int x, int y, int log2, int qp, bit intra, bit pcm = 0);
    lf_cu_t l;
    l = '0;
    l.x = 6'(x);
    l.y = 6'(y);
    l.log2_size = 3'(log2);
    l.qp_y = QP_W'(qp);
    l.intra = intra;
    l.pcm = pcm;
    l.transquant_bypass = cur_tqb;
    e_push(exp_lf, K_DATA, LF_CU, PAY_W'(l), $sformatf("LF_CU (%0d,%0d) qp %0d", x, y, qp));
  endfunction

  function automatic void pred_cu_expect(int x, int y, int log2, pred_mode_e mode, part_mode_e part, int luma[4],
                                         int chroma);
    pred_cu_t p;
    p = '0;
    p.x = 6'(x);
    p.y = 6'(y);
    p.log2_size = 3'(log2);
    p.pred_mode = mode;
    p.part_mode = part;
    p.luma_mode_0 = 6'(luma[0]);
    p.luma_mode_1 = 6'(luma[1]);
    p.luma_mode_2 = 6'(luma[2]);
    p.luma_mode_3 = 6'(luma[3]);
    p.chroma_mode = 6'(chroma);
    p.transquant_bypass = cur_tqb;
    e_push(exp_pred, K_DATA, PRED_CU, PAY_W'(p), $sformatf("PRED_CU (%0d,%0d)", x, y));
  endfunction

  function automatic void cu_intra_record(int x, int y, int log2, pred_mode_e mode, part_mode_e part);
    cu_pu_t c;
    c = '0;
    c.cu_x = 6'(x);
    c.cu_y = 6'(y);
    c.log2_cb = 3'(log2);
    c.pred_mode = mode;
    c.part_mode = part;
    c.pu_x = 6'(x);
    c.pu_y = 6'(y);
    c.pu_w = 7'(1 << log2);
    c.pu_h = 7'(1 << log2);
    c.last_in_cu = 1'b1;
    e_push(exp_cu, K_DATA, 0, PAY_W'(c), $sformatf("CU intra (%0d,%0d)", x, y));
  endfunction

  // transform tree with every cbf zero and no coded split (7.3.8.8)
  function automatic void tt_zero(int x0, int y0, int xb, int yb, int log2, int depth, int blk, bit intra,
                                  bit intra_split, int max_tt, bit last, int modes[4], int cx, int cy, int csize,
                                  int chroma_mode);
    bit parse_split;
    bit split;
    int mode;
    parse_split = log2 <= int'(pic.log2_max_tb) && log2 > int'(pic.log2_min_tb) && depth < max_tt &&
                  !(intra_split && depth == 0);
    split = log2 > int'(pic.log2_max_tb) || (intra_split && depth == 0);
    if (parse_split) begin
      b_reg(CTX_SPLIT_TRANSFORM + 5 - log2, 0, "split_transform_flag");
    end
    if (log2 > 2 && depth == 0) begin
      b_reg(CTX_CBF_CHROMA + depth, 0, "cbf_cb");
      b_reg(CTX_CBF_CHROMA + depth, 0, "cbf_cr");
    end
    if (split) begin
      for (int i = 0; i < 4; i++) begin
        tt_zero(x0 + ((i % 2) << (log2 - 1)), y0 + ((i / 2) << (log2 - 1)), x0, y0, log2 - 1, depth + 1, i,
                intra, intra_split, max_tt, last && i == 3, modes, cx, cy, csize, chroma_mode);
      end
    end else begin
      if (intra || depth != 0) begin
        b_reg(CTX_CBF_LUMA + (depth == 0 ? 1 : 0), 0, "cbf_luma");
      end
      mode = 0;
      if (intra) begin
        mode = intra_split ? modes[((y0 - cy) >= csize / 2 ? 2 : 0) + ((x0 - cx) >= csize / 2 ? 1 : 0)] : modes[0];
      end
      if (log2 > 2) begin
        tu_expect(0, x0 % (1 << ctb_log2), y0 % (1 << ctb_log2), log2, 0, intra, mode, cur_qp, 0);
        tu_expect(1, x0 % (1 << ctb_log2), y0 % (1 << ctb_log2), log2 - 1, 0, intra, intra ? chroma_mode : 0, chroma_qp(cur_qp, 0), 0);
        tu_expect(2, x0 % (1 << ctb_log2), y0 % (1 << ctb_log2), log2 - 1, 0, intra, intra ? chroma_mode : 0, chroma_qp(cur_qp, 0), last);
      end else begin
        tu_expect(0, x0 % (1 << ctb_log2), y0 % (1 << ctb_log2), log2, 0, intra, mode, cur_qp, last && blk != 3);
        if (blk == 3) begin
          tu_expect(1, xb % (1 << ctb_log2), yb % (1 << ctb_log2), 2, 0, intra, intra ? chroma_mode : 0, chroma_qp(cur_qp, 0), 0);
          tu_expect(2, xb % (1 << ctb_log2), yb % (1 << ctb_log2), 2, 0, intra, intra ? chroma_mode : 0, chroma_qp(cur_qp, 0), last);
        end
      end
    end
  endfunction

  // one intra CU in an I slice, coded with the given mode syntax and every cbf zero
  function automatic void intra_cu(int x, int y, int log2, int depth, bit nxn, bit prev[4], int idx_or_rem[4],
                                   int chroma_syntax);
    int modes[4] = '{1, 1, 1, 1};
    int npu;
    int size;
    int chroma;
    size = 1 << log2;
    npu = nxn ? 4 : 1;
    if (pic.transquant_bypass_enabled) begin
      b_reg(CTX_TRANSQUANT_BYPASS, cur_tqb, "cu_transquant_bypass_flag");
    end
    if (log2 == int'(pic.log2_min_cb)) begin
      b_reg(CTX_PART_MODE, nxn ? 0 : 1, "part_mode");
    end
    if (pic.pcm_enabled && !nxn && log2 >= int'(pic.log2_min_pcm) && log2 <= int'(pic.log2_max_pcm)) begin
      b_term(0, "pcm_flag");
    end
    for (int k = 0; k < npu; k++) begin
      b_reg(CTX_PREV_INTRA_LUMA, prev[k], "prev_intra_luma_pred_flag");
    end
    for (int k = 0; k < npu; k++) begin
      if (prev[k]) begin
        case (idx_or_rem[k])
          0: b_unary(2, 1, 0, "mpm_idx");
          1: b_unary(2, 2, 2, "mpm_idx");
          default: b_unary(2, 2, 3, "mpm_idx");
        endcase
      end else begin
        b_byp(4, idx_or_rem[k] >> 1, "rem_intra_luma_pred_mode");
        b_byp(1, idx_or_rem[k] & 1, "rem_intra_luma_pred_mode");
      end
      modes[k] = derive_mode(x + (nxn && (k % 2) ? size / 2 : 0), y + (nxn && k >= 2 ? size / 2 : 0),
                             nxn ? size / 2 : size, prev[k], idx_or_rem[k]);
    end
    if (chroma_syntax == 4) begin
      b_reg(CTX_INTRA_CHROMA, 0, "intra_chroma_pred_mode");
    end else begin
      b_reg(CTX_INTRA_CHROMA, 1, "intra_chroma_pred_mode");
      b_byp(2, chroma_syntax, "intra_chroma_pred_mode");
    end
    chroma = chroma_mode_of(chroma_syntax, modes[0]);
    pred_cu_expect(x % (1 << ctb_log2), y % (1 << ctb_log2), log2, PRED_INTRA, nxn ? PART_NXN : PART_2NX2N, modes, chroma);
    cu_intra_record(x % (1 << ctb_log2), y % (1 << ctb_log2), log2, PRED_INTRA, nxn ? PART_NXN : PART_2NX2N);
    tt_zero(x, y, x, y, log2, 0, 0, 1, nxn, int'(pic.max_th_depth_intra) + (nxn ? 1 : 0), 1, modes, x, y, size, chroma);
    lf_cu_expect(x % (1 << ctb_log2), y % (1 << ctb_log2), log2, cur_qp, 1);
    cu_done(x, y, log2, depth, 0, 1, cur_qp);
  endfunction

  // coding quadtree whose leaves are intra CUs of one leaf size, implicit splits at the picture edges
  function automatic void cqt_uniform(int x, int y, int log2, int depth, int leaf_log2, ref int serial);
    bit fits;
    bit prev[4];
    int idx[4];
    fits = x + (1 << log2) <= int'(pic.width) && y + (1 << log2) <= int'(pic.height);
    if (fits && log2 > int'(pic.log2_min_cb)) begin
      b_reg(split_ctx(x, y, depth), log2 > leaf_log2, $sformatf("split_cu_flag (%0d,%0d) d%0d", x, y, depth));
    end
    if (log2 > leaf_log2 || (!fits && log2 > int'(pic.log2_min_cb))) begin
      for (int i = 0; i < 4; i++) begin
        int cx = x + ((i % 2) << (log2 - 1));
        int cy = y + ((i / 2) << (log2 - 1));
        if (cx < int'(pic.width) && cy < int'(pic.height)) begin
          cqt_uniform(cx, cy, log2 - 1, depth + 1, leaf_log2, serial);
        end
      end
    end else begin
      // mode syntax cycles through most probable indices and remaining modes
      for (int k = 0; k < 4; k++) begin
        prev[k] = ((serial + k) % 3) != 2;
        idx[k] = prev[k] ? ((serial + k) % 3) : ((serial * 7 + k * 5) % 32);
      end
      intra_cu(x, y, log2, depth, log2 == 3 && (serial % 5) == 4, prev, idx, serial % 5);
      serial++;
    end
  endfunction

  // CTU of an I slice with uniform leaves
  function automatic void intra_ctu(int ts, int cx, int cy, bit al, bit au, bit aul, bit aur, bit first, int leaf_log2,
                                    ref int serial);
    ctu_open(mk_info(ts, cx, cy, cy * int'(pic.width_ctbs) + cx, al, au, aul, aur, first, 0));
    sao_off();
    cqt_uniform(cx << ctb_log2, cy << ctb_log2, ctb_log2, 0, leaf_log2, serial);
    e_all(K_CTU_END, '0, $sformatf("K_CTU_END ts %0d", ts));
  endfunction

  // bin server: one scripted answer per request, after a random stall
  always_comb begin
    bin_rsp = '0;
    if (bin_req.valid && cur_valid && stall == 0 && cur.hold == 0) begin
      bin_rsp.ack = 1'b1;
      bin_rsp.value = cur.value;
      bin_rsp.count = cur.rsp_count;
      bin_rsp.error = cur.error;
      bin_rsp.bit_pos = cur.at_bit >= 0 ? 32'(cur.at_bit) : bit_pos;
      bin_rsp.escaped_pos = cur.escaped;
    end
  end

  // a held request stalls until the TB has raised the watchdog abort or the kill, and is answered after it; hold 3
  // kills the job of a later picture
  int held_cycles = 0;
  int kill_ahead_job = 0;
  always @(posedge clk) begin
    abort_valid <= 1'b0;
    kill_valid <= 1'b0;
    if (rst_n && cur_valid && cur.hold != 0 && bin_req.valid) begin
      held_cycles++;
      if (held_cycles == 20) begin
        if (cur.hold == 1) begin
          abort_valid <= 1'b1;
          abort_job <= pic.job;
        end else begin
          kill_valid <= 1'b1;
          kill_job <= cur.hold == 3 ? job_t'(kill_ahead_job) : pic.job;
        end
      end else if (held_cycles == 26) begin
        held_cycles = 0;
        cur.hold <= 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !(cur_valid && cur.hold != 0)) begin
      if (bin_req.valid && !cur_valid) begin
        fail($sformatf("unexpected bin request op %s ctx %0d count %0d", bin_req.op.name(), bin_req.ctx, bin_req.count));
      end else if (bin_req.valid && cur_valid) begin
        if (bin_req.op != cur.op || (cur.op == BIN_REGULAR && bin_req.ctx != cur.ctx) ||
            (cur.op inside {BIN_BYPASS, BIN_BYPASS_UNARY} && bin_req.count != cur.count)) begin
          fail($sformatf("bin %0d (%s): expected op %s ctx %0d count %0d, got op %s ctx %0d count %0d", bins_served,
                         cur.what, cur.op.name(), cur.ctx, cur.count, bin_req.op.name(), bin_req.ctx, bin_req.count));
        end
        if (resid_busy) begin
          fail("bin request while the residual parser is busy");
        end
      end
      if (bin_rsp.ack) begin
        bins_served++;
        bit_pos <= cur.at_bit >= 0 ? 32'(cur.at_bit + 1) : bit_pos + 32'd1;
        stall <= backpressure ? $urandom_range(0, 2) : 0;
        if (bin_script.size() > 0) begin
          cur <= bin_script.pop_front();
          cur_valid <= 1'b1;
        end else begin
          cur_valid <= 1'b0;
        end
      end else begin
        if (stall > 0 && bin_req.valid) begin
          stall <= stall - 1;
        end
        if (!cur_valid && bin_script.size() > 0) begin
          cur <= bin_script.pop_front();
          cur_valid <= 1'b1;
        end
      end
    end
  end

  `include "ctu_slice_feed.svh"

  // cycles of each CTU on the lf stream, from K_CTU to K_CTU_END; the worst one is printed
  int ctu_open_cycle = -1;
  int ctu_bins_at_open = 0;
  int worst_ctu_cycles = 0;
  int worst_ctu_bins = 0;

  always @(posedge clk) begin
    if (rst_n && lf_valid && lf_ready) begin
      if (lf_rec.kind == K_CTU) begin
        ctu_open_cycle = cycles;
        ctu_bins_at_open = bins_served;
      end else if (lf_rec.kind == K_CTU_END && ctu_open_cycle >= 0) begin
        if (cycles - ctu_open_cycle > worst_ctu_cycles) begin
          worst_ctu_cycles = cycles - ctu_open_cycle;
          worst_ctu_bins = bins_served - ctu_bins_at_open;
        end
        ctu_open_cycle = -1;
      end
    end
  end

  // output sinks with optional backpressure
  always @(posedge clk) begin
    cu_ready <= !backpressure || ($urandom_range(0, 3) != 0);
    pred_ready <= !backpressure || ($urandom_range(0, 3) != 0);
    lf_ready <= !backpressure || ($urandom_range(0, 3) != 0);
    tu_ready <= !backpressure || ($urandom_range(0, 3) != 0);
  end

  function automatic void check_rec(ref rec_t q[$], input string stream, rec_kind_e kind, logic [1:0] beat,
                                    logic [PAY_W-1:0] payload);
    rec_t e;
    if (q.size() == 0) begin
      fail($sformatf("%s: unexpected record kind %s payload %h", stream, kind.name(), payload));
      return;
    end
    e = q.pop_front();
    records_checked++;
    if (e.kind != kind || (kind == K_DATA && e.beat != beat) || e.payload != payload) begin
      fail($sformatf("%s: %s: expected kind %s beat %0d payload %h, got kind %s beat %0d payload %h", stream, e.what,
                     e.kind.name(), e.beat, e.payload, kind.name(), beat, payload));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (cu_valid && cu_ready) check_rec(exp_cu, "cu", cu_rec.kind, 2'd0, PAY_W'(cu_rec.payload));
      if (pred_valid && pred_ready) check_rec(exp_pred, "pred", pred_rec.kind, 2'(pred_rec.beat_kind), PAY_W'(pred_rec.payload));
      if (lf_valid && lf_ready) check_rec(exp_lf, "lf", lf_rec.kind, lf_rec.beat_kind, PAY_W'(lf_rec.payload));
      if (tu_valid && tu_ready) check_rec(exp_tu, "tu", tu_rec.kind, 2'(tu_rec.beat_kind), PAY_W'(tu_rec.payload));
    end
  end

  // residual parser stand-in: busy for a few cycles after each header that needs bin_script
  always @(posedge clk) begin
    tu_header_t h;
    if (!rst_n) begin
      resid_busy <= 1'b0;
      resid_rsp <= '0;
      busy_left = 0;
    end else begin
      h = tu_header_t'(tu_rec.payload[$bits(tu_header_t)-1:0]);
      if (first_valid) first_queue.push_back(first_req);
      if (tu_valid && tu_ready && tu_rec.kind == K_DATA && tu_rec.beat_kind == TU_HEADER && h.cmd.cbf && !h.cmd.pcm) begin
        if (first_queue.size() == 0) begin
          fail($sformatf("coded block at (%0d, %0d) component %0d left without its first request", h.cmd.x, h.cmd.y,
                         h.cmd.comp));
        end else if (first_queue[0] != first_rule(h.cmd, pic.transform_skip_enabled)) begin
          fail($sformatf("first request of the block at (%0d, %0d): ctx %0d, expected ctx %0d", h.cmd.x, h.cmd.y,
                         first_queue[0].ctx, first_rule(h.cmd, pic.transform_skip_enabled).ctx));
          void'(first_queue.pop_front());
        end else begin
          void'(first_queue.pop_front());
          first_checked++;
        end
      end
      resid_rsp <= '0;
      if (tu_valid && tu_ready && tu_rec.kind == K_DATA && (h.cmd.cbf || h.cmd.pcm)) begin
        busy_left = 3 + (backpressure ? $urandom_range(0, 6) : 0);
        headers_with_bins++;
      end else if (busy_left > 0) begin
        busy_left--;
        // the block's bits go out as one answer a cycle before busy falls
        if (busy_left == 1 && resid_bits > 0) begin
          resid_rsp.ack <= 1'b1;
          resid_rsp.bit_pos <= bit_pos + 32'(resid_bits);
          bit_pos <= bit_pos + 32'(resid_bits);
        end
      end
      resid_busy <= busy_left > 0;
    end
  end

  // error events and progress
  always @(posedge clk) begin
    err_event_t e;
    if (rst_n && err_valid) begin
      if (exp_err.size() == 0) begin
        fail($sformatf("unexpected error event class %s detail %0d ctb %0d", err.err_class.name(), err.detail,
                       err.ctb_addr));
      end else begin
        e = exp_err.pop_front();
        if (err.err_class != e.err_class || err.detail != e.detail || err.ctb_addr != e.ctb_addr ||
            err.slice_addr != e.slice_addr || err.job != e.job ||
            ((e.err_class == ERR_CTU_BITS || e.bit_offset != '0) && err.bit_offset != e.bit_offset) ||
            (e.nal_offset != '0 && err.nal_offset != e.nal_offset)) begin
          fail($sformatf("error event: expected %s/%0d ctb %0d slice %0d bit %0d, got %s/%0d ctb %0d slice %0d bit %0d",
                         e.err_class.name(), e.detail, e.ctb_addr, e.slice_addr, e.bit_offset, err.err_class.name(),
                         err.detail, err.ctb_addr, err.slice_addr, err.bit_offset));
        end
      end
    end
    if (rst_n && progress_valid) begin
      progress_count++;
    end
  end

  // concealment control stand-in
  int rsp_delay = -1;
  always @(posedge clk) begin
    conceal_query_t q;
    conceal_rsp_valid <= 1'b0;
    query_ready <= 1'b1;
    if (rst_n && query_valid && query_ready) begin
      if (exp_query.size() == 0) begin
        fail("unexpected conceal query");
      end else begin
        q = exp_query.pop_front();
        if (q != query) begin
          fail($sformatf("conceal query: expected %p, got %p", q, query));
        end
      end
      rsp_delay = 3;
    end else if (rsp_delay > 0) begin
      rsp_delay--;
    end else if (rsp_delay == 0) begin
      rsp_delay = -1;
      conceal_rsp_valid <= 1'b1;
      conceal_rsp <= conceal_plan.size() > 0 ? conceal_plan.pop_front() : '0;
    end
  end

  // watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: test did not finish in %0d cycles (bin_script left %0d, cu %0d pred %0d lf %0d tu %0d)",
             WATCHDOG_CYCLES, bin_script.size() + cur_valid, exp_cu.size(), exp_pred.size(), exp_lf.size(), exp_tu.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  `include "tb_nv_ctu_tests.svh"

  initial begin
    rst_n = 1'b0;
    abort_valid = 1'b0;
    abort_job = '0;
    kill_valid = 1'b0;
    kill_job = '0;
    job_start_valid = 1'b0;
    job_start = '0;
    conceal_rsp = '0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "intra_split";
    end
    backpressure = $test$plusargs("backpressure");
    foreach (depth_map[i, j]) depth_map[i][j] = 0;
    foreach (skip_map[i, j]) skip_map[i][j] = 0;
    foreach (mode_map[i, j]) mode_map[i][j] = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    run_test(test_name);
    wait_drained();
    if (first_queue.size() != 0) fail($sformatf("%0d first requests without a coded block", first_queue.size()));
    $display("%0d first requests of coded blocks checked", first_checked);
    if (errors == 0 && exp_err.size() == 0 && exp_query.size() == 0) begin
      $display("TEST PASSED %s (%0d bins, %0d records, %0d progress pulses, %0d cycles)", test_name, bins_served,
               records_checked, progress_count, cycles);
      $display("worst CTU %0d cycles for %0d bin requests (K_CTU to K_CTU_END on the lf stream)", worst_ctu_cycles,
               worst_ctu_bins);
    end else begin
      if (exp_err.size() != 0) $error("%0d expected error events never came", exp_err.size());
      if (exp_query.size() != 0) $error("%0d expected conceal queries never came", exp_query.size());
      $display("TEST FAILED %s with %0d errors", test_name, errors);
    end
    $finish;
  end

  task automatic wait_drained();
    int quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (bin_script.size() == 0 && !cur_valid && exp_cu.size() == 0 && exp_pred.size() == 0 && exp_lf.size() == 0 &&
          exp_tu.size() == 0 && slice_q.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

endmodule
