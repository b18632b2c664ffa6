module nv_hdr #(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10,
  parameter int unsigned PIC_IDS = 1 << nv_pkg::PIC_ID_W
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_job_valid,
  output logic o_job_ready,
  input  nv_pkg::job_start_t i_job,
  input  logic i_job_start_valid,
  input  nv_pkg::job_t i_job_start,
  input  logic i_kill_valid,
  input  nv_pkg::job_t i_kill,
  input  nv_pkg::ring_port_t i_hring,
  output nv_pkg::ring_ctl_t o_hring_ctl,
  input  logic i_la_valid,
  output logic o_la_ready,
  input  nv_pkg::lookahead_t i_la,
  output logic o_ps_rd_req_valid,
  input  logic i_ps_rd_req_ready,
  output nv_axi_pkg::mem_rd_req_t o_ps_rd_req,
  input  logic i_ps_rd_data_valid,
  input  nv_axi_pkg::mem_rd_data_t i_ps_rd_data,
  output logic o_psw_wr_req_valid,
  input  logic i_psw_wr_req_ready,
  output nv_axi_pkg::mem_wr_req_t o_psw_wr_req,
  output logic o_psw_wr_data_valid,
  input  logic i_psw_wr_data_ready,
  output nv_axi_pkg::mem_wr_data_t o_psw_wr_data,
  input  logic i_psw_wr_rsp_valid,
  input  nv_axi_pkg::mem_wr_rsp_t i_psw_wr_rsp,
  output logic o_slice_valid,
  input  logic i_slice_ready,
  output nv_pkg::slice_rec_t o_slice,
  output logic o_pic_info_valid,
  output nv_pkg::pic_info_t o_pic_info,
  output logic o_poc_valid,
  output nv_pkg::hdr_poc_t o_poc,
  input  logic i_job_done_valid,
  input  nv_pkg::job_t i_job_done,
  input  logic i_job_done_damaged,
  input  nv_pkg::pic_release_t i_release,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  import nv_pkg::*;
  import nv_hdr_pkg::*;

  // job
  job_start_t              job_r;
  stream_misc_t            misc_r;
  sps_rec_t                held_sps;
  logic                    state_held_valid;
  sps_rec_t                state_held;
  logic                    pic_started_r;
  logic                    conceal_mode_r;

  // NAL unit
  logic [5:0]              nal_type_r;
  logic [2:0]              tid_r;
  logic                    skipped_r;

  // active parameter sets; their ids and a few SPS fields are not needed past activation
  /* verilator lint_off UNUSEDSIGNAL */
  sps_rec_t                sps;
  pps_rec_t                pps;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAX_TILE_COLS-1:0][7:0] col_w;
  logic [MAX_TILE_ROWS-1:0][7:0] row_h;
  logic                    act_start;
  logic [5:0]              act_pps_id;
  logic                    act_done;
  logic                    act_fail;
  err_class_e              act_fail_class;
  logic [7:0]              act_fail_detail;
  logic                    act_mem_abort;
  logic [5:0]              act_pps;
  logic [31:0]             act_sps_crc;

  // parsed slice segment header and its parser
  slice_hdr_t              sh;
  slice_ctx_t              slice_ctx;
  logic                    slice_start;
  logic                    slice_act_done;
  logic                    slice_act_req;
  logic                    slice_done;
  logic                    slice_skip;
  logic                    slice_rps_flag;
  logic                    slice_poc_flag;
  logic                    slice_poc_valid;
  logic                    slice_col_flag;
  logic                    seq_col_fail;
  logic                    poc_in_dpb;
  logic                    slice_addr_flag;
  logic                    slice_drop;
  logic                    slice_fail;
  err_class_e              slice_fail_class;
  logic [7:0]              slice_fail_detail;
  fail_at_e                slice_fail_at;
  logic                    slice_rd_valid;
  logic [6:0]              slice_rps_idx;
  logic                    slice_ram_en;
  weight_t                 slice_weight;
  logic                    slice_abort;
  logic                    slice_refused;
  logic                    out_weight_we;
  logic [4:0]              out_weight_index;
  logic                    out_entry_we;
  logic [8:0]              out_entry_index;
  logic [31:0]             out_entry;

  // picture and segment sequence
  logic                    seq_segment;
  logic                    seq_conceal;
  logic                    seq_end;
  logic                    seq_store;
  logic                    seq_drop_all;
  logic                    seq_done;
  logic                    seq_order_fail;
  logic                    seq_ref_missing;
  logic                    seq_bla_cra_refs;
  logic                    seq_started;
  stream_misc_t            seq_misc;
  logic                    no_picture;

  // loop state
  logic                    walk_mark_all;

  // picture
  poc_t                    pic_poc_r;

  // field reader
  logic                    rd_start;
  logic                    rd_long;
  logic                    top_rd_valid;
  rd_kind_e                top_rd_kind;
  logic [5:0]              top_rd_width;
  logic                    rd_done;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0]             rd_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    rd_trunc;
  logic                    rd_overflow;
  logic [5:0]              rd_advance;
  logic                    rd_flush;

  // sub-block connections
  logic                    ps_start;
  logic                    ps_abort;
  logic                    ps_busy;
  logic                    ps_done;
  logic                    ps_ok;
  logic [5:0]              ps_max_layer_id;
  logic [5:0]              ps_id;
  logic                    ps_fail;
  err_class_e              ps_fail_class;
  logic [7:0]              ps_fail_detail;
  logic                    ps_fail_at_end;
  logic                    ps_at_stop;
  logic                    ps_rd_valid;
  logic [6:0]              ps_rps_idx;
  logic [3:0]              ps_rps_max_dec;
  logic                    ps_ram_en;

  logic                    rps_in_slice;
  logic [6:0]              rps_idx;
  logic [3:0]              rps_max_dec;
  logic                    rps_busy;
  logic                    rps_rd_valid;
  logic                    rps_ram_en;
  logic [4:0]              rps_num_neg;
  logic [4:0]              rps_num_pos;
  logic [15:0]             rps_used0;
  logic [15:0]             rps_used1;
  logic [15:0][15:0]       rps_s0;
  logic [15:0][15:0]       rps_s1;

  logic                    mem_wr_start;
  logic                    mem_rd_start;
  logic                    mem_busy;
  logic                    mem_ram_en;

  word_t                   ram_rdata;

  logic                    state_load_start;
  logic                    state_store_start;
  logic                    state_done;
  logic                    state_busy;
  logic                    state_clear;
  logic                    state_misc_valid;
  stream_misc_t            state_misc;

  logic                    dpb_mark_all;
  logic [7:0]              dpb_missing_poc;

  logic                    conv_tiles_start;
  logic                    conv_tiles_ok;
  logic                    conv_busy;
  logic                    conv_done;

  logic                    out_ram_en;
  logic [PS_RAM_AW-1:0]    out_ram_addr;

  // place of the segment's slice_segment_address, and a refusal since the last segment sent
  logic [OFFSET_W-1:0]     sh_nal_offset_r;
  logic [BITPOS_W-1:0]     sh_addr_bit_r;
  logic                    refused_since_r;
  logic                    sh_follows_refused_r;

  // picture numbers
  logic                    ids_busy;

  logic                    nal_is_irap;
  logic                    nal_is_idr;
  logic                    no_rasl;

  // job and NAL unit control and error events
  nv_hdr_ctl u_ctl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_act_done(act_done),
    .i_act_fail(act_fail),
    .i_act_fail_class(act_fail_class),
    .i_act_fail_detail(act_fail_detail),
    .i_act_mem_abort(act_mem_abort),
    .i_act_pps(act_pps),
    .i_act_sps_crc(act_sps_crc),
    .i_dpb_missing_poc(dpb_missing_poc),
    .i_hring(i_hring),
    .i_job(i_job),
    .i_job_valid(i_job_valid),
    .i_job_start(i_job_start),
    .i_job_start_valid(i_job_start_valid),
    .i_kill(i_kill),
    .i_kill_valid(i_kill_valid),
    .i_la(i_la),
    .i_la_valid(i_la_valid),
    .i_ids_busy(ids_busy),
    .i_mem_busy(mem_busy),
    .i_mem_ram_en(mem_ram_en),
    .i_mem_rd_start(mem_rd_start),
    .i_mem_wr_start(mem_wr_start),
    .i_out_ram_en(out_ram_en),
    .i_pps(pps),
    .i_ps_busy(ps_busy),
    .i_ps_done(ps_done),
    .i_ps_fail(ps_fail),
    .i_ps_fail_class(ps_fail_class),
    .i_ps_fail_detail(ps_fail_detail),
    .i_ps_fail_at_end(ps_fail_at_end),
    .i_ps_at_stop(ps_at_stop),
    .i_ps_id(ps_id),
    .i_ps_ok(ps_ok),
    .i_ps_max_layer_id(ps_max_layer_id),
    .i_ps_ram_en(ps_ram_en),
    .i_ps_rd_valid(ps_rd_valid),
    .i_ps_rps_idx(ps_rps_idx),
    .i_ps_rps_max_dec(ps_rps_max_dec),
    .i_rd_advance(rd_advance),
    .i_rd_done(rd_done),
    .i_rd_overflow(rd_overflow),
    .i_rd_trunc(rd_trunc),
    .i_rd_start(rd_start),
    .i_rd_long(rd_long),
    .i_rd_value(rd_value),
    .i_rps_busy(rps_busy),
    .i_rps_ram_en(rps_ram_en),
    .i_rps_rd_valid(rps_rd_valid),
    .i_seq_done(seq_done),
    .i_seq_misc(seq_misc),
    .i_seq_order_fail(seq_order_fail),
    .i_seq_ref_missing(seq_ref_missing),
    .i_seq_bla_cra_refs(seq_bla_cra_refs),
    .i_seq_started(seq_started),
    .i_sh(sh),
    .i_slice_act_req(slice_act_req),
    .i_slice_done(slice_done),
    .i_slice_drop(slice_drop),
    .i_slice_fail(slice_fail),
    .i_slice_fail_class(slice_fail_class),
    .i_slice_fail_detail(slice_fail_detail),
    .i_slice_fail_at(slice_fail_at),
    .i_slice_ram_en(slice_ram_en),
    .i_slice_rd_valid(slice_rd_valid),
    .i_slice_rps_flag(slice_rps_flag),
    .i_slice_poc_flag(slice_poc_flag),
    .i_slice_col_flag(slice_col_flag),
    .i_seq_col_fail(seq_col_fail),
    .i_slice_addr_flag(slice_addr_flag),
    .i_slice_rps_idx(slice_rps_idx),
    .i_slice_skip(slice_skip),
    .i_sps(sps),
    .i_state_busy(state_busy),
    .i_state_clear(state_clear),
    .i_state_done(state_done),
    .i_state_misc(state_misc),
    .i_state_held_valid(state_held_valid),
    .i_state_held(state_held),
    .i_state_misc_valid(state_misc_valid),
    .i_walk_mark_all(walk_mark_all),
    .o_act_pps_id(act_pps_id),
    .o_act_start(act_start),
    .o_conceal_mode(conceal_mode_r),
    .o_dpb_mark_all(dpb_mark_all),
    .o_job(job_r),
    .o_held(held_sps),
    .o_misc(misc_r),
    .o_nal_is_idr(nal_is_idr),
    .o_nal_is_irap(nal_is_irap),
    .o_nal_type(nal_type_r),
    .o_no_rasl(no_rasl),
    .o_err(o_err),
    .o_err_valid(o_err_valid),
    .o_hring_ctl(o_hring_ctl),
    .o_job_ready(o_job_ready),
    .o_la_ready(o_la_ready),
    .o_pic_started(pic_started_r),
    .o_ps_abort(ps_abort),
    .o_ps_start(ps_start),
    .o_no_picture(no_picture),
    .o_skipped(skipped_r),
    .o_seq_conceal(seq_conceal),
    .o_seq_drop_all(seq_drop_all),
    .o_seq_end(seq_end),
    .o_seq_segment(seq_segment),
    .o_seq_store(seq_store),
    .o_tid(tid_r),
    .o_rd_flush(rd_flush),
    .o_rps_idx(rps_idx),
    .o_rps_in_slice(rps_in_slice),
    .o_rps_max_dec(rps_max_dec),
    .o_slice_abort(slice_abort),
    .o_slice_refused(slice_refused),
    .o_slice_act_done(slice_act_done),
    .o_slice_start(slice_start),
    .o_state_load_start(state_load_start),
    .o_state_store_start(state_store_start),
    .o_top_rd_kind(top_rd_kind),
    .o_top_rd_valid(top_rd_valid),
    .o_top_rd_width(top_rd_width)
  );

  // picture setup, DPB, picture numbers, segment addresses and the slice stream
  nv_hdr_pics #(
    .NUM_STREAMS(NUM_STREAMS),
    .PIC_IDS(PIC_IDS)
  ) u_pics (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_col_w(col_w),
    .i_conceal_mode(conceal_mode_r),
    .i_conv_tiles_start(conv_tiles_start),
    .i_dpb_mark_all(dpb_mark_all),
    .i_job(i_job),
    .i_job_done(i_job_done),
    .i_job_done_damaged(i_job_done_damaged),
    .i_job_done_valid(i_job_done_valid),
    .i_la(i_la),
    .i_la_valid(i_la_valid),
    .i_release(i_release),
    .i_slice_ready(i_slice_ready),
    .i_seq_segment(seq_segment),
    .i_seq_conceal(seq_conceal),
    .i_seq_end(seq_end),
    .i_seq_store(seq_store),
    .i_seq_drop_all(seq_drop_all),
    .i_no_picture(no_picture),
    .i_skipped(skipped_r),
    .i_nal_type(nal_type_r),
    .i_tid(tid_r),
    .i_cur_job(job_r),
    .i_misc(misc_r),
    .i_held(held_sps),
    .i_nal_is_idr(nal_is_idr),
    .i_nal_is_irap(nal_is_irap),
    .i_no_rasl(no_rasl),
    .i_out_entry(out_entry),
    .i_out_entry_index(out_entry_index),
    .i_out_entry_we(out_entry_we),
    .i_out_weight_index(out_weight_index),
    .i_out_weight_we(out_weight_we),
    .i_pps(pps),
    .i_ram_rdata(ram_rdata),
    .i_row_h(row_h),
    .i_rps_num_neg(rps_num_neg),
    .i_rps_num_pos(rps_num_pos),
    .i_rps_s0(rps_s0),
    .i_rps_s1(rps_s1),
    .i_rps_used0(rps_used0),
    .i_rps_used1(rps_used1),
    .o_seq_col_fail(seq_col_fail),
    .o_poc_in_dpb(poc_in_dpb),
    .i_sh(sh),
    .i_sh_nal_offset(sh_nal_offset_r),
    .i_sh_addr_bit(sh_addr_bit_r),
    .i_sh_follows_refused(sh_follows_refused_r),
    .i_slice_weight(slice_weight),
    .i_sps(sps),
    .i_state_load_start(state_load_start),
    .i_state_store_start(state_store_start),
    .o_seq_done(seq_done),
    .o_seq_misc(seq_misc),
    .o_seq_order_fail(seq_order_fail),
    .o_seq_ref_missing(seq_ref_missing),
    .o_seq_bla_cra_refs(seq_bla_cra_refs),
    .o_seq_started(seq_started),
    .o_pic_poc(pic_poc_r),
    .o_pic_info(o_pic_info),
    .o_pic_info_valid(o_pic_info_valid),
    .o_conv_busy(conv_busy),
    .o_conv_done(conv_done),
    .o_conv_tiles_ok(conv_tiles_ok),
    .o_dpb_missing_poc(dpb_missing_poc),
    .o_ids_busy(ids_busy),
    .o_slice(o_slice),
    .o_slice_valid(o_slice_valid),
    .o_out_ram_addr(out_ram_addr),
    .o_out_ram_en(out_ram_en),
    .o_slice_ctx(slice_ctx),
    .o_state_busy(state_busy),
    .o_state_clear(state_clear),
    .o_state_done(state_done),
    .o_state_misc(state_misc),
    .o_state_held_valid(state_held_valid),
    .o_state_held(state_held),
    .o_state_misc_valid(state_misc_valid),
    .o_walk_mark_all(walk_mark_all)
  );

  // field reader, parameter sets, slice segment header and activation
  nv_hdr_parse #(
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_parse (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_act_pps_id(act_pps_id),
    .i_act_start(act_start),
    .i_conceal_mode(conceal_mode_r),
    .i_conv_busy(conv_busy),
    .i_conv_done(conv_done),
    .i_conv_tiles_ok(conv_tiles_ok),
    .i_hring(i_hring),
    .i_job(i_job),
    .i_ps_rd_data(i_ps_rd_data),
    .i_ps_rd_data_valid(i_ps_rd_data_valid),
    .i_ps_rd_req_ready(i_ps_rd_req_ready),
    .i_psw_wr_data_ready(i_psw_wr_data_ready),
    .i_psw_wr_req_ready(i_psw_wr_req_ready),
    .i_psw_wr_rsp(i_psw_wr_rsp),
    .i_psw_wr_rsp_valid(i_psw_wr_rsp_valid),
    .i_cur_job(job_r),
    .i_misc(misc_r),
    .i_held(held_sps),
    .i_nal_is_irap(nal_is_irap),
    .i_nal_type(nal_type_r),
    .i_out_ram_addr(out_ram_addr),
    .i_out_ram_en(out_ram_en),
    .i_pic_poc(pic_poc_r),
    .i_pic_started(pic_started_r),
    .i_ps_abort(ps_abort),
    .i_ps_start(ps_start),
    .i_rd_flush(rd_flush),
    .i_rps_idx(rps_idx),
    .i_rps_in_slice(rps_in_slice),
    .i_rps_max_dec(rps_max_dec),
    .i_slice_abort(slice_abort),
    .i_slice_refused(slice_refused),
    .i_slice_act_done(slice_act_done),
    .i_slice_ctx(slice_ctx),
    .i_tid(tid_r),
    .i_slice_start(slice_start),
    .i_state_load_start(state_load_start),
    .i_top_rd_kind(top_rd_kind),
    .i_top_rd_valid(top_rd_valid),
    .i_top_rd_width(top_rd_width),
    .o_act_done(act_done),
    .o_act_fail(act_fail),
    .o_act_fail_class(act_fail_class),
    .o_act_fail_detail(act_fail_detail),
    .o_act_mem_abort(act_mem_abort),
    .o_act_pps(act_pps),
    .o_act_sps_crc(act_sps_crc),
    .o_col_w(col_w),
    .o_conv_tiles_start(conv_tiles_start),
    .o_mem_busy(mem_busy),
    .o_mem_ram_en(mem_ram_en),
    .o_mem_rd_start(mem_rd_start),
    .o_mem_wr_start(mem_wr_start),
    .o_ps_rd_req(o_ps_rd_req),
    .o_ps_rd_req_valid(o_ps_rd_req_valid),
    .o_psw_wr_data(o_psw_wr_data),
    .o_psw_wr_data_valid(o_psw_wr_data_valid),
    .o_psw_wr_req(o_psw_wr_req),
    .o_psw_wr_req_valid(o_psw_wr_req_valid),
    .o_out_entry(out_entry),
    .o_out_entry_index(out_entry_index),
    .o_out_entry_we(out_entry_we),
    .o_out_weight_index(out_weight_index),
    .o_out_weight_we(out_weight_we),
    .o_pps(pps),
    .o_ps_busy(ps_busy),
    .o_ps_done(ps_done),
    .o_ps_fail(ps_fail),
    .o_ps_fail_class(ps_fail_class),
    .o_ps_fail_detail(ps_fail_detail),
    .o_ps_fail_at_end(ps_fail_at_end),
    .o_ps_at_stop(ps_at_stop),
    .o_ps_id(ps_id),
    .o_ps_ok(ps_ok),
    .o_ps_max_layer_id(ps_max_layer_id),
    .o_ps_ram_en(ps_ram_en),
    .o_ps_rd_valid(ps_rd_valid),
    .o_ps_rps_idx(ps_rps_idx),
    .o_ps_rps_max_dec(ps_rps_max_dec),
    .o_ram_rdata(ram_rdata),
    .o_rd_advance(rd_advance),
    .o_rd_done(rd_done),
    .o_rd_overflow(rd_overflow),
    .o_rd_trunc(rd_trunc),
    .o_rd_start(rd_start),
    .o_rd_long(rd_long),
    .o_rd_value(rd_value),
    .o_row_h(row_h),
    .o_rps_busy(rps_busy),
    .o_rps_num_neg(rps_num_neg),
    .o_rps_num_pos(rps_num_pos),
    .o_rps_ram_en(rps_ram_en),
    .o_rps_rd_valid(rps_rd_valid),
    .o_rps_s0(rps_s0),
    .o_rps_s1(rps_s1),
    .o_rps_used0(rps_used0),
    .o_rps_used1(rps_used1),
    .o_sh(sh),
    .o_slice_act_req(slice_act_req),
    .o_slice_done(slice_done),
    .o_slice_drop(slice_drop),
    .o_slice_fail(slice_fail),
    .o_slice_fail_class(slice_fail_class),
    .o_slice_fail_detail(slice_fail_detail),
    .o_slice_fail_at(slice_fail_at),
    .o_slice_ram_en(slice_ram_en),
    .o_slice_rd_valid(slice_rd_valid),
    .o_slice_rps_flag(slice_rps_flag),
    .o_slice_poc_flag(slice_poc_flag),
    .o_slice_poc_valid(slice_poc_valid),
    .o_slice_col_flag(slice_col_flag),
    .i_poc_in_dpb(poc_in_dpb),
    .o_slice_addr_flag(slice_addr_flag),
    .o_slice_rps_idx(slice_rps_idx),
    .o_slice_skip(slice_skip),
    .o_slice_weight(slice_weight),
    .o_sps(sps)
  );

  // the record of a segment holds these from its header's end until its last beat is sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_since_r      <= 1'b0;
      sh_follows_refused_r <= 1'b0;
    end else begin
      if (seq_segment) begin
        sh_follows_refused_r <= refused_since_r;
      end
      if (slice_refused) begin
        refused_since_r <= 1'b1;
      end else if (seq_segment) begin
        refused_since_r <= 1'b0;
      end
    end
  end

  // a picture's first segment has no slice_segment_address, and its record keeps bit 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_nal_offset_r <= '0;
      sh_addr_bit_r   <= '0;
    end else if (slice_start) begin
      sh_nal_offset_r <= i_hring.nal_offset;
      sh_addr_bit_r   <= '0;
    end else if (slice_addr_flag) begin
      sh_addr_bit_r   <= i_hring.bit_pos;
    end
  end

  // the picture's POC for the error records raised before its pic_info
  assign o_poc_valid = slice_poc_valid;
  assign o_poc.job   = job_r.job;
  assign o_poc.poc   = sh.poc;

`ifndef SYNTHESIS
  property p_slice_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_slice_valid && !i_slice_ready) |=> $stable(o_slice);
  endproperty
  assert property (p_slice_stable);

  property p_context_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) (i_job_valid && o_job_ready) |-> i_job.context_base[11:0] == '0;
  endproperty
  assert property (p_context_aligned);

  // the ring removes at most one byte per two RBSP bytes
  property p_ring_removed_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_hring.valid && !i_hring.job_end) |-> i_hring.removed <= (i_hring.bit_pos >> 4) + 32'd1;
  endproperty
  assert property (p_ring_removed_bounded);
`endif

endmodule
