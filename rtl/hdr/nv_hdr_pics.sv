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
  input  slot_t                       i_conceal_slot,
  input  logic                        i_conceal_valid,
  input  logic                        i_conv_tiles_start,
  input  logic                        i_dpb_finish,
  input  logic                        i_dpb_insert,
  input  dpb_entry_t                  i_dpb_insert_entry,
  input  logic                        i_dpb_list_start,
  input  logic                        i_dpb_mark_all,
  input  logic                        i_dpb_rps_begin,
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
  input  logic                        i_ids_alloc,
  input  logic                        i_ids_drop,
  input  logic [DPB_SIZE-1:0]         i_ids_drop_mask,
  input  logic                        i_ids_gather,
  input  logic                        i_ids_retire,
  input  job_start_t                  i_cur_job,
  input  poc_t                        i_lsb_mask,
  input  stream_misc_t                i_misc,
  input  sps_rec_t                    i_held,
  input  logic                        i_nal_is_idr,
  input  logic                        i_nal_is_irap,
  input  logic                        i_no_rasl,
  input  logic                        i_out_end_start,
  input  logic [31:0]                 i_out_entry,
  input  logic [8:0]                  i_out_entry_index,
  input  logic                        i_out_entry_we,
  input  logic                        i_out_pic_start,
  input  logic                        i_out_slice_start,
  input  logic [4:0]                  i_out_weight_index,
  input  logic                        i_out_weight_we,
  input  pic_id_t                     i_pic_id,
  input  poc_t                        i_pic_poc,
  input  slot_t                       i_pic_slot,
  input  pps_rec_t                    i_pps,
  input  word_t                       i_ram_rdata,
  input  logic [MAX_TILE_ROWS-1:0][7:0] i_row_h,
  input  logic [4:0]                  i_rps_num_neg,
  input  logic [4:0]                  i_rps_num_pos,
  input  logic [15:0][15:0]           i_rps_s0,
  input  logic [15:0][15:0]           i_rps_s1,
  input  logic [15:0]                 i_rps_used0,
  input  logic [15:0]                 i_rps_used1,
  input  logic                        i_seg_start,
  input  slice_hdr_t                  i_sh,
  input  weight_t                     i_slice_weight,
  input  logic [MAX_JOBS-1:0]         i_slot_busy,
  input  pic_id_t [MAX_JOBS-1:0]      i_slot_pic,
  input  sps_rec_t                    i_sps,
  input  logic                        i_state_load_start,
  input  logic                        i_state_store_start,
  input  logic                        i_walk_start,
  output logic                        o_conv_busy,
  output logic                        o_conv_done,
  output logic                        o_conv_tiles_ok,
  output slot_t                       o_dpb_conceal_slot,
  output logic                        o_dpb_conceal_valid,
  output slot_t                       o_dpb_cur_slot,
  output dpb_entry_t [DPB_SIZE-1:0]   o_dpb_entries,
  output logic                        o_dpb_finish_done,
  output logic                        o_dpb_full,
  output logic                        o_dpb_list_done,
  output logic                        o_dpb_missing,
  output logic [7:0]                  o_dpb_missing_poc,
  output logic [4:0]                  o_dpb_num_curr,
  output logic [MAX_JOBS-1:0]         o_dpb_ref_jobs,
  output logic [DPB_SIZE-1:0]         o_dpb_release,
  output logic                        o_dpb_uses_damaged,
  output logic                        o_free_id_busy,
  output logic                        o_ids_busy,
  output pic_id_t                     o_ids_free_id,
  output logic                        o_ids_free_valid,
  output pic_id_t [DPB_SIZE-1:0]      o_ids_release_id,
  output logic [DPB_SIZE-1:0]         o_ids_release_valid,
  output logic                        o_mark,
  output pic_id_t                     o_mark_id,
  output nv_pkg::slice_rec_t          o_slice,
  output logic                        o_slice_valid,
  output logic                        o_out_busy,
  output logic                        o_out_done,
  output logic [PS_RAM_AW-1:0]        o_out_ram_addr,
  output logic                        o_out_ram_en,
  output pic_param_t                  o_pic_param,
  output logic                        o_seg_done,
  output ctb_addr_t                   o_seg_ts,
  output slice_ctx_t                  o_slice_ctx,
  output logic                        o_state_busy,
  output logic                        o_state_clear,
  output logic                        o_state_done,
  output stream_misc_t                o_state_misc,
  output logic                        o_state_held_valid,
  output sps_rec_t                    o_state_held,
  output logic                        o_state_misc_valid,
  output logic                        o_walk_done,
  output logic                        o_walk_mark_all
);

  ctb_addr_t               conv_addr_rs;
  ctb_addr_t               conv_addr_ts;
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
  ctb_addr_t               end_ts;
  pic_id_t [DPB_SIZE-1:0]  ids_entry_ids;
  logic                    ids_load_damaged;
  dpb_entry_t              load_entry;
  slice_param_t            slice_param;
  dpb_entry_t              state_entry;
  slot_t                   state_entry_slot;
  logic                    state_entry_valid;

  // a reference is in flight while the job that decodes it has not completed
  always_comb begin
    for (int s = 0; s < DPB_SIZE; s++) begin
      dpb_in_flight[s] = i_slot_busy[o_dpb_entries[s].job] && i_slot_pic[o_dpb_entries[s].job] == o_dpb_entries[s].pic_id;
    end
  end

  // a number comes back to the free list once its picture left every DPB, but its job may still be running
  always_comb begin
    o_free_id_busy = 1'b0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      if (i_slot_busy[j] && i_slot_pic[j] == o_ids_free_id) begin
        o_free_id_busy = 1'b1;
      end
    end
  end

  // damage reported at a completion, for whichever stream's picture the job wrote
  assign o_mark    = i_job_done_valid && i_job_done_damaged && i_slot_busy[i_job_done];
  assign o_mark_id = i_slot_pic[i_job_done];

  always_comb begin
    for (int s = 0; s < DPB_SIZE; s++) begin
      ids_entry_ids[s] = o_dpb_entries[s].pic_id;
    end
  end

  always_comb begin
    load_entry         = state_entry;
    load_entry.damaged = state_entry.damaged || ids_load_damaged;
  end

  nv_hdr_params u_params (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job(i_cur_job),
    .i_poc(i_pic_poc),
    .i_slot(i_pic_slot),
    .i_pic_id(i_pic_id),
    .i_release_valid(o_ids_release_valid),
    .i_release_id(o_ids_release_id),
    .i_sps(i_sps),
    .i_pps(i_pps),
    .i_col_start(conv_col_start),
    .i_row_start(conv_row_start),
    .i_entries(o_dpb_entries),
    .i_in_flight(dpb_in_flight),
    .i_conceal_valid(i_conceal_valid),
    .i_conceal_slot(i_conceal_slot),
    .i_hdr(i_sh),
    .i_segment_ts(o_seg_ts),
    .i_end_ts(end_ts),
    .i_list0(dpb_list0),
    .i_list1(dpb_list1),
    .o_pic_param(o_pic_param),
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
    .i_entries(o_dpb_entries),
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
    .i_start(i_walk_start),
    .i_mark_all(i_nal_is_irap && i_no_rasl),
    .i_idr(i_nal_is_idr),
    .i_poc(i_sh.poc),
    .i_lsb_mask(i_lsb_mask),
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
    .o_done(o_walk_done)
  );

  nv_hdr_dpb u_dpb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(o_state_clear),
    .i_load_valid(state_entry_valid),
    .i_load_slot(state_entry_slot),
    .i_load_entry(load_entry),
    .o_entries(o_dpb_entries),
    .i_rps_begin(i_dpb_rps_begin),
    .i_keep_all(i_conceal_mode),
    .i_mark_all_unused(i_dpb_mark_all),
    .i_rps_valid(dpb_rps_valid),
    .i_rps_kind(dpb_rps_kind),
    .i_rps_poc(dpb_rps_poc),
    .i_rps_lsb_only(dpb_rps_lsb_only),
    .i_lsb_mask(i_lsb_mask),
    .i_cur_poc(i_sh.poc),
    .i_cur_width(i_sps.width),
    .i_cur_height(i_sps.height),
    .o_missing(o_dpb_missing),
    .o_missing_poc(o_dpb_missing_poc),
    .i_in_flight(dpb_in_flight),
    .o_ref_jobs(o_dpb_ref_jobs),
    .i_finish(i_dpb_finish),
    .o_finish_done(o_dpb_finish_done),
    .o_cur_slot(o_dpb_cur_slot),
    .o_dpb_full(o_dpb_full),
    .o_release_mask(o_dpb_release),
    .o_conceal_valid(o_dpb_conceal_valid),
    .o_conceal_slot(o_dpb_conceal_slot),
    .o_uses_damaged(o_dpb_uses_damaged),
    .i_insert(i_dpb_insert),
    .i_insert_slot(i_pic_slot),
    .i_insert_entry(i_dpb_insert_entry),
    .i_mark(o_mark),
    .i_mark_id(o_mark_id),
    .i_list_start(i_dpb_list_start),
    .i_num_l0(i_sh.num_l0),
    .i_num_l1(i_sh.slice_type == SLICE_B ? i_sh.num_l1 : 5'd0),
    .i_mod_l0(i_sh.mod_l0),
    .i_mod_l1(i_sh.mod_l1),
    .i_entry_l0(i_sh.entry_l0),
    .i_entry_l1(i_sh.entry_l1),
    .o_list_done(o_dpb_list_done),
    .o_list0(dpb_list0),
    .o_list1(dpb_list1),
    .o_num_curr(o_dpb_num_curr)
  );

  nv_hdr_ids #(
    .PIC_IDS(PIC_IDS)
  ) u_ids (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_free_valid(o_ids_free_valid),
    .o_free_id(o_ids_free_id),
    .i_alloc(i_ids_alloc),
    .i_release(i_release),
    .i_drop(i_ids_drop),
    .i_drop_mask(i_ids_drop_mask),
    .i_entry_ids(ids_entry_ids),
    .i_gather(i_ids_gather),
    .i_retire(i_ids_retire),
    .i_retire_id(i_pic_id),
    .o_busy(o_ids_busy),
    .o_release_valid(o_ids_release_valid),
    .o_release_id(o_ids_release_id),
    .i_mark(o_mark),
    .i_mark_id(o_mark_id),
    .i_lookup_id(state_entry.pic_id),
    .o_lookup_damaged(ids_load_damaged)
  );

  nv_hdr_seg u_seg (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_seg_start),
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
    .o_done(o_seg_done),
    .o_segment_ts(o_seg_ts),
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
    .i_pic_start(i_out_pic_start),
    .i_scaling(i_sps.scaling_list_enabled),
    .i_scaling_base(i_pps.scaling_list_present ? PS_RAM_AW'(PS_RAM_PPS + PPS_W_SCALING)
                                               : PS_RAM_AW'(PS_RAM_SPS + SPS_W_SCALING)),
    .i_pic_param(o_pic_param),
    .i_slice_start(i_out_slice_start),
    .i_slice_param(slice_param),
    .i_end_start(i_out_end_start),
    .o_busy(o_out_busy),
    .o_done(o_out_done),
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
    @(posedge i_clk) disable iff (!i_rst_n) i_ids_alloc |-> o_ids_free_valid && !o_free_id_busy;
  endproperty
  assert property (p_alloc_free);
`endif

endmodule
