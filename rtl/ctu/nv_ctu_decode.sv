module nv_ctu_decode
  import nv_pkg::*;
  import nv_ctu_pkg::*;
#(
  parameter int unsigned LINE_ADDR_W = 8
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_seg_start,
  input  logic                  i_skip_slice,
  input  logic                  i_gap,
  input  logic                  i_killed,
  input  logic                  i_pic_start,
  input  logic                  i_conceal_above_valid,
  output logic                  o_seg_done,
  output logic                  o_active,
  input  job_t                  i_job,
  input  ctb_addr_t             i_size_ctbs,
  input  logic [CTB_X_W-1:0]    i_width_ctbs,
  input  logic                  i_entropy_sync,
  input  logic                  i_lf_across_tiles,
  input  logic [2:0]            i_log2_ctb,
  input  logic [3:0]            i_bit_depth_luma,
  input  logic [3:0]            i_bit_depth_chroma,
  input  ctb_addr_t             i_slice_addr_rs,
  input  ctb_addr_t             i_segment_addr_ts,
  input  ctb_addr_t             i_end_addr_ts,
  input  logic                  i_dependent,
  input  logic [QP_W-1:0]       i_slice_qp,
  input  logic [1:0]            i_init_type,
  input  logic                  i_lf_across_slices,
  input  logic [8:0]            i_num_entry_points,
  input  logic [OFFSET_W-1:0]   i_nal_offset,
  input  logic [BITPOS_W-1:0]   i_addr_bit,
  input  logic                  i_follows_refused,
  input  tree_cfg_t             i_tree_cfg,
  input  ctb_pos_t              i_pos,
  input  logic                  i_step_new_tile,
  input  logic                  i_step_new_row,
  input  logic [7:0]            i_rem_w,
  input  logic [7:0]            i_rem_h,
  output logic                  o_pos_step,
  output bin_req_t              o_bin_req,
  input  logic                  i_rsp_ack,
  input  logic                  i_rsp_error,
  input  logic [3:0]            i_rsp_value,
  input  logic [2:0]            i_rsp_count,
  input  logic [BITPOS_W-1:0]   i_rsp_bit_pos,
  input  logic [OFFSET_W-1:0]   i_rsp_nal_offset,
  input  logic [OFFSET_W-1:0]   i_rsp_escaped,
  input  logic                  i_resid_busy,
  input  logic                  i_resid_rsp_ack,
  input  logic [BITPOS_W-1:0]   i_resid_rsp_bit_pos,
  input  logic                  i_abort_hit,
  input  logic                  i_cu_ready,
  input  logic                  i_pred_ready,
  input  logic                  i_lf_ready,
  input  logic                  i_tu_ready,
  input  logic                  i_tu_empty,
  output logic                  o_cu_push,
  output cu_rec_t               o_cu,
  output logic                  o_pred_push,
  output pred_rec_t             o_pred,
  output logic                  o_lf_push,
  output lf_rec_t               o_lf,
  output logic                  o_tu_push,
  output tu_rec_t               o_tu,
  input  logic                  i_ts_enabled,
  output logic                  o_first_valid,
  output bin_req_t              o_first_req,
  output logic                  o_stall,
  output logic                  o_line_rd_en,
  output logic [LINE_ADDR_W-1:0] o_line_rd_addr,
  input  line_entry_t           i_line_rd_data,
  output logic                  o_line_wr_en,
  output line_entry_t           o_line_wr_data,
  output logic                  o_entry_rd_en,
  output logic [8:0]            o_entry_rd_addr,
  input  logic [31:0]           i_entry_rd_data,
  output logic                  o_progress_valid,
  output ctu_progress_t         o_progress,
  output logic                  o_err_valid,
  output err_event_t            o_err
);

  typedef enum logic [4:0] {
    D_IDLE,
    D_SEG_CHECK,
    D_DROP,
    D_LINE_ABOVE,
    D_LINE_LEFT,
    D_LINE_RIGHT,
    D_LINE_LAST,
    D_INFO,
    D_SUBSET,
    D_ALIGN,
    D_ENTRY,
    D_CTX,
    D_ENGINE,
    D_CTU_OPEN,
    D_TREE,
    D_CTU_CLOSE,
    D_WPP_SAVE,
    D_EOS,
    D_NEXT,
    D_DEP_SAVE,
    D_FINISH,
    D_ABORT,
    D_ABORT_WAIT
  } decode_state_e;

  decode_state_e state_r;
  decode_state_e state_nxt;
  bin_req_t      req_r;
  bin_req_t      req_nxt;
  logic          ack;
  logic          dep_valid_r;
  logic          dep_valid_nxt;
  // the last segment of the picture ended with end_of_slice_segment_flag and passed its trailing checks
  logic          clean_r;
  logic          clean_nxt;
  logic          seg_first_r;
  logic          seg_first_nxt;
  logic          new_tile_r;
  logic          new_tile_nxt;
  logic          new_row_r;
  logic          new_row_nxt;
  logic          wpp_save_r;
  logic          wpp_save_nxt;
  logic          qp_reset_r;
  logic          qp_reset_nxt;
  logic [9:0]    substream_r;
  logic [9:0]    substream_nxt;
  logic [OFFSET_W-1:0] data_start_r;
  logic [OFFSET_W-1:0] data_start_nxt;
  // the escaped position of the last response, checked a cycle after an alignment or an engine start, so that
  // the position's late advance stays out of the parse state
  logic [OFFSET_W-1:0] escaped_r;
  logic                start_load_r;
  logic                start_load_nxt;
  ctb_addr_t     slice_rs_r;
  ctb_addr_t     slice_rs_nxt;
  logic          ended_r;
  logic          ended_nxt;
  ctb_addr_t     ended_rs_r;
  ctb_addr_t     ended_rs_nxt;
  line_entry_t   above_r;
  line_entry_t   above_nxt;
  line_entry_t   left_r;
  line_entry_t   left_nxt;
  line_entry_t   right_r;
  line_entry_t   right_nxt;
  line_entry_t   prev_above_r;
  line_entry_t   prev_above_nxt;
  ctu_info_t     info_r;
  ctu_info_t     info_nxt;
  logic          err_valid_r;
  logic          err_valid_nxt;
  err_event_t    err_r;
  err_event_t    err_nxt;
  logic          progress_valid_r;
  logic          progress_valid_nxt;
  ctu_progress_t progress_r;
  ctu_progress_t progress_nxt;
  logic          all_ready;
  logic          stopped;
  logic          want_stop;
  logic          stop_pending_r;
  logic [OFFSET_W-1:0] entry_target;

  // read position after end_of_slice_segment_flag against the end of the substream
  logic [OFFSET_W-1:0] eos_escaped_r;
  logic                eos_partial_r;
  logic                overrun_r;

  // size of the CTU in work
  logic [BITPOS_W-1:0] last_pos_r;
  logic                resid_ack_r;
  logic [BITPOS_W-1:0] resid_pos_r;
  logic [BITPOS_W-1:0] ctu_start_pos_r;
  logic [BITPOS_W-1:0] ctu_used_r;
  logic [BITPOS_W+1:0] ctu_weighted_r;
  logic [BITPOS_W+1:0] ctu_limit_r;
  logic [BITPOS_W+1:0] raw_bits;
  logic [7:0]          raw_factor;
  logic                ctu_over_r;
  logic [1:0]          ctu_age_r;
  logic [2:0]          size_wait_r;

  // tree parser
  nb_cfg_t       nb_cfg;
  logic          tree_start;
  logic          tree_abort;
  bin_req_t      tree_req;
  logic          tree_cu_push;
  cu_rec_t       tree_cu;
  logic          tree_pred_push;
  pred_rec_t     tree_pred;
  logic          tree_lf_push;
  lf_rec_t       tree_lf;
  logic          tree_tu_push;
  logic          tree_first_valid;
  tu_rec_t       tree_tu;
  logic          tree_stall;
  logic          tree_idle;
  logic          tree_done;
  logic          tree_error;
  err_class_e    tree_err_class;
  syntax_elem_e  tree_err_elem;
  logic [2:0]    tree_err_back;
  sao_param_t    tree_sao;
  logic [LINE_DEPTH_W-1:0] tree_depth_skip;

  assign ack = req_r.valid && i_rsp_ack;
  assign all_ready = i_cu_ready && i_pred_ready && i_lf_ready && i_tu_ready;
  assign entry_target = data_start_r + i_entry_rd_data;

  always_comb begin
    nb_cfg.rem_w = i_rem_w;
    nb_cfg.rem_h = i_rem_h;
    nb_cfg.avail_left = info_r.avail_left;
    nb_cfg.avail_up = info_r.avail_up;
    nb_cfg.qp_reset = qp_reset_r;
    nb_cfg.left_sao = left_r.sao;
    nb_cfg.up_sao = above_r.sao;
    nb_cfg.up_depth_skip = above_r.depth_skip;
  end

  nv_ctu_tree u_tree (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(tree_start),
    .i_abort(tree_abort),
    .i_cfg(i_tree_cfg),
    .i_nb(nb_cfg),
    .o_bin_req(tree_req),
    .i_rsp_ack(i_rsp_ack),
    .i_rsp_error(i_rsp_error),
    .i_rsp_value(i_rsp_value),
    .i_rsp_count(i_rsp_count),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(i_resid_busy),
    .o_cu_push(tree_cu_push),
    .o_cu(tree_cu),
    .o_pred_push(tree_pred_push),
    .o_pred(tree_pred),
    .o_lf_push(tree_lf_push),
    .o_lf(tree_lf),
    .o_tu_push(tree_tu_push),
    .o_tu(tree_tu),
    .i_ts_enabled(i_ts_enabled),
    .o_first_valid(tree_first_valid),
    .o_first_req(o_first_req),
    .o_stall(tree_stall),
    .o_idle(tree_idle),
    .o_done(tree_done),
    .o_error(tree_error),
    .o_err_class(tree_err_class),
    .o_err_elem(tree_err_elem),
    .o_err_back(tree_err_back),
    .o_sao(tree_sao),
    .o_depth_skip(tree_depth_skip)
  );

  assign o_first_valid = state_r == D_TREE && o_tu_push && tree_first_valid;

  // the four streams carry one record each
  function automatic void push_all(input rec_kind_e kind, input ctu_info_t info, output cu_rec_t cu,
                                   output pred_rec_t pred, output lf_rec_t lf, output tu_rec_t tu);
    cu = '{kind: kind, payload: CU_PAYLOAD_W'(info)};
    pred = '{kind: kind, beat_kind: PRED_CU, payload: FRAME_W'(info)};
    lf = '{kind: kind, beat_kind: LF_SAO, payload: LF_PAYLOAD_W'(info)};
    tu = '{kind: kind, beat_kind: TU_HEADER, payload: TU_PAYLOAD_W'(info)};
  endfunction

  function automatic bin_req_t ctl_request(input bin_op_e op);
    bin_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.op = op;
    req.count = op == BIN_TERMINATE ? 5'd1 : 5'd0;
    return req;
  endfunction

  always_comb begin
    state_nxt = state_r;
    req_nxt = req_r;
    dep_valid_nxt = dep_valid_r;
    clean_nxt = clean_r;
    seg_first_nxt = seg_first_r;
    new_tile_nxt = new_tile_r;
    new_row_nxt = new_row_r;
    wpp_save_nxt = wpp_save_r;
    qp_reset_nxt = qp_reset_r;
    substream_nxt = substream_r;
    data_start_nxt = start_load_r ? escaped_r - 1'b1 : data_start_r;
    start_load_nxt = 1'b0;
    slice_rs_nxt = slice_rs_r;
    ended_nxt = ended_r;
    ended_rs_nxt = ended_rs_r;
    above_nxt = above_r;
    left_nxt = left_r;
    right_nxt = right_r;
    prev_above_nxt = prev_above_r;
    info_nxt = info_r;
    err_valid_nxt = 1'b0;
    err_nxt = err_r;
    progress_valid_nxt = 1'b0;
    progress_nxt = progress_r;
    o_seg_done = 1'b0;
    o_pos_step = 1'b0;
    o_cu_push = 1'b0;
    o_pred_push = 1'b0;
    o_lf_push = 1'b0;
    o_tu_push = 1'b0;
    o_cu = '0;
    o_pred = '0;
    o_lf = '0;
    o_tu = '0;
    o_stall = 1'b0;
    tree_start = 1'b0;
    tree_abort = 1'b0;
    o_line_rd_en = 1'b0;
    o_line_rd_addr = LINE_ADDR_W'(i_pos.x);
    o_line_wr_en = 1'b0;
    o_line_wr_data = '0;
    o_entry_rd_en = 1'b0;
    o_entry_rd_addr = 9'(substream_r);

    err_nxt.job = i_job;
    err_nxt.slice_addr = slice_rs_r;
    // from end_of_slice_segment_flag to the next CTU's data, a record names the CTU that ended
    err_nxt.ctb_addr = ended_r ? ended_rs_r : i_pos.rs;
    err_nxt.nal_offset = i_rsp_nal_offset;
    err_nxt.bit_offset = ack ? i_rsp_bit_pos : last_pos_r;

    if (ack) begin
      req_nxt = '0;
    end
    if (i_pic_start) begin
      dep_valid_nxt = 1'b0;
      clean_nxt = 1'b0;
    end
    if (i_conceal_above_valid) begin
      prev_above_nxt = i_line_rd_data;
    end

    case (state_r)
      D_IDLE: begin
        if (i_seg_start) begin
          state_nxt = D_SEG_CHECK;
        end
      end

      // decide whether the segment is decoded
      D_SEG_CHECK: begin
        substream_nxt = '0;
        clean_nxt = 1'b0;
        if (i_skip_slice || i_killed || i_pos.ts != i_segment_addr_ts || (i_dependent && !dep_valid_r)) begin
          state_nxt = D_DROP;
        end else begin
          // concealed CTUs after a segment that ended cleanly, with no segment refused since, were lost with a
          // segment between them; the record is written and the segment decoded
          if (i_gap && clean_r && !i_follows_refused) begin
            err_valid_nxt = 1'b1;
            err_nxt.err_class = ERR_SLICE_ORDER;
            err_nxt.detail = SE_SEGMENT_ADDR;
            err_nxt.slice_addr = i_slice_addr_rs;
            err_nxt.ctb_addr = i_pos.rs;
            err_nxt.nal_offset = i_nal_offset;
            err_nxt.bit_offset = i_addr_bit;
          end
          seg_first_nxt = 1'b1;
          slice_rs_nxt = i_slice_addr_rs;
          ended_nxt = 1'b0;
          qp_reset_nxt = !i_dependent || i_pos.ts == i_pos.tile_first_ts ||
                         (i_entropy_sync && i_pos.x == i_pos.col_start);
          state_nxt = D_LINE_ABOVE;
        end
      end

      // the NAL unit is given back without further checks
      D_DROP: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_FINISH);
        end else if (ack) begin
          dep_valid_nxt = 1'b0;
          o_seg_done = 1'b1;
          state_nxt = D_IDLE;
        end
      end

      // neighbour line reads: above, left, above right
      D_LINE_ABOVE: begin
        o_line_rd_en = 1'b1;
        state_nxt = D_LINE_LEFT;
      end
      D_LINE_LEFT: begin
        o_line_rd_en = 1'b1;
        o_line_rd_addr = i_pos.x == '0 ? '0 : LINE_ADDR_W'(i_pos.x - 1'b1);
        above_nxt = i_line_rd_data;
        state_nxt = D_LINE_RIGHT;
      end
      D_LINE_RIGHT: begin
        o_line_rd_en = 1'b1;
        o_line_rd_addr = i_pos.x + 1'b1 >= i_width_ctbs ? LINE_ADDR_W'(i_pos.x) : LINE_ADDR_W'(i_pos.x + 1'b1);
        left_nxt = i_line_rd_data;
        state_nxt = D_LINE_LAST;
      end
      D_LINE_LAST: begin
        right_nxt = i_line_rd_data;
        state_nxt = D_INFO;
      end
      D_INFO: begin
        info_nxt = '0;
        info_nxt.job = i_job;
        info_nxt.ctb_x = i_pos.x;
        info_nxt.ctb_y = i_pos.y;
        info_nxt.addr_rs = i_pos.rs;
        info_nxt.addr_ts = i_pos.ts;
        info_nxt.slice_addr_rs = i_slice_addr_rs;
        info_nxt.tile_idx = i_pos.tile_idx;
        info_nxt.first_in_slice = seg_first_r;
        info_nxt.first_in_tile = i_pos.ts == i_pos.tile_first_ts;
        info_nxt.last_in_pic = i_pos.ts + 1'b1 == i_size_ctbs;
        info_nxt.avail_left = i_pos.x != i_pos.col_start && !left_r.concealed &&
                              left_r.slice_addr_rs == i_slice_addr_rs;
        info_nxt.avail_up = i_pos.y != i_pos.row_start && !above_r.concealed &&
                            above_r.slice_addr_rs == i_slice_addr_rs;
        info_nxt.avail_up_left = i_pos.x != i_pos.col_start && i_pos.y != i_pos.row_start &&
                                 !prev_above_r.concealed && prev_above_r.slice_addr_rs == i_slice_addr_rs;
        info_nxt.avail_up_right = i_pos.x + 1'b1 < i_pos.col_end && i_pos.y != i_pos.row_start &&
                                  !right_r.concealed && right_r.slice_addr_rs == i_slice_addr_rs;
        info_nxt.tile_left = i_pos.x == i_pos.col_start && i_pos.x != '0;
        info_nxt.tile_top = i_pos.y == i_pos.row_start && i_pos.y != '0;
        info_nxt.filter_left = i_pos.x != '0 && !left_r.concealed &&
                               (i_pos.x != i_pos.col_start || i_lf_across_tiles) &&
                               (left_r.slice_addr_rs == i_slice_addr_rs || i_lf_across_slices);
        info_nxt.filter_top = i_pos.y != '0 && !above_r.concealed &&
                              (i_pos.y != i_pos.row_start || i_lf_across_tiles) &&
                              (above_r.slice_addr_rs == i_slice_addr_rs || i_lf_across_slices);
        if (seg_first_r) begin
          state_nxt = D_CTX;
        end else if (ended_r && substream_r < 10'(i_num_entry_points) && overrun_r) begin
          err_valid_nxt = 1'b1;
          err_nxt.err_class = ERR_RBSP_LEFTOVER;
          err_nxt.detail = SE_ENTRY_POINT;
          state_nxt = D_DROP;
        end else if (new_tile_r || (i_entropy_sync && new_row_r)) begin
          o_entry_rd_en = 1'b1;
          state_nxt = D_SUBSET;
        end else begin
          state_nxt = D_CTU_OPEN;
        end
      end

      // end_of_subset_one_bit, byte_alignment and the entry point
      D_SUBSET: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_TERMINATE);
        end else if (ack) begin
          if (i_rsp_error || !i_rsp_value[0]) begin
            err_valid_nxt = 1'b1;
            err_nxt.err_class = i_rsp_error ? ERR_TRUNCATED : ERR_END_OF_SLICE;
            err_nxt.detail = SE_END_OF_SUBSET;
            state_nxt = D_DROP;
          end else begin
            state_nxt = D_ALIGN;
          end
        end
      end
      D_ALIGN: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_ALIGN);
        end else if (ack) begin
          if (i_rsp_error) begin
            err_valid_nxt = 1'b1;
            err_nxt.err_class = err_class_e'(i_rsp_value);
            err_nxt.detail = SE_ALIGN;
            state_nxt = D_DROP;
          end else begin
            state_nxt = D_ENTRY;
          end
        end
      end
      D_ENTRY: begin
        if (substream_r >= 10'(i_num_entry_points) || escaped_r != entry_target) begin
          err_valid_nxt = 1'b1;
          err_nxt.err_class = ERR_RBSP_LEFTOVER;
          err_nxt.detail = SE_ENTRY_POINT;
          state_nxt = D_DROP;
        end else begin
          substream_nxt = substream_r + 1'b1;
          state_nxt = D_CTX;
        end
      end

      // contexts of the substream: tile start, WPP row start or dependent segment
      D_CTX: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_INIT_CTX);
          req_nxt.slice_qp = i_slice_qp;
          req_nxt.init_type = i_init_type;
          if (i_pos.ts != i_pos.tile_first_ts) begin
            if (i_entropy_sync && i_pos.x == i_pos.col_start) begin
              if (info_r.avail_up_right) begin
                req_nxt.op = BIN_LOAD_WPP;
              end
            end else if (seg_first_r && i_dependent) begin
              req_nxt.op = BIN_LOAD_DEP;
            end
          end
        end else if (ack) begin
          state_nxt = D_ENGINE;
        end
      end
      D_ENGINE: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_INIT_ENGINE);
        end else if (ack) begin
          if (i_rsp_error) begin
            err_valid_nxt = 1'b1;
            err_nxt.err_class = err_class_e'(i_rsp_value);
            err_nxt.detail = SE_ENGINE_INIT;
            state_nxt = D_DROP;
          end else begin
            // the engine has read 9 bits, so the segment data began one byte earlier
            start_load_nxt = seg_first_r;
            state_nxt = D_CTU_OPEN;
          end
        end
      end

      D_CTU_OPEN: begin
        if (all_ready) begin
          o_cu_push = 1'b1;
          o_pred_push = 1'b1;
          o_lf_push = 1'b1;
          o_tu_push = 1'b1;
          push_all(K_CTU, info_r, o_cu, o_pred, o_lf, o_tu);
          tree_start = 1'b1;
          ended_nxt = 1'b0;
          seg_first_nxt = 1'b0;
          state_nxt = D_TREE;
        end else begin
          o_stall = 1'b1;
        end
      end

      D_TREE: begin
        o_cu_push = tree_cu_push;
        o_cu = tree_cu;
        o_pred_push = tree_pred_push;
        o_pred = tree_pred;
        o_lf_push = tree_lf_push;
        o_lf = tree_lf;
        o_tu_push = tree_tu_push;
        o_tu = tree_tu;
        o_stall = tree_stall;
        if (tree_error) begin
          err_valid_nxt = 1'b1;
          err_nxt.err_class = tree_err_class;
          err_nxt.detail = tree_err_elem;
          err_nxt.bit_offset = last_pos_r - BITPOS_W'(tree_err_back);
          state_nxt = D_ABORT;
        end else if (ctu_over_r && !(tree_req.valid && !i_rsp_ack)) begin
          err_valid_nxt = 1'b1;
          err_nxt.err_class = ERR_CTU_BITS;
          err_nxt.detail = SE_CTU_SIZE;
          err_nxt.bit_offset = ctu_start_pos_r;
          tree_abort = 1'b1;
          state_nxt = D_ABORT;
        end else if (tree_done) begin
          state_nxt = D_CTU_CLOSE;
        end
      end

      // the last bins of the CTU may still be in the size pipeline, so the close waits for it
      D_CTU_CLOSE: begin
        if (ctu_over_r) begin
          err_valid_nxt = 1'b1;
          err_nxt.err_class = ERR_CTU_BITS;
          err_nxt.detail = SE_CTU_SIZE;
          err_nxt.bit_offset = ctu_start_pos_r;
          state_nxt = D_ABORT;
        end else if (all_ready && size_wait_r == '0) begin
          o_cu_push = 1'b1;
          o_pred_push = 1'b1;
          o_lf_push = 1'b1;
          o_tu_push = 1'b1;
          push_all(K_CTU_END, '0, o_cu, o_pred, o_lf, o_tu);
          o_line_wr_en = 1'b1;
          o_line_wr_data = '{concealed: 1'b0, slice_addr_rs: i_slice_addr_rs, sao: tree_sao,
                             depth_skip: tree_depth_skip};
          prev_above_nxt = above_r;
          progress_valid_nxt = 1'b1;
          progress_nxt = '{job: i_job, addr_ts: i_pos.ts, concealed: 1'b0, pic_end: 1'b0};
          wpp_save_nxt = i_entropy_sync && i_pos.x == i_pos.col_start + 1'b1;
          state_nxt = D_WPP_SAVE;
        end else begin
          o_stall = 1'b1;
        end
      end
      D_WPP_SAVE: begin
        if (!wpp_save_r) begin
          state_nxt = D_EOS;
        end else if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_SAVE_WPP);
        end else if (ack) begin
          state_nxt = D_EOS;
        end
      end

      // end_of_slice_segment_flag
      D_EOS: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_TERMINATE);
        end else if (ack) begin
          o_pos_step = 1'b1;
          ended_nxt = 1'b1;
          ended_rs_nxt = i_pos.rs;
          new_tile_nxt = i_step_new_tile;
          new_row_nxt = i_step_new_row;
          qp_reset_nxt = i_step_new_tile || (i_entropy_sync && i_step_new_row);
          if (i_rsp_error) begin
            err_valid_nxt = 1'b1;
            err_nxt.err_class = ERR_TRUNCATED;
            err_nxt.detail = SE_END_OF_SLICE;
            state_nxt = D_DROP;
          end else if (i_rsp_value[0]) begin
            state_nxt = D_DEP_SAVE;
          end else begin
            state_nxt = D_NEXT;
          end
        end
      end
      D_NEXT: begin
        o_entry_rd_en = 1'b1;
        if (i_pos.ts == i_end_addr_ts || i_pos.ts >= i_size_ctbs) begin
          err_valid_nxt = 1'b1;
          err_nxt.err_class = ERR_END_OF_SLICE;
          err_nxt.detail = SE_SLICE_BOUND;
          state_nxt = D_DROP;
        end else begin
          state_nxt = D_LINE_ABOVE;
        end
      end
      D_DEP_SAVE: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_SAVE_DEP);
        end else if (ack) begin
          state_nxt = D_FINISH;
        end
      end
      D_FINISH: begin
        if (!req_r.valid) begin
          req_nxt = ctl_request(BIN_FINISH);
        end else if (ack) begin
          if (i_rsp_error || substream_r != 10'(i_num_entry_points)) begin
            err_valid_nxt = 1'b1;
            err_nxt.err_class = ERR_RBSP_LEFTOVER;
            err_nxt.detail = i_rsp_error ? SE_TRAILING : SE_ENTRY_POINT;
          end else begin
            clean_nxt = 1'b1;
          end
          dep_valid_nxt = 1'b1;
          o_seg_done = 1'b1;
          state_nxt = D_IDLE;
        end
      end

      // abort of the CTU in progress
      D_ABORT: begin
        tree_abort = 1'b1;
        if (all_ready) begin
          o_cu_push = 1'b1;
          o_pred_push = 1'b1;
          o_lf_push = 1'b1;
          o_tu_push = 1'b1;
          push_all(K_ABORT, '0, o_cu, o_pred, o_lf, o_tu);
          dep_valid_nxt = 1'b0;
          state_nxt = D_ABORT_WAIT;
        end else begin
          o_stall = 1'b1;
        end
      end
      D_ABORT_WAIT: begin
        // the residual parser must finish its block before the NAL unit is given back
        if (i_tu_empty && !i_resid_busy && !tree_req.valid) begin
          state_nxt = D_DROP;
        end
      end

      default: begin
        state_nxt = D_IDLE;
      end
    endcase

    // watchdog and kill, once no request is outstanding: no record of this cycle goes out
    if (stopped) begin
      tree_abort = 1'b1;
      req_nxt = '0;
      err_valid_nxt = 1'b0;
      tree_start = 1'b0;
      o_cu_push = 1'b0;
      o_pred_push = 1'b0;
      o_lf_push = 1'b0;
      o_tu_push = 1'b0;
      o_line_wr_en = 1'b0;
      progress_valid_nxt = 1'b0;
      o_pos_step = 1'b0;
      state_nxt = state_r inside {D_TREE, D_CTU_CLOSE} ? D_ABORT : D_DROP;
    end
  end

  // a request is never withdrawn, so a stop waits for the outstanding one to complete
  assign want_stop = (i_abort_hit || i_killed || stop_pending_r) &&
                     !(state_r inside {D_IDLE, D_SEG_CHECK, D_DROP, D_ABORT, D_ABORT_WAIT, D_FINISH});
  assign stopped = want_stop && !(o_bin_req.valid && !i_rsp_ack);

  // bits of the CTU in work against 5 x RawCtuBits / 3
  always_comb begin
    raw_factor = 8'(2 * i_bit_depth_luma) + 8'(i_bit_depth_chroma);
    raw_bits = (BITPOS_W + 2)'(raw_factor) << (2 * i_log2_ctb - 3'd1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= D_IDLE;
      req_r <= '0;
      dep_valid_r <= 1'b0;
      clean_r <= 1'b0;
      seg_first_r <= 1'b0;
      new_tile_r <= 1'b0;
      new_row_r <= 1'b0;
      wpp_save_r <= 1'b0;
      qp_reset_r <= 1'b0;
      substream_r <= '0;
      start_load_r <= 1'b0;
      ended_r <= 1'b0;
      err_valid_r <= 1'b0;
      progress_valid_r <= 1'b0;
      ctu_over_r <= 1'b0;
      ctu_age_r <= '0;
      size_wait_r <= '0;
      resid_ack_r <= 1'b0;
      stop_pending_r <= 1'b0;
    end else begin
      stop_pending_r <= want_stop && !stopped;
      state_r <= state_nxt;
      req_r <= req_nxt;
      dep_valid_r <= dep_valid_nxt;
      clean_r <= clean_nxt;
      seg_first_r <= seg_first_nxt;
      new_tile_r <= new_tile_nxt;
      new_row_r <= new_row_nxt;
      wpp_save_r <= wpp_save_nxt;
      qp_reset_r <= qp_reset_nxt;
      substream_r <= substream_nxt;
      start_load_r <= start_load_nxt;
      ended_r <= ended_nxt;
      // the data of a killed job ends wherever its fetch stood, so nothing found in it is recorded
      err_valid_r <= err_valid_nxt && !i_killed;
      progress_valid_r <= progress_valid_nxt;
      resid_ack_r <= i_resid_rsp_ack;
      size_wait_r <= (i_rsp_ack || i_resid_rsp_ack) ? 3'd4 : (size_wait_r == '0 ? '0 : size_wait_r - 3'd1);
      // the size pipeline holds the new CTU's figure three cycles after it opens
      ctu_age_r <= state_r == D_CTU_OPEN ? 2'd0 : (ctu_age_r == 2'd3 ? 2'd3 : ctu_age_r + 2'd1);
      ctu_over_r <= state_r inside {D_TREE, D_CTU_CLOSE} && (ctu_over_r || (ctu_age_r == 2'd3 && ctu_weighted_r > ctu_limit_r));
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    data_start_r <= data_start_nxt;
    escaped_r <= i_rsp_escaped;
    slice_rs_r <= slice_rs_nxt;
    ended_rs_r <= ended_rs_nxt;
    above_r <= above_nxt;
    left_r <= left_nxt;
    right_r <= right_nxt;
    prev_above_r <= prev_above_nxt;
    info_r <= info_nxt;
    err_r <= err_nxt;
    progress_r <= progress_nxt;
    // nv_resid's bins are taken a cycle late, and an own ack in that cycle is the newer one
    resid_pos_r <= i_resid_rsp_bit_pos;
    if (i_rsp_ack && (req_r.valid || tree_req.valid)) begin
      last_pos_r <= i_rsp_bit_pos;
    end else if (resid_ack_r) begin
      last_pos_r <= resid_pos_r;
    end
    if (state_r == D_CTU_OPEN) begin
      ctu_start_pos_r <= last_pos_r;
    end
    ctu_used_r <= last_pos_r - ctu_start_pos_r;
    if (state_r == D_NEXT) begin
      eos_escaped_r <= escaped_r;
      eos_partial_r <= last_pos_r[2:0] != '0;
    end
    // the last bit read lies in the next substream's first byte or after it
    overrun_r <= eos_escaped_r > entry_target || (eos_escaped_r == entry_target && eos_partial_r);
    ctu_weighted_r <= (BITPOS_W + 2)'(ctu_used_r) + ((BITPOS_W + 2)'(ctu_used_r) << 1);
    ctu_limit_r <= (raw_bits << 2) + raw_bits;
  end

  // both requests are all zero while not valid, so an OR picks the valid one without a wide select at the
  // start of the bin loop
  assign o_bin_req = req_r | tree_req;
  assign o_active = state_r != D_IDLE;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_progress_valid = progress_valid_r;
  assign o_progress = progress_r;

`ifndef SYNTHESIS
  property p_tree_idle_outside_ctu;
    @(posedge i_clk) disable iff (!i_rst_n) !(state_r inside {D_TREE, D_ABORT, D_ABORT_WAIT}) |-> tree_idle;
  endproperty
  assert property (p_tree_idle_outside_ctu);

  property p_one_requester;
    @(posedge i_clk) disable iff (!i_rst_n) !(req_r.valid && tree_req.valid);
  endproperty
  assert property (p_one_requester);

  property p_idle_requests_zero;
    @(posedge i_clk) disable iff (!i_rst_n) (req_r.valid || req_r == '0) && (tree_req.valid || tree_req == '0);
  endproperty
  assert property (p_idle_requests_zero);

  property p_ctl_req_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (req_r.valid && !i_rsp_ack) |=> $stable(req_r);
  endproperty
  assert property (p_ctl_req_held);

  property p_position_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == D_TREE) |-> (i_pos.ts < i_size_ctbs && i_pos.y < i_pos.row_end);
  endproperty
  assert property (p_position_bound);

  property p_tree_only_in_ctu;
    @(posedge i_clk) disable iff (!i_rst_n) (tree_cu_push || tree_tu_push) |-> (state_r == D_TREE);
  endproperty
  assert property (p_tree_only_in_ctu);

  property p_segment_starts_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_seg_start |-> (state_r == D_IDLE);
  endproperty
  assert property (p_segment_starts_idle);
`endif

endmodule
