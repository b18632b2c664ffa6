module nv_ctu
  import nv_pkg::*;
  import nv_ctu_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_slice_valid,
  output logic o_slice_ready,
  input  nv_pkg::slice_rec_t i_slice,
  output nv_pkg::bin_req_t o_bin_req,
  input  nv_pkg::bin_rsp_t i_bin_rsp,
  output logic o_tu_cmd_valid,
  input  logic i_tu_cmd_ready,
  output nv_pkg::tu_rec_t o_tu_cmd,
  output logic o_resid_first_valid,
  output nv_pkg::bin_req_t o_resid_first_req,
  input  logic i_resid_busy,
  input  logic i_resid_bin_ack,
  input  logic [nv_pkg::BITPOS_W-1:0] i_resid_bin_pos,
  output logic o_cu_valid,
  input  logic i_cu_ready,
  output nv_pkg::cu_rec_t o_cu,
  output logic o_pred_valid,
  input  logic i_pred_ready,
  output nv_pkg::pred_rec_t o_pred,
  output logic o_lf_valid,
  input  logic i_lf_ready,
  output nv_pkg::lf_rec_t o_lf,
  output logic o_progress_valid,
  output nv_pkg::ctu_progress_t o_progress,
  output logic o_held,
  output logic o_conceal_query_valid,
  input  logic i_conceal_query_ready,
  output nv_pkg::conceal_query_t o_conceal_query,
  input  logic i_conceal_rsp_valid,
  input  nv_pkg::conceal_rsp_t i_conceal_rsp,
  input  logic i_abort_valid,
  input  nv_pkg::job_t i_abort,
  input  logic i_kill_valid,
  input  nv_pkg::job_t i_kill,
  input  logic i_job_start_valid,
  input  nv_pkg::job_t i_job_start,
  output logic o_killed,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  localparam int unsigned LINE_DEPTH   = MAX_PIC_WIDTH / 16;
  localparam int unsigned LINE_ADDR_W  = $clog2(LINE_DEPTH);
  localparam int unsigned LINE_W       = $bits(line_entry_t);
  localparam int unsigned ENTRY_DEPTH  = 512;
  localparam int unsigned ENTRY_ADDR_W = $clog2(ENTRY_DEPTH);

  // the whole parameter records are kept; this unit reads some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t    pic_r;
  slice_param_t  slice_r;
  /* verilator lint_on UNUSEDSIGNAL */
  ctb_pos_t      pos_r;
  tree_cfg_t     tree_cfg;
  logic          step_new_tile;
  logic          step_new_row;
  logic [7:0]    rem_w;
  logic [7:0]    rem_h;
  logic          abort_hit;
  logic [MAX_JOBS-1:0] killed_jobs_r;
  logic          killed_r;

  // intake side
  logic [PARAM_IDX_W-1:0] beat_index;
  logic [PARAM_W-1:0] beat_word;
  logic          pic_load;
  logic          slice_load;
  logic          in_pos_init;
  logic          in_pos_step;
  logic          killed;
  logic          pic_start;
  logic          seg_start;
  logic          skip_slice;
  logic          gap;
  logic          in_cu_push;
  cu_rec_t       in_cu;
  logic          in_pred_push;
  pred_rec_t     in_pred;
  logic          in_lf_push;
  lf_rec_t       in_lf;
  logic          in_tu_push;
  tu_rec_t       in_tu;
  logic          in_stall;
  logic          entry_wr_en;
  logic [ENTRY_ADDR_W-1:0] entry_wr_addr;
  logic [31:0]   entry_wr_data;
  logic          in_line_rd_en;
  logic          in_line_rd_r;
  logic          in_line_wr_en;
  logic          in_progress_valid;
  ctu_progress_t in_progress;

  // decode side
  logic          seg_done;
  logic          decode_active;
  logic          de_pos_step;
  logic          de_cu_push;
  cu_rec_t       de_cu;
  logic          de_pred_push;
  pred_rec_t     de_pred;
  logic          de_lf_push;
  lf_rec_t       de_lf;
  logic          de_tu_push;
  logic          de_first_valid;
  tu_rec_t       de_tu;
  logic          de_stall;
  logic          line_rd_en;
  logic [LINE_ADDR_W-1:0] line_rd_addr;
  logic          de_line_rd_en;
  logic [LINE_ADDR_W-1:0] de_line_rd_addr;
  logic [LINE_W-1:0] line_rd_data;
  logic          de_line_wr_en;
  line_entry_t   de_line_wr_data;
  line_entry_t   line_wr_data;
  logic          entry_rd_en;
  logic [ENTRY_ADDR_W-1:0] entry_rd_addr;
  logic [31:0]   entry_rd_data;
  logic          de_progress_valid;
  ctu_progress_t de_progress;

  // output register slices
  logic          cu_push;
  cu_rec_t       cu_data;
  logic          pred_push;
  pred_rec_t     pred_data;
  logic          lf_push;
  lf_rec_t       lf_data;
  logic          tu_push;
  tu_rec_t       tu_data;
  logic          cu_in_ready;
  logic          pred_in_ready;
  logic          lf_in_ready;
  logic          tu_in_ready;
  logic          tu_empty;

  assign abort_hit = i_abort_valid && i_abort == pic_r.job;

  // killed jobs by slot; a kill can name a job whose picture has not reached this unit yet, and a slot is
  // cleared when its next job starts, which is before any kill of that job. The flag of the picture's job is
  // registered once more, so that the stop reaches the tree state from a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      killed_jobs_r <= '0;
      killed_r <= 1'b0;
    end else begin
      if (i_job_start_valid) begin
        killed_jobs_r[i_job_start] <= 1'b0;
      end
      if (i_kill_valid) begin
        killed_jobs_r[i_kill] <= 1'b1;
      end
      killed_r <= killed_jobs_r[pic_r.job];
    end
  end

  assign killed = killed_r;
  assign o_killed = killed_r;

  // slice stream, concealment and picture framing
  nv_ctu_intake u_intake (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_slice_valid(i_slice_valid),
    .o_slice_ready(o_slice_ready),
    .i_slice(i_slice),
    .o_beat_index(beat_index),
    .o_beat_word(beat_word),
    .o_pic_load(pic_load),
    .o_slice_load(slice_load),
    .i_job(pic_r.job),
    .i_size_ctbs(pic_r.size_ctbs),
    .i_log2_ctb(pic_r.log2_ctb),
    .i_slice_qp(slice_r.slice_qp),
    .i_slice_type(slice_r.slice_type),
    .i_weights_present(slice_r.weights_present),
    .i_num_ref_l0(slice_r.num_ref_idx_l0),
    .i_num_ref_l1(slice_r.num_ref_idx_l1),
    .i_num_entry_points(slice_r.num_entry_points),
    .i_segment_addr_ts(slice_r.segment_addr_ts),
    .i_pos(pos_r),
    .o_pos_init(in_pos_init),
    .o_pos_step(in_pos_step),
    .i_killed(killed),
    .o_pic_start(pic_start),
    .o_seg_start(seg_start),
    .o_skip_slice(skip_slice),
    .o_gap(gap),
    .i_seg_done(seg_done),
    .i_cu_ready(cu_in_ready),
    .i_pred_ready(pred_in_ready),
    .i_lf_ready(lf_in_ready),
    .i_tu_ready(tu_in_ready),
    .o_cu_push(in_cu_push),
    .o_cu(in_cu),
    .o_pred_push(in_pred_push),
    .o_pred(in_pred),
    .o_lf_push(in_lf_push),
    .o_lf(in_lf),
    .o_tu_push(in_tu_push),
    .o_tu(in_tu),
    .o_stall(in_stall),
    .o_entry_wr_en(entry_wr_en),
    .o_entry_wr_addr(entry_wr_addr),
    .o_entry_wr_data(entry_wr_data),
    .o_line_rd_en(in_line_rd_en),
    .o_line_wr_en(in_line_wr_en),
    .o_progress_valid(in_progress_valid),
    .o_progress(in_progress),
    .o_conceal_query_valid(o_conceal_query_valid),
    .i_conceal_query_ready(i_conceal_query_ready),
    .o_conceal_query(o_conceal_query),
    .i_conceal_rsp_valid(i_conceal_rsp_valid),
    .i_conceal_rsp(i_conceal_rsp)
  );

  // parameter shadows
  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(pic_load),
    .i_index(beat_index),
    .i_word(beat_word),
    .o_record(pic_r)
  );

  nv_param_shadow #(
    .RECORD_W($bits(slice_param_t))
  ) u_slice (
    .i_clk(i_clk),
    .i_wr(slice_load),
    .i_index(beat_index),
    .i_word(beat_word),
    .o_record(slice_r)
  );

  // tile-scan position
  nv_ctu_pos u_pos (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_width(pic_r.width),
    .i_height(pic_r.height),
    .i_width_ctbs(pic_r.width_ctbs),
    .i_height_ctbs(pic_r.height_ctbs),
    .i_size_ctbs(pic_r.size_ctbs),
    .i_log2_ctb(pic_r.log2_ctb),
    .i_tiles_enabled(pic_r.tiles_enabled),
    .i_num_tile_cols(pic_r.num_tile_cols),
    .i_num_tile_rows(pic_r.num_tile_rows),
    .i_tile_col_start(pic_r.tile_col_start),
    .i_tile_row_start(pic_r.tile_row_start),
    .i_init(in_pos_init),
    .i_step(in_pos_step || de_pos_step),
    .o_pos(pos_r),
    .o_step_new_tile(step_new_tile),
    .o_step_new_row(step_new_row),
    .o_rem_w(rem_w),
    .o_rem_h(rem_h)
  );

  // slice and picture settings of the coding-tree parser
  always_comb begin
    tree_cfg.cu.log2_ctb = pic_r.log2_ctb;
    tree_cfg.cu.log2_min_cb = pic_r.log2_min_cb;
    tree_cfg.cu.max_th_intra = pic_r.max_th_depth_intra;
    tree_cfg.cu.slice_type = slice_r.slice_type;
    tree_cfg.cu.sao_luma = slice_r.sao_luma;
    tree_cfg.cu.sao_chroma = slice_r.sao_chroma;
    tree_cfg.cu.tqb_enabled = pic_r.transquant_bypass_enabled;
    tree_cfg.cu.amp_enabled = pic_r.amp_enabled;
    tree_cfg.cu.pcm_enabled = pic_r.pcm_enabled;
    tree_cfg.cu.log2_min_pcm = pic_r.log2_min_pcm;
    tree_cfg.cu.log2_max_pcm = pic_r.log2_max_pcm;
    tree_cfg.cu.log2_min_qg = pic_r.log2_ctb - pic_r.diff_cu_qp_delta_depth;
    tree_cfg.cu.bit_depth_luma = pic_r.bit_depth_luma;
    tree_cfg.cu.bit_depth_chroma = pic_r.bit_depth_chroma;
    tree_cfg.cu.slice_qp = slice_r.slice_qp;
    tree_cfg.tu.log2_min_tb = pic_r.log2_min_tb;
    tree_cfg.tu.log2_max_tb = pic_r.log2_max_tb;
    tree_cfg.tu.max_th_inter = pic_r.max_th_depth_inter;
    tree_cfg.tu.slice_type = slice_r.slice_type;
    tree_cfg.tu.qp_delta_enabled = pic_r.cu_qp_delta_enabled;
    tree_cfg.qp.cb_offset = 6'(pic_r.cb_qp_offset) + 6'(slice_r.slice_cb_qp_offset);
    tree_cfg.qp.cr_offset = 6'(pic_r.cr_qp_offset) + 6'(slice_r.slice_cr_qp_offset);
    tree_cfg.tu.bit_depth_luma = pic_r.bit_depth_luma;
    tree_cfg.qp.bit_depth_chroma = pic_r.bit_depth_chroma;
    tree_cfg.tu.max_merge = slice_r.max_num_merge_cand;
    tree_cfg.tu.num_ref_l0 = slice_r.num_ref_idx_l0;
    tree_cfg.tu.num_ref_l1 = slice_r.num_ref_idx_l1;
    tree_cfg.tu.mvd_l1_zero = slice_r.mvd_l1_zero;
  end

  // slice segment decoding
  nv_ctu_decode #(
    .LINE_ADDR_W(LINE_ADDR_W)
  ) u_decode (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_seg_start(seg_start),
    .i_skip_slice(skip_slice),
    .i_gap(gap),
    .i_killed(killed),
    .i_pic_start(pic_start),
    .i_conceal_above_valid(in_line_rd_r),
    .o_seg_done(seg_done),
    .o_active(decode_active),
    .i_job(pic_r.job),
    .i_size_ctbs(pic_r.size_ctbs),
    .i_width_ctbs(pic_r.width_ctbs),
    .i_entropy_sync(pic_r.entropy_coding_sync),
    .i_lf_across_tiles(pic_r.loop_filter_across_tiles),
    .i_log2_ctb(pic_r.log2_ctb),
    .i_bit_depth_luma(pic_r.bit_depth_luma),
    .i_bit_depth_chroma(pic_r.bit_depth_chroma),
    .i_slice_addr_rs(slice_r.slice_addr_rs),
    .i_segment_addr_ts(slice_r.segment_addr_ts),
    .i_end_addr_ts(slice_r.end_addr_ts),
    .i_dependent(slice_r.dependent),
    .i_slice_qp(slice_r.slice_qp),
    .i_init_type(slice_r.cabac_init_type),
    .i_lf_across_slices(slice_r.loop_filter_across_slices),
    .i_num_entry_points(slice_r.num_entry_points),
    .i_nal_offset(slice_r.nal_offset),
    .i_addr_bit(slice_r.addr_bit),
    .i_follows_refused(slice_r.follows_refused),
    .i_tree_cfg(tree_cfg),
    .i_pos(pos_r),
    .i_step_new_tile(step_new_tile),
    .i_step_new_row(step_new_row),
    .i_rem_w(rem_w),
    .i_rem_h(rem_h),
    .o_pos_step(de_pos_step),
    .o_bin_req(o_bin_req),
    .i_rsp_ack(i_bin_rsp.ack),
    .i_rsp_error(i_bin_rsp.error),
    .i_rsp_value(i_bin_rsp.value[3:0]),
    .i_rsp_count(i_bin_rsp.count[2:0]),
    .i_rsp_bit_pos(i_bin_rsp.bit_pos),
    .i_rsp_nal_offset(i_bin_rsp.nal_offset),
    .i_rsp_escaped(i_bin_rsp.escaped_pos),
    .i_resid_busy(i_resid_busy),
    .i_resid_rsp_ack(i_resid_bin_ack),
    .i_resid_rsp_bit_pos(i_resid_bin_pos),
    .i_abort_hit(abort_hit),
    .i_cu_ready(cu_in_ready),
    .i_pred_ready(pred_in_ready),
    .i_lf_ready(lf_in_ready),
    .i_tu_ready(tu_in_ready),
    .i_tu_empty(tu_empty),
    .o_cu_push(de_cu_push),
    .o_cu(de_cu),
    .o_pred_push(de_pred_push),
    .o_pred(de_pred),
    .o_lf_push(de_lf_push),
    .o_lf(de_lf),
    .o_tu_push(de_tu_push),
    .o_tu(de_tu),
    .i_ts_enabled(pic_r.transform_skip_enabled),
    .o_first_valid(de_first_valid),
    .o_first_req(o_resid_first_req),
    .o_stall(de_stall),
    .o_line_rd_en(de_line_rd_en),
    .o_line_rd_addr(de_line_rd_addr),
    .i_line_rd_data(line_entry_t'(line_rd_data)),
    .o_line_wr_en(de_line_wr_en),
    .o_line_wr_data(de_line_wr_data),
    .o_entry_rd_en(entry_rd_en),
    .o_entry_rd_addr(entry_rd_addr),
    .i_entry_rd_data(entry_rd_data),
    .o_progress_valid(de_progress_valid),
    .o_progress(de_progress),
    .o_err_valid(o_err_valid),
    .o_err(o_err)
  );

  // neighbour line reads: the decode's, or the intake's above a concealed CTB
  assign line_rd_en   = de_line_rd_en || in_line_rd_en;
  assign line_rd_addr = in_line_rd_en ? LINE_ADDR_W'(pos_r.x) : de_line_rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_line_rd_r <= 1'b0;
    end else begin
      in_line_rd_r <= in_line_rd_en;
    end
  end

  // neighbour line, one entry per CTB column; a concealed CTB matches no slice
  always_comb begin
    line_wr_data = de_line_wr_data;
    if (in_line_wr_en) begin
      line_wr_data = '0;
      line_wr_data.concealed = 1'b1;
      line_wr_data.slice_addr_rs = '1;
    end
  end

  nv_ram_1r1w #(
    .WIDTH(LINE_W),
    .DEPTH(LINE_DEPTH)
  ) u_line (
    .i_clk(i_clk),
    .i_rd_en(line_rd_en),
    .i_rd_addr(line_rd_addr),
    .o_rd_data(line_rd_data),
    .i_wr_en(in_line_wr_en || de_line_wr_en),
    .i_wr_addr(LINE_ADDR_W'(pos_r.x)),
    .i_wr_data(line_wr_data)
  );

  // running sums of the entry point offsets
  nv_ram_1r1w #(
    .WIDTH(32),
    .DEPTH(ENTRY_DEPTH)
  ) u_entry (
    .i_clk(i_clk),
    .i_rd_en(entry_rd_en),
    .i_rd_addr(entry_rd_addr),
    .o_rd_data(entry_rd_data),
    .i_wr_en(entry_wr_en),
    .i_wr_addr(entry_wr_addr),
    .i_wr_data(entry_wr_data)
  );

  // the decoder owns the streams while a segment is in work
  always_comb begin
    if (decode_active) begin
      cu_push = de_cu_push;
      cu_data = de_cu;
      pred_push = de_pred_push;
      pred_data = de_pred;
      lf_push = de_lf_push;
      lf_data = de_lf;
      tu_push = de_tu_push;
      tu_data = de_tu;
    end else begin
      cu_push = in_cu_push;
      cu_data = in_cu;
      pred_push = in_pred_push;
      pred_data = in_pred;
      lf_push = in_lf_push;
      lf_data = in_lf;
      tu_push = in_tu_push;
      tu_data = in_tu;
    end
  end

  nv_skid #(.WIDTH($bits(cu_rec_t))) u_cu_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(cu_push),
    .o_ready(cu_in_ready),
    .i_data(cu_data),
    .o_valid(o_cu_valid),
    .i_ready(i_cu_ready),
    .o_data(o_cu)
  );

  nv_skid #(.WIDTH($bits(pred_rec_t))) u_pred_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(pred_push),
    .o_ready(pred_in_ready),
    .i_data(pred_data),
    .o_valid(o_pred_valid),
    .i_ready(i_pred_ready),
    .o_data(o_pred)
  );

  nv_skid #(.WIDTH($bits(lf_rec_t))) u_lf_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(lf_push),
    .o_ready(lf_in_ready),
    .i_data(lf_data),
    .o_valid(o_lf_valid),
    .i_ready(i_lf_ready),
    .o_data(o_lf)
  );

  nv_skid #(.WIDTH($bits(tu_rec_t))) u_tu_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(tu_push),
    .o_ready(tu_in_ready),
    .i_data(tu_data),
    .o_valid(o_tu_cmd_valid),
    .i_ready(i_tu_cmd_ready),
    .o_data(o_tu_cmd)
  );

  assign tu_empty = !o_tu_cmd_valid && tu_in_ready;

  // nv_resid may take the block's first request ahead of the header
  assign o_resid_first_valid = decode_active && de_first_valid && i_rst_n;
  assign o_held = in_stall || de_stall;
  assign o_progress_valid = in_progress_valid || de_progress_valid;
  assign o_progress = de_progress_valid ? de_progress : in_progress;

