module nv_intra
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_pred_valid,
  output logic o_pred_ready,
  input  nv_pkg::pred_rec_t i_pred,
  input  logic i_resid_valid,
  output logic o_resid_ready,
  input  nv_pkg::resid_rec_t i_resid,
  input  logic i_ipred_valid,
  output logic o_ipred_ready,
  input  nv_pkg::ipred_rec_t i_ipred,
  output logic o_recon_valid,
  input  logic i_recon_ready,
  output nv_pkg::recon_rec_t o_recon,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  localparam int unsigned SW          = MAX_BIT_DEPTH;
  localparam int unsigned IPRED_DEPTH = 8;
  localparam int unsigned PRED_DEPTH  = 64;
  localparam int unsigned RESID_DEPTH = 64;

  typedef logic [SW-1:0] pix_t;

  // input FIFOs

  logic       pred_valid;
  logic       pred_pop;
  pred_rec_t  pred_head;
  logic       resid_valid;
  logic       resid_pop;
  resid_rec_t resid_head;
  logic       ipred_valid;
  logic       ipred_pop;
  ipred_rec_t ipred_head;
  logic [$clog2(PRED_DEPTH+1)-1:0] pred_count;
  logic [$clog2(RESID_DEPTH+1)-1:0] resid_count;
  logic [$clog2(IPRED_DEPTH+1)-1:0] ipred_count;

  nv_intra_queue #(
    .WIDTH($bits(pred_rec_t)),
    .DEPTH(PRED_DEPTH)
  ) u_pred_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_pred_valid),
    .o_push_ready(o_pred_ready),
    .i_push_data(i_pred),
    .o_pop_valid(pred_valid),
    .i_pop_ready(pred_pop),
    .o_pop_data(pred_head),
    .o_count(pred_count)
  );

  nv_intra_queue #(
    .WIDTH($bits(resid_rec_t)),
    .DEPTH(RESID_DEPTH)
  ) u_resid_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_resid_valid),
    .o_push_ready(o_resid_ready),
    .i_push_data(i_resid),
    .o_pop_valid(resid_valid),
    .i_pop_ready(resid_pop),
    .o_pop_data(resid_head),
    .o_count(resid_count)
  );

  nv_fifo #(
    .WIDTH($bits(ipred_rec_t)),
    .DEPTH(IPRED_DEPTH)
  ) u_ipred_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_ipred_valid),
    .o_push_ready(o_ipred_ready),
    .i_push_data(i_ipred),
    .o_pop_valid(ipred_valid),
    .i_pop_ready(ipred_pop),
    .o_pop_data(ipred_head),
    .o_count(ipred_count)
  );

  logic [PARAM_IDX_W-1:0] pic_index;
  logic [PARAM_W-1:0]     pic_word;
  ctu_info_t   head_ctu;
  pred_tu_t    head_tu;
  resid_tu_t   head_resid;
  ipred_pu_t   head_pu;
  logic [3:0]  head_cu_x;
  logic [3:0]  head_cu_y;
  logic [2:0]  head_cu_log2;
  pred_mode_e  head_cu_mode;

  assign pic_word     = pred_head.payload[PARAM_W-1:0];
  assign pic_index    = pred_head.payload[PARAM_W +: PARAM_IDX_W];
  assign head_ctu     = ctu_info_t'(pred_head.payload[CTU_INFO_W-1:0]);
  assign head_tu      = pred_tu_t'(pred_head.payload[$bits(pred_tu_t)-1:0]);
  assign head_resid   = resid_tu_t'(resid_head.payload[$bits(resid_tu_t)-1:0]);
  assign head_pu      = ipred_pu_t'(ipred_head.payload[$bits(ipred_pu_t)-1:0]);
  // CU position in 4x4 units
  assign head_cu_x    = pred_head.payload[LSB_CU_X + 2 +: 4];
  assign head_cu_y    = pred_head.payload[LSB_CU_Y + 2 +: 4];
  assign head_cu_log2 = pred_head.payload[LSB_CU_LOG2 +: 3];
  assign head_cu_mode = pred_mode_e'(pred_head.payload[LSB_CU_MODE +: 2]);

  logic pred_is_cu;
  logic pred_is_tu;
  logic resid_is_row;
  logic resid_is_tu;
  logic ipred_is_pu;
  logic ipred_is_sample;

  assign pred_is_cu      = pred_valid && pred_head.kind == K_DATA && pred_head.beat_kind == PRED_CU;
  assign pred_is_tu      = pred_valid && pred_head.kind == K_DATA && pred_head.beat_kind == PRED_TU;
  assign resid_is_row    = resid_valid && resid_head.kind == K_DATA && resid_head.beat_kind == RESID_ROW;
  assign resid_is_tu     = resid_valid && resid_head.kind == K_DATA && resid_head.beat_kind == RESID_TU;
  assign ipred_is_pu     = ipred_valid && ipred_head.kind == K_DATA && ipred_head.beat_kind == IPRED_PU;
  assign ipred_is_sample = ipred_valid && ipred_head.kind == K_DATA && ipred_head.beat_kind == IPRED_SAMPLE;

  // picture, CTU and CU context from the sequencer
  logic        ctu_start;
  logic        cu_active;
  logic        inter_active;
  logic        inter_done;
  logic        abort;
  logic [12:0] width;
  logic [11:0] height;
  logic [3:0]  depth_luma;
  logic [3:0]  depth_chroma;
  logic        strong_smoothing;
  logic        constrained;
  logic [CTB_X_W-1:0] ctb_x;
  logic [CTB_Y_W-1:0] ctb_y;
  logic        avail_left;
  logic        avail_up;
  logic        avail_up_left;
  logic        avail_up_right;
  logic        cur_buf;
  logic [6:0]  ctb_size;
  logic [12:0] origin_x;
  logic [11:0] origin_y;
  logic [6:0]  rows_in_pic;
  logic [6:0]  columns_in_pic;
  logic [3:0]  cu_x;
  logic [3:0]  cu_y;
  logic [2:0]  cu_log2;
  pred_mode_e  cu_mode;

  // decoded and intra-coded 4x4 luma units of the CTB
  logic [15:0][15:0] decoded;
  logic [15:0][15:0] intra;

  // CTB buffers
  logic [1:0]        buf_busy;
  logic [1:0][7:0][SW-1:0] buf_rd_data;

  // the output side reads the other buffer over its own ports
  logic              out_rd_en;
  comp_e             out_rd_plane;
  logic [5:0]        out_rd_x;
  logic [5:0]        out_rd_y;
  logic              out_rd_pair;
  logic              out_buffer;

  // dispatch of blocks, reference builders and the forwarding registers
  logic        dispatch_take;
  logic        dispatch_room;
  logic        dispatch_empty;
  logic        dispatch_busy;
  logic        promote;
  logic        cu_take;
  logic        ref_req_valid;
  seg_req_t    ref_req;
  pix_t [3:0]  seg_data;
  logic [3:0]  seg_avail;
  recon_block_t promote_block;
  logic        tu_start_issue;
  logic [5:0]  promote_mode;
  logic        promote_ref;
  pix_t [1:0][64:0] ref_top;
  pix_t [1:0][64:0] ref_left;
  pix_t [1:0][31:0] ref_neg;
  pix_t [1:0]  ref_dc;
  logic [1:0]  tu_ref_busy;
  logic [1:0]  tu_held;
  recon_block_t [1:0] tu_held_block;
  logic [2:0]  fwd_done;
  logic [2:0][5:0] fwd_px;
  logic [2:0][5:0] fwd_py;
  pix_t [2:0][3:0] fwd_column;
  pix_t [2:0][3:0] fwd_row;

  // neighbours: above line, left column, corners and the copy-out at the end of a CTU
  logic        out_cmd_push;
  out_cmd_t    out_cmd_data;
  logic        corner_start;
  logic        corner_done;
  logic        copy_start;
  logic        copy_done;
  logic        nbr_rd_en;
  comp_e       nbr_rd_plane;
  logic [5:0]  nbr_rd_x;
  logic [5:0]  nbr_rd_y;
  logic        nbr_rd_column;
  logic        cur_wr_en;
  comp_e       cur_wr_plane;
  logic [5:0]  cur_wr_x;
  logic [5:0]  cur_wr_y;
  logic        cur_wr_pair;
  logic [3:0]  cur_wr_len;
  pix_t [7:0]  cur_wr_data;

  nv_intra_nbr #(
    .SW(SW),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_nbr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ctb_x(ctb_x),
    .i_ctb_y(ctb_y),
    .i_avail_left(avail_left),
    .i_avail_up(avail_up),
    .i_avail_up_left(avail_up_left),
    .i_avail_up_right(avail_up_right),
    .i_origin_x(origin_x),
    .i_origin_y(origin_y),
    .i_ctb_size(ctb_size),
    .i_rows_in_pic(rows_in_pic),
    .i_columns_in_pic(columns_in_pic),
    .i_width(width),
    .i_height(height),
    .i_constrained(constrained),
    .i_decoded(decoded),
    .i_intra(intra),
    .i_corner_start(corner_start),
    .o_corner_done(corner_done),
    .i_copy_start(copy_start),
    .o_copy_done(copy_done),
    .i_handover(out_cmd_push && !out_cmd_data.pic_end),
    .i_pic_end(out_cmd_push && out_cmd_data.pic_end),
    .i_req_valid(ref_req_valid),
    .i_req(ref_req),
    .o_seg_data(seg_data),
    .o_seg_avail(seg_avail),
    .o_buf_rd_en(nbr_rd_en),
    .o_buf_rd_plane(nbr_rd_plane),
    .o_buf_rd_x(nbr_rd_x),
    .o_buf_rd_y(nbr_rd_y),
    .o_buf_rd_column(nbr_rd_column),
    .i_buf_rd_data(buf_rd_data[cur_buf]),
    .i_wr_en(cur_wr_en),
    .i_wr_plane(cur_wr_plane),
    .i_wr_x(cur_wr_x),
    .i_wr_y(cur_wr_y),
    .i_wr_pair(cur_wr_pair),
    .i_wr_len(cur_wr_len),
    .i_wr_data(cur_wr_data)
  );

  // prediction and reconstruction of one block
  logic        tu_ready;
  logic        tu_hold_inter;
  comp_e       recon_wr_plane;
  logic [3:0]  recon_wr_len;
  tu_kind_e    last_kind;
  comp_e       last_plane;
  logic [5:0]  last_px;
  logic [5:0]  last_py;
  logic [2:0]  last_log2;
  logic        recon_last;
  logic        recon_wants_resid;
  logic        tu_idle;
  logic        tu_resid_pop;
  logic        inter_rd_en;
  comp_e       inter_rd_plane;
  logic [3:0]  inter_rd_len;
  logic [5:0]  inter_rd_x;
  logic [5:0]  inter_rd_y;
  logic        recon_wr_en;
  logic [5:0]  recon_wr_x;
  logic [5:0]  recon_wr_y;
  pix_t [7:0]  recon_data;

  nv_intra_dispatch #(
    .SW(SW)
  ) u_dispatch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_active(cu_active),
    .i_abort(abort),
    .i_take(dispatch_take),
    .i_tu(head_tu),
    .i_cu_mode(cu_mode),
    .o_room(dispatch_room),
    .o_empty(dispatch_empty),
    .i_ctb_size(ctb_size),
    .i_depth_luma(depth_luma),
    .i_depth_chroma(depth_chroma),
    .i_strong(strong_smoothing),
    .i_tu_ready(tu_ready),
    .i_held(tu_held),
    .i_held_block(tu_held_block),
    .i_hold_inter(tu_hold_inter),
    .i_ref_busy(tu_ref_busy),
    .i_fwd_done(fwd_done),
    .i_fwd_px(fwd_px),
    .i_fwd_py(fwd_py),
    .i_fwd_column(fwd_column),
    .i_fwd_row(fwd_row),
    .o_req_valid(ref_req_valid),
    .o_req(ref_req),
    .i_seg_data(seg_data),
    .i_seg_avail(seg_avail),
    .o_promote(promote),
    .o_block(promote_block),
    .o_start_issue(tu_start_issue),
    .o_mode(promote_mode),
    .o_ref(promote_ref),
    .o_top(ref_top),
    .o_left(ref_left),
    .o_neg(ref_neg),
    .o_dc(ref_dc),
    .o_busy(dispatch_busy)
  );

  nv_intra_tu #(
    .SW(SW)
  ) u_tu (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(promote),
    .i_block(promote_block),
    .i_start_issue(tu_start_issue),
    .i_mode(promote_mode),
    .i_ref(promote_ref),
    .i_flush(abort),
    .i_top(ref_top),
    .i_left(ref_left),
    .i_neg(ref_neg),
    .i_dc(ref_dc),
    .o_ref_busy(tu_ref_busy),
    .i_resid_tu_valid(resid_is_tu),
    .i_resid_tu(head_resid),
    .i_resid_valid(resid_is_row),
    .i_resid(resid_head.payload),
    .o_resid_pop(tu_resid_pop),
    .o_rd_en(inter_rd_en),
    .o_rd_plane(inter_rd_plane),
    .o_rd_len(inter_rd_len),
    .o_rd_x(inter_rd_x),
    .o_rd_y(inter_rd_y),
    .i_rd_data(buf_rd_data[cur_buf]),
    .o_wr_en(recon_wr_en),
    .o_wr_plane(recon_wr_plane),
    .o_wr_x(recon_wr_x),
    .o_wr_y(recon_wr_y),
    .o_wr_len(recon_wr_len),
    .o_wr_data(recon_data),
    .o_last(recon_last),
    .o_last_kind(last_kind),
    .o_last_plane(last_plane),
    .o_last_px(last_px),
    .o_last_py(last_py),
    .o_last_log2(last_log2),
    .o_hold_inter(tu_hold_inter),
    .o_held(tu_held),
    .o_held_block(tu_held_block),
    .o_ready(tu_ready),
    .o_wants_resid(recon_wants_resid),
    .o_idle(tu_idle)
  );

  nv_intra_fwd #(
    .SW(SW)
  ) u_fwd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(ctu_start),
    .i_wr_en(recon_wr_en),
    .i_wr_small(last_log2 == 3'd2),
    .i_wr_plane(recon_wr_plane),
    .i_wr_px(last_px),
    .i_wr_py(last_py),
    .i_wr_row(2'(recon_wr_y - last_py)),
    .i_wr_data(recon_data[3:0]),
    .o_done(fwd_done),
    .o_px(fwd_px),
    .o_py(fwd_py),
    .o_column(fwd_column),
    .o_row(fwd_row)
  );

  // main sequencer

  logic        pu_open;
  logic        inter_cu_last;
  logic        inter_write;
  comp_e       inter_wr_plane;
  logic [5:0]  inter_wr_x;
  logic [5:0]  inter_wr_y;
  logic        inter_wr_pair;
  logic [3:0]  inter_wr_len;
  pix_t [7:0]  inter_wr_data;
  logic        out_cmd_ready;
  logic        buf_release;
  logic        buf_release_index;

  // CTU sequencer
  nv_intra_seq u_seq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pred_valid(pred_valid),
    .i_pred_kind(pred_head.kind),
    .i_resid_valid(resid_valid),
    .i_resid_kind(resid_head.kind),
    .i_ipred_valid(ipred_valid),
    .i_ipred_kind(ipred_head.kind),
    .i_pred_is_cu(pred_is_cu),
    .i_pred_is_tu(pred_is_tu),
    .i_resid_is_row(resid_is_row),
    .i_ipred_is_pu(ipred_is_pu),
    .i_ipred_is_sample(ipred_is_sample),
    .i_head_ctu(head_ctu),
    .i_head_cu_x(head_cu_x),
    .i_head_cu_y(head_cu_y),
    .i_head_cu_log2(head_cu_log2),
    .i_head_cu_mode(head_cu_mode),
    .i_pic_index(pic_index),
    .i_pic_word(pic_word),
    .o_pred_pop(pred_pop),
    .o_resid_pop(resid_pop),
    .o_ipred_pop(ipred_pop),
    .i_tu_resid_pop(tu_resid_pop),
    .i_tu_idle(tu_idle),
    .i_recon_wants_resid(recon_wants_resid),
    .i_dispatch_room(dispatch_room),
    .i_dispatch_empty(dispatch_empty),
    .i_dispatch_busy(dispatch_busy),
    .i_buf_busy(buf_busy),
    .i_corner_done(corner_done),
    .i_copy_done(copy_done),
    .i_out_cmd_ready(out_cmd_ready),
    .i_pu_open(pu_open),
    .i_inter_cu_last(inter_cu_last),
    .o_ctu_start(ctu_start),
    .o_cu_active(cu_active),
    .o_inter_active(inter_active),
    .o_inter_done(inter_done),
    .o_abort(abort),
    .o_dispatch_take(dispatch_take),
    .o_cu_take(cu_take),
    .o_corner_start(corner_start),
    .o_copy_start(copy_start),
    .o_out_cmd_push(out_cmd_push),
    .o_out_cmd(out_cmd_data),
    .o_width(width),
    .o_height(height),
    .o_depth_luma(depth_luma),
    .o_depth_chroma(depth_chroma),
    .o_strong(strong_smoothing),
    .o_constrained(constrained),
    .o_ctb_x(ctb_x),
    .o_ctb_y(ctb_y),
    .o_avail_left(avail_left),
    .o_avail_up(avail_up),
    .o_avail_up_left(avail_up_left),
    .o_avail_up_right(avail_up_right),
    .o_cur_buf(cur_buf),
    .o_ctb_size(ctb_size),
    .o_origin_x(origin_x),
    .o_origin_y(origin_y),
    .o_rows_in_pic(rows_in_pic),
    .o_columns_in_pic(columns_in_pic),
    .o_cu_x(cu_x),
    .o_cu_y(cu_y),
    .o_cu_log2(cu_log2),
    .o_cu_mode(cu_mode)
  );

  nv_intra_map u_map (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(ctu_start),
    .i_cu_take(cu_take),
    .i_cu_mode(head_cu_mode),
    .i_cu_x(head_cu_x),
    .i_cu_y(head_cu_y),
    .i_cu_log2(head_cu_log2),
    .i_inter_done(inter_done),
    .i_inter_x(cu_x),
    .i_inter_y(cu_y),
    .i_inter_log2(cu_log2),
    .i_block_done(recon_last && last_kind == KIND_INTRA && last_plane == COMP_Y),
    .i_block_x(last_px),
    .i_block_y(last_py),
    .i_block_log2(last_log2),
    .o_decoded(decoded),
    .o_intra(intra)
  );

  // inter prediction samples into the buffer
  nv_intra_inter #(
    .SW(SW)
  ) u_inter (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_active(inter_active),
    .i_pu_valid(ipred_is_pu),
    .i_sample_valid(ipred_is_sample),
    .i_abort(ipred_head.kind == K_ABORT),
    .i_pu(head_pu),
    .i_payload(ipred_head.payload),
    .o_pu_open(pu_open),
    .o_cu_last(inter_cu_last),
    .o_wr_en(inter_write),
    .o_wr_plane(inter_wr_plane),
    .o_wr_x(inter_wr_x),
    .o_wr_y(inter_wr_y),
    .o_wr_pair(inter_wr_pair),
    .o_wr_len(inter_wr_len),
    .o_wr_data(inter_wr_data)
  );

  // CTB buffers and their ports
  nv_intra_ctb_pair #(
    .SW(SW)
  ) u_ctb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cur_buf(cur_buf),
    .o_busy(buf_busy),
    .i_nbr_rd_en(nbr_rd_en),
    .i_nbr_rd_plane(nbr_rd_plane),
    .i_nbr_rd_x(nbr_rd_x),
    .i_nbr_rd_y(nbr_rd_y),
    .i_nbr_rd_column(nbr_rd_column),
    .i_inter_rd_en(inter_rd_en),
    .i_inter_rd_plane(inter_rd_plane),
    .i_inter_rd_x(inter_rd_x),
    .i_inter_rd_y(inter_rd_y),
    .i_inter_rd_len(inter_rd_len),
    .i_recon_wr_en(recon_wr_en),
    .i_recon_wr_plane(recon_wr_plane),
    .i_recon_wr_x(recon_wr_x),
    .i_recon_wr_y(recon_wr_y),
    .i_recon_wr_len(recon_wr_len),
    .i_recon_wr_data(recon_data),
    .i_copy_wr_en(inter_write),
    .i_copy_wr_plane(inter_wr_plane),
    .i_copy_wr_x(inter_wr_x),
    .i_copy_wr_y(inter_wr_y),
    .i_copy_wr_pair(inter_wr_pair),
    .i_copy_wr_len(inter_wr_len),
    .i_copy_wr_data(inter_wr_data),
    .i_out_rd_en(out_rd_en),
    .i_out_buffer(out_buffer),
    .i_out_rd_plane(out_rd_plane),
    .i_out_rd_x(out_rd_x),
    .i_out_rd_y(out_rd_y),
    .i_out_rd_pair(out_rd_pair),
    .o_rd_data(buf_rd_data),
    .o_cur_wr_en(cur_wr_en),
    .o_cur_wr_plane(cur_wr_plane),
    .o_cur_wr_x(cur_wr_x),
    .o_cur_wr_y(cur_wr_y),
    .o_cur_wr_pair(cur_wr_pair),
    .o_cur_wr_len(cur_wr_len),
    .o_cur_wr_data(cur_wr_data),
    .i_handover(out_cmd_push && !out_cmd_data.pic_end),
    .i_release(buf_release),
    .i_release_buffer(buf_release_index)
  );

  // output of finished CTBs
  nv_intra_out #(
    .SW(SW)
  ) u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cmd_valid(out_cmd_push),
    .o_cmd_ready(out_cmd_ready),
    .i_cmd(out_cmd_data),
    .o_rd_en(out_rd_en),
    .o_rd_plane(out_rd_plane),
    .o_rd_x(out_rd_x),
    .o_rd_y(out_rd_y),
    .o_rd_pair(out_rd_pair),
    .o_rd_buffer(out_buffer),
    .i_rd_data(buf_rd_data),
    .o_release(buf_release),
    .o_release_buffer(buf_release_index),
    .o_recon_valid(o_recon_valid),
    .i_recon_ready(i_recon_ready),
    .o_recon(o_recon)
  );

  // the unit finds no bitstream error of its own
  assign o_err_valid = 1'b0;
  assign o_err       = '0;

`ifndef SYNTHESIS
  property p_bit_depth_in_build;
    @(posedge i_clk) disable iff (!i_rst_n) promote |-> (int'(depth_luma) <= MAX_BIT_DEPTH && int'(depth_chroma) <= MAX_BIT_DEPTH);
  endproperty
  assert property (p_bit_depth_in_build);

  property p_counts_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      int'(pred_count) <= PRED_DEPTH && int'(resid_count) <= RESID_DEPTH && int'(ipred_count) <= IPRED_DEPTH;
  endproperty
  assert property (p_counts_in_range);

`endif

endmodule
