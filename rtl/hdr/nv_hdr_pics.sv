module nv_hdr_pics
  import nv_pkg::*;
  import nv_hdr_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned PIC_IDS = 1 << nv_pkg::PIC_ID_W
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic [MAX_TILE_COLS-1:0][7:0] i_col_w,
  input  logic                        i_conceal_mode,
  input  logic                        i_conv_tiles_start,
  input  logic                        i_dpb_mark_all,
  /* verilator lint_off UNUSEDSIGNAL */
  input  nv_pkg::job_start_t          i_job,
  /* verilator lint_on UNUSEDSIGNAL */
  input  nv_pkg::job_t                i_job_done,
  input  logic                        i_job_done_damaged,
  input  logic                        i_job_done_valid,
  input  nv_pkg::lookahead_t          i_la,
  input  logic                        i_la_valid,
  input  nv_pkg::pic_release_t        i_release,
  input  logic                        i_slice_ready,
  input  logic                        i_seq_segment,
  input  logic                        i_seq_conceal,
  input  logic                        i_seq_end,
  input  logic                        i_seq_store,
  input  logic                        i_seq_drop_all,
  input  logic                        i_no_picture,
  input  logic                        i_skipped,
  input  logic [5:0]                  i_nal_type,
  input  logic [2:0]                  i_tid,
  input  job_start_t                  i_cur_job,
  input  stream_misc_t                i_misc,
  input  sps_rec_t                    i_held,
  input  logic                        i_nal_is_idr,
  input  logic                        i_nal_is_irap,
  input  logic                        i_no_rasl,
  input  logic [31:0]                 i_out_entry,
  input  logic [8:0]                  i_out_entry_index,
  input  logic                        i_out_entry_we,
  input  logic [4:0]                  i_out_weight_index,
  input  logic                        i_out_weight_we,
  input  pps_rec_t                    i_pps,
  input  word_t                       i_ram_rdata,
  input  logic [MAX_TILE_ROWS-1:0][7:0] i_row_h,
  input  logic [4:0]                  i_rps_num_neg,
  input  logic [4:0]                  i_rps_num_pos,
  input  logic [15:0][15:0]           i_rps_s0,
  input  logic [15:0][15:0]           i_rps_s1,
  input  logic [15:0]                 i_rps_used0,
  input  logic [15:0]                 i_rps_used1,
  input  slice_hdr_t                  i_sh,
  input  logic [nv_pkg::OFFSET_W-1:0] i_sh_nal_offset,
  input  logic [nv_pkg::BITPOS_W-1:0] i_sh_addr_bit,
  input  logic                        i_sh_follows_refused,
  input  weight_t                     i_slice_weight,
  input  sps_rec_t                    i_sps,
  input  logic                        i_state_load_start,
  input  logic                        i_state_store_start,
  output logic                        o_seq_done,
  output stream_misc_t                o_seq_misc,
  output logic                        o_seq_order_fail,
  output logic                        o_seq_ref_missing,
  output logic                        o_seq_bla_cra_refs,
  output logic                        o_seq_started,
  output poc_t                        o_pic_poc,
  output nv_pkg::pic_info_t           o_pic_info,
  output logic                        o_pic_info_valid,
  output logic                        o_conv_busy,
  output logic                        o_conv_done,
  output logic                        o_conv_tiles_ok,
  output logic [7:0]                  o_dpb_missing_poc,
  output logic                        o_ids_busy,
  output nv_pkg::slice_rec_t          o_slice,
  output logic                        o_slice_valid,
  output logic [PS_RAM_AW-1:0]        o_out_ram_addr,
  output logic                        o_out_ram_en,
  output slice_ctx_t                  o_slice_ctx,
  output logic                        o_state_busy,
  output logic                        o_state_clear,
  output logic                        o_state_done,
  output stream_misc_t                o_state_misc,
  output logic                        o_state_held_valid,
  output sps_rec_t                    o_state_held,
  output logic                        o_state_misc_valid,
  output logic                        o_walk_mark_all,
  output logic                        o_poc_in_dpb,
  output logic                        o_seq_col_fail
);

  ctb_addr_t               conv_addr_rs;
  ctb_addr_t               conv_addr_ts;
  logic                    conceal_valid;
  slot_t                   conceal_slot;
  logic [MAX_TILE_COLS-1:0][CTB_X_W-1:0] conv_col_start;
  logic [MAX_TILE_ROWS-1:0][CTB_Y_W-1:0] conv_row_start;
  logic                    conv_start;
  logic [DPB_SIZE-1:0]     dpb_in_flight;
  ref_entry_t [MAX_REFS-1:0] dpb_list0;
  ref_entry_t [MAX_REFS-1:0] dpb_list1;
  logic [2:0]              dpb_rps_kind;
  logic                    dpb_rps_lsb_only;
  poc_t                    dpb_rps_poc;
  logic                    dpb_rps_valid;
  slot_t                   dpb_conceal_slot;
  logic                    dpb_conceal_valid;
  slot_t                   dpb_cur_slot;
  dpb_entry_t [DPB_SIZE-1:0] dpb_entries;
  logic                    dpb_finish;
  logic                    dpb_finish_done;
  logic                    dpb_full;
  logic                    dpb_insert;
  dpb_entry_t              dpb_insert_entry;
  logic                    dpb_list_done;
  logic                    dpb_list_start;
  logic                    dpb_missing;
  logic [4:0]              dpb_num_curr;
  logic [MAX_JOBS-1:0]     dpb_ref_jobs;
  logic [DPB_SIZE-1:0]     dpb_release;
  logic                    dpb_rps_begin;
  logic                    dpb_uses_damaged;
  ctb_addr_t               end_ts;
  poc_t                    lsb_mask;
  logic                    free_id_busy;
  logic                    ids_alloc;
  logic                    ids_drop;
  logic [DPB_SIZE-1:0]     ids_drop_mask;
  pic_id_t                 ids_free_id;
  logic                    ids_free_valid;
  logic                    ids_gather;
  pic_id_t [DPB_SIZE-1:0]  ids_release_id;
  logic [DPB_SIZE-1:0]     ids_release_valid;
  logic                    ids_retire;
  logic                    mark;
  pic_id_t                 mark_id;
  logic                    out_busy;
  logic                    out_done;
  logic                    out_end_start;
  logic                    out_pic_start;
  logic                    out_slice_start;
  pic_id_t                 pic_id;
  slot_t                   pic_slot;
  logic                    seg_done;
  logic                    seg_start;
  ctb_addr_t               seg_ts;
  logic [MAX_JOBS-1:0]     slot_busy;
  pic_id_t [MAX_JOBS-1:0]  slot_pic;
  logic                    walk_done;
  logic                    walk_start;
  pic_id_t [DPB_SIZE-1:0]  ids_entry_ids;
  logic                    ids_load_damaged;
  dpb_entry_t              load_entry;
  pic_param_t              pic_param;
  slice_param_t            slice_param;
  dpb_entry_t              state_entry;
  slot_t                   state_entry_slot;
  logic                    state_entry_valid;

  // a reference is in flight while the job that decodes it has not completed; a generated picture has no job
  always_comb begin
    for (int s = 0; s < DPB_SIZE; s++) begin
      dpb_in_flight[s] = !dpb_entries[s].generated && slot_busy[dpb_entries[s].job] &&
                         slot_pic[dpb_entries[s].job] == dpb_entries[s].pic_id;
    end
  end

  // a number comes back to the free list once its picture left every DPB, but its job may still be running
  always_comb begin
    free_id_busy = 1'b0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      if (slot_busy[j] && slot_pic[j] == ids_free_id) begin
        free_id_busy = 1'b1;
      end
    end
  end

  // picture order count LSB mask of the active SPS
  assign lsb_mask = (32'd1 << i_sps.log2_max_poc_lsb) - 32'd1;

  // damage reported at a completion, for whichever stream's picture the job wrote
  assign mark    = i_job_done_valid && i_job_done_damaged && slot_busy[i_job_done];
  assign mark_id = slot_pic[i_job_done];

  always_comb begin
    for (int s = 0; s < DPB_SIZE; s++) begin
      ids_entry_ids[s] = dpb_entries[s].pic_id;
    end
  end

  always_comb begin
    load_entry         = state_entry;
    load_entry.damaged = state_entry.damaged || ids_load_damaged;
  end

  // picture setup, reference lists, segment addresses and the slice stream, one step after another
  nv_hdr_seq u_seq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_segment(i_seq_segment),
    .i_conceal(i_seq_conceal),
    .i_end(i_seq_end),
    .i_store(i_seq_store),
    .i_drop_all(i_seq_drop_all),
    .i_no_picture(i_no_picture),
    .i_skipped(i_skipped),
    .i_conceal_mode(i_conceal_mode),
    .i_job(i_cur_job),
    .i_misc(i_misc),
    .i_nal_type(i_nal_type),
    .i_nal_is_irap(i_nal_is_irap),
    .i_no_rasl(i_no_rasl),
    .i_tid(i_tid),
    .i_sh(i_sh),
    .i_sps(i_sps),
    .i_pic_param(pic_param),
    .i_job_done(i_job_done),
    .i_job_done_valid(i_job_done_valid),
    .i_dpb_entries(dpb_entries),
    .i_walk_done(walk_done),
    .i_dpb_missing(dpb_missing),
    .i_dpb_finish_done(dpb_finish_done),
    .i_dpb_cur_slot(dpb_cur_slot),
    .i_dpb_full(dpb_full),
    .i_dpb_conceal_valid(dpb_conceal_valid),
    .i_dpb_conceal_slot(dpb_conceal_slot),
    .i_dpb_release(dpb_release),
    .i_dpb_uses_damaged(dpb_uses_damaged),
    .i_dpb_ref_jobs(dpb_ref_jobs),
    .i_dpb_list_done(dpb_list_done),
    .i_dpb_num_curr(dpb_num_curr),
    .i_ids_free_valid(ids_free_valid),
    .i_ids_free_id(ids_free_id),
    .i_free_id_busy(free_id_busy),
    .i_ids_busy(o_ids_busy),
    .i_ids_release_valid(ids_release_valid),
    .i_ids_release_id(ids_release_id),
    .i_mark(mark),
    .i_mark_id(mark_id),
    .i_seg_done(seg_done),
    .i_seg_ts(seg_ts),
    .i_out_busy(out_busy),
    .i_out_done(out_done),
    .o_done(o_seq_done),
    .o_col_fail(o_seq_col_fail),
    .i_list0(dpb_list0),
    .i_list1(dpb_list1),
    .o_order_fail(o_seq_order_fail),
    .o_ref_missing(o_seq_ref_missing),
    .o_bla_cra_refs(o_seq_bla_cra_refs),
    .o_started(o_seq_started),
    .o_misc(o_seq_misc),
    .o_walk_start(walk_start),
    .o_dpb_rps_begin(dpb_rps_begin),
    .o_dpb_finish(dpb_finish),
    .o_dpb_list_start(dpb_list_start),
    .o_dpb_insert(dpb_insert),
    .o_dpb_insert_entry(dpb_insert_entry),
    .o_ids_alloc(ids_alloc),
    .o_ids_drop(ids_drop),
    .o_ids_drop_mask(ids_drop_mask),
    .o_ids_gather(ids_gather),
    .o_ids_retire(ids_retire),
    .o_seg_start(seg_start),
    .o_out_pic_start(out_pic_start),
    .o_out_slice_start(out_slice_start),
    .o_out_end_start(out_end_start),
    .o_pic_id(pic_id),
    .o_pic_poc(o_pic_poc),
    .o_pic_slot(pic_slot),
    .o_conceal_valid(conceal_valid),
    .o_conceal_slot(conceal_slot),
    .o_slot_busy(slot_busy),
    .o_slot_pic(slot_pic),
    .o_pic_info(o_pic_info),
    .o_pic_info_valid(o_pic_info_valid)
  );

  nv_hdr_params u_params (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job(i_cur_job),
    .i_poc(o_pic_poc),
    .i_slot(pic_slot),
    .i_pic_id(pic_id),
    .i_release_valid(ids_release_valid),
    .i_release_id(ids_release_id),
    .i_sps(i_sps),
    .i_pps(i_pps),
    .i_col_start(conv_col_start),
    .i_row_start(conv_row_start),
    .i_entries(dpb_entries),
    .i_in_flight(dpb_in_flight),
    .i_conceal_valid(conceal_valid),
    .i_conceal_slot(conceal_slot),
    .i_hdr(i_sh),
    .i_segment_ts(seg_ts),
    .i_end_ts(end_ts),
    .i_list0(dpb_list0),
    .i_list1(dpb_list1),
    .i_nal_offset(i_sh_nal_offset),
    .i_addr_bit(i_sh_addr_bit),
    .i_follows_refused(i_sh_follows_refused),
    .o_pic_param(pic_param),
    .o_slice_param(slice_param),
    .o_slice_ctx(o_slice_ctx)
  );

  nv_hdr_state #(
    .NUM_STREAMS(NUM_STREAMS)
  ) u_state (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_load_start(i_state_load_start),
    .i_store_start(i_state_store_start),
    .i_stream(i_state_load_start ? i_job.rec.stream : i_cur_job.rec.stream),
    .i_fresh(i_job.rec.flags[JOB_FLAG_NEW_SEQUENCE]),
    .i_misc(i_misc),
    .i_held(i_held),
    .i_entries(dpb_entries),
    .o_busy(o_state_busy),
    .o_done(o_state_done),
    .o_clear(o_state_clear),
    .o_misc_valid(o_state_misc_valid),
    .o_misc(o_state_misc),
    .o_entry_valid(state_entry_valid),
    .o_entry_slot(state_entry_slot),
    .o_entry(state_entry),
    .o_held_valid(o_state_held_valid),
    .o_held(o_state_held)
  );

  nv_hdr_rps u_walk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(walk_start),
    .i_mark_all(i_nal_is_irap && i_no_rasl),
    .i_idr(i_nal_is_idr),
    .i_poc(i_sh.poc),
    .i_lsb_mask(lsb_mask),
    .i_lt_total(i_sh.lt_total),
    .i_lt_poc(i_sh.lt_poc),
    .i_lt_used(i_sh.lt_used),
    .i_lt_msb(i_sh.lt_msb),
    .i_num_neg(i_rps_num_neg),
    .i_num_pos(i_rps_num_pos),
    .i_used0(i_rps_used0),
    .i_used1(i_rps_used1),
    .i_s0(i_rps_s0),
    .i_s1(i_rps_s1),
    .o_mark_all(o_walk_mark_all),
    .o_valid(dpb_rps_valid),
    .o_kind(dpb_rps_kind),
    .o_poc(dpb_rps_poc),
    .o_lsb_only(dpb_rps_lsb_only),
    .o_done(walk_done)
  );

  nv_hdr_dpb u_dpb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(o_state_clear),
    .i_load_valid(state_entry_valid),
    .i_load_slot(state_entry_slot),
    .i_load_entry(load_entry),
    .o_entries(dpb_entries),
    .i_rps_begin(dpb_rps_begin),
    .i_keep_all(i_conceal_mode),
    .i_mark_all_unused(i_dpb_mark_all),
    .i_rps_valid(dpb_rps_valid),
    .i_rps_kind(dpb_rps_kind),
    .i_rps_poc(dpb_rps_poc),
    .i_rps_lsb_only(dpb_rps_lsb_only),
    .i_lsb_mask(lsb_mask),
    .i_cur_poc(i_sh.poc),
    .i_cur_width(i_sps.width),
    .i_cur_height(i_sps.height),
    .i_cur_tid(i_sh.tid),
    .o_poc_in_dpb(o_poc_in_dpb),
    .o_missing(dpb_missing),
    .o_missing_poc(o_dpb_missing_poc),
    .i_in_flight(dpb_in_flight),
    .o_ref_jobs(dpb_ref_jobs),
    .i_finish(dpb_finish),
    .o_finish_done(dpb_finish_done),
    .o_cur_slot(dpb_cur_slot),
    .o_dpb_full(dpb_full),
    .o_release_mask(dpb_release),
    .o_conceal_valid(dpb_conceal_valid),
    .o_conceal_slot(dpb_conceal_slot),
    .o_uses_damaged(dpb_uses_damaged),
    .i_insert(dpb_insert),
    .i_insert_slot(pic_slot),
    .i_insert_entry(dpb_insert_entry),
    .i_mark(mark),
    .i_mark_id(mark_id),
    .i_list_start(dpb_list_start),
    .i_num_l0(i_sh.lists.num_l0),
    .i_num_l1(i_sh.slice_type == SLICE_B ? i_sh.lists.num_l1 : 5'd0),
    .i_mod_l0(i_sh.lists.mod_l0),
    .i_mod_l1(i_sh.lists.mod_l1),
    .i_entry_l0(i_sh.lists.entry_l0),
    .i_entry_l1(i_sh.lists.entry_l1),
    .o_list_done(dpb_list_done),
    .o_list0(dpb_list0),
    .o_list1(dpb_list1),
    .o_num_curr(dpb_num_curr)
  );

  nv_hdr_ids #(
    .PIC_IDS(PIC_IDS)
  ) u_ids (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_free_valid(ids_free_valid),
    .o_free_id(ids_free_id),
    .i_alloc(ids_alloc),
    .i_release(i_release),
    .i_drop(ids_drop),
    .i_drop_mask(ids_drop_mask),
    .i_entry_ids(ids_entry_ids),
    .i_gather(ids_gather),
    .i_retire(ids_retire),
    .i_retire_id(pic_id),
    .o_busy(o_ids_busy),
    .o_release_valid(ids_release_valid),
    .o_release_id(ids_release_id),
    .i_mark(mark),
    .i_mark_id(mark_id),
    .i_lookup_id(state_entry.pic_id),
    .o_lookup_damaged(ids_load_damaged)
  );

  nv_hdr_seg u_seg (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(seg_start),
    .i_addr_rs(i_sh.addr),
    .i_size_ctbs(i_sps.size_ctbs),
    .i_addr_bits(i_sps.addr_bits),
    .i_dependent_slices(i_pps.dependent_slices),
    .i_la_valid(i_la_valid),
    .i_la(i_la),
    .o_conv_start(conv_start),
    .o_conv_addr_rs(conv_addr_rs),
    .i_conv_addr_ts(conv_addr_ts),
    .i_conv_busy(o_conv_busy),
    .i_conv_done(o_conv_done),
    .o_done(seg_done),
    .o_segment_ts(seg_ts),
    .o_end_ts(end_ts)
  );

  nv_hdr_conv u_conv (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tiles_start(i_conv_tiles_start),
    .i_width_ctbs(i_sps.width_ctbs),
    .i_height_ctbs(i_sps.height_ctbs),
    .i_tiles_enabled(i_pps.tiles_enabled),
    .i_uniform(i_pps.uniform_spacing),
    .i_cols_minus1(i_pps.num_tile_cols_minus1),
    .i_rows_minus1(i_pps.num_tile_rows_minus1),
    .i_col_width_minus1(i_col_w),
    .i_row_height_minus1(i_row_h),
    .o_tiles_ok(o_conv_tiles_ok),
    .o_col_start(conv_col_start),
    .o_row_start(conv_row_start),
    .i_conv_start(conv_start),
    .i_addr_rs(conv_addr_rs),
    .o_addr_ts(conv_addr_ts),
    .o_busy(o_conv_busy),
    .o_done(o_conv_done)
  );

  nv_hdr_out u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pic_start(out_pic_start),
    .i_scaling(i_sps.scaling_list_enabled),
    .i_scaling_base(i_pps.scaling_list_present ? PS_RAM_AW'(PS_RAM_PPS + PPS_W_SCALING)
                                               : PS_RAM_AW'(PS_RAM_SPS + SPS_W_SCALING)),
    .i_pic_param(pic_param),
    .i_slice_start(out_slice_start),
    .i_slice_param(slice_param),
    .i_end_start(out_end_start),
    .o_busy(out_busy),
    .o_done(out_done),
    .i_weight_we(i_out_weight_we),
    .i_weight_index(i_out_weight_index),
    .i_weight(i_slice_weight),
    .i_entry_we(i_out_entry_we),
    .i_entry_index(i_out_entry_index),
    .i_entry(i_out_entry),
    .o_ram_en(o_out_ram_en),
    .o_ram_addr(o_out_ram_addr),
    .i_ram_rdata(i_ram_rdata),
    .o_valid(o_slice_valid),
    .i_ready(i_slice_ready),
    .o_rec(o_slice)
  );

`ifndef SYNTHESIS
  // a picture takes a number that the free list shows and no running job holds
  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) ids_alloc |-> ids_free_valid && !free_id_busy;
  endproperty
  assert property (p_alloc_free);
`endif

endmodule