`ifndef SYNTHESIS
  property p_one_stream_owner;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(decode_active && (in_cu_push || in_pred_push || in_lf_push || in_tu_push));
  endproperty
  assert property (p_one_stream_owner);

  property p_one_line_writer;
    @(posedge i_clk) disable iff (!i_rst_n) !(in_line_wr_en && de_line_wr_en);
  endproperty
  assert property (p_one_line_writer);

  property p_one_line_reader;
    @(posedge i_clk) disable iff (!i_rst_n) !(in_line_rd_en && de_line_rd_en);
  endproperty
  assert property (p_one_line_reader);

  property p_one_progress;
    @(posedge i_clk) disable iff (!i_rst_n) !(in_progress_valid && de_progress_valid);
  endproperty
  assert property (p_one_progress);

  property p_picture_in_build;
    @(posedge i_clk) disable iff (!i_rst_n)
      decode_active |-> (32'(pic_r.height) <= MAX_PIC_HEIGHT && 32'(pic_r.width) <= MAX_PIC_WIDTH &&
                         32'(pic_r.bit_depth_luma) <= MAX_BIT_DEPTH && 32'(pic_r.bit_depth_chroma) <= MAX_BIT_DEPTH);
  endproperty
  assert property (p_picture_in_build);

  property p_skid_pushes_fit;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!(cu_push && !cu_in_ready) && !(pred_push && !pred_in_ready) && !(lf_push && !lf_in_ready) &&
       !(tu_push && !tu_in_ready));
  endproperty
  assert property (p_skid_pushes_fit);
`endif

endmodule
