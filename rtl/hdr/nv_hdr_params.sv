module nv_hdr_params
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  // whole records come in and only the fields of the slice stream are used
  /* verilator lint_off UNUSEDSIGNAL */
  // picture
  input  job_start_t                         i_job,
  input  poc_t                               i_poc,
  input  slot_t                              i_slot,
  input  pic_id_t                            i_pic_id,
  input  logic [DPB_SIZE-1:0]                i_release_valid,
  input  pic_id_t [DPB_SIZE-1:0]             i_release_id,
  input  sps_rec_t                           i_sps,
  input  pps_rec_t                           i_pps,
  input  logic [MAX_TILE_COLS-1:0][CTB_X_W-1:0] i_col_start,
  input  logic [MAX_TILE_ROWS-1:0][CTB_Y_W-1:0] i_row_start,
  input  dpb_entry_t [DPB_SIZE-1:0]          i_entries,
  input  logic [DPB_SIZE-1:0]                i_in_flight,
  input  logic                               i_conceal_valid,
  input  slot_t                              i_conceal_slot,
  // slice segment
  input  slice_hdr_t                         i_hdr,
  input  ctb_addr_t                          i_segment_ts,
  input  ctb_addr_t                          i_end_ts,
  input  ref_entry_t [MAX_REFS-1:0]          i_list0,
  input  ref_entry_t [MAX_REFS-1:0]          i_list1,
  input  logic [OFFSET_W-1:0]                i_nal_offset,
  input  logic [BITPOS_W-1:0]                i_addr_bit,
  input  logic                               i_follows_refused,
  /* verilator lint_on UNUSEDSIGNAL */
  output pic_param_t                         o_pic_param,
  output slice_param_t                       o_slice_param,
  output slice_ctx_t                         o_slice_ctx
);

  always_comb begin
    o_pic_param = '0;
    o_pic_param.job                       = i_job.job;
    o_pic_param.stream                    = i_job.rec.stream;
    o_pic_param.poc                       = i_poc;
    o_pic_param.dpb_slot                  = i_slot;
    o_pic_param.luma_base                 = i_job.rec.luma_base;
    o_pic_param.chroma_base               = i_job.rec.chroma_base;
    o_pic_param.mf_base                   = i_job.rec.mf_base;
    o_pic_param.pitch                     = i_job.rec.pitch;
    o_pic_param.pic_id                    = i_pic_id;
    o_pic_param.ref_luma_base             = i_job.rec.ref_base;
    o_pic_param.ref_chroma_base           = i_job.rec.ref_base + ADDR_W'(i_job.rec.ref_luma_size);
    o_pic_param.release_valid             = i_release_valid;
    o_pic_param.release_id                = i_release_id;
    o_pic_param.p010                      = i_sps.bit_depth_luma > 4'd8 || i_sps.bit_depth_chroma > 4'd8;
    o_pic_param.width                     = i_sps.width;
    o_pic_param.height                    = i_sps.height;
    o_pic_param.width_ctbs                = i_sps.width_ctbs;
    o_pic_param.height_ctbs               = i_sps.height_ctbs;
    o_pic_param.size_ctbs                 = i_sps.size_ctbs;
    o_pic_param.log2_ctb                  = i_sps.log2_ctb;
    o_pic_param.log2_min_cb               = i_sps.log2_min_cb;
    o_pic_param.log2_min_tb               = i_sps.log2_min_tb;
    o_pic_param.log2_max_tb               = i_sps.log2_max_tb;
    o_pic_param.max_th_depth_inter        = i_sps.max_th_depth_inter;
    o_pic_param.max_th_depth_intra        = i_sps.max_th_depth_intra;
    o_pic_param.bit_depth_luma            = i_sps.bit_depth_luma;
    o_pic_param.bit_depth_chroma          = i_sps.bit_depth_chroma;
    o_pic_param.pcm_enabled               = i_sps.pcm_enabled;
    o_pic_param.pcm_bit_depth_luma        = i_sps.pcm_bit_depth_luma;
    o_pic_param.pcm_bit_depth_chroma      = i_sps.pcm_bit_depth_chroma;
    o_pic_param.log2_min_pcm              = i_sps.log2_min_pcm;
    o_pic_param.log2_max_pcm              = i_sps.log2_max_pcm;
    o_pic_param.pcm_loop_filter_disabled  = i_sps.pcm_loop_filter_disabled;
    o_pic_param.amp_enabled               = i_sps.amp_enabled;
    o_pic_param.sao_enabled               = i_sps.sao_enabled;
    o_pic_param.scaling_list_enabled      = i_sps.scaling_list_enabled;
    o_pic_param.strong_intra_smoothing    = i_sps.strong_intra_smoothing;
    o_pic_param.constrained_intra_pred    = i_pps.constrained_intra_pred;
    o_pic_param.transform_skip_enabled    = i_pps.transform_skip_enabled;
    o_pic_param.transquant_bypass_enabled = i_pps.transquant_bypass_enabled;
    o_pic_param.sign_data_hiding          = i_pps.sign_data_hiding;
    o_pic_param.cu_qp_delta_enabled       = i_pps.cu_qp_delta_enabled;
    o_pic_param.diff_cu_qp_delta_depth    = i_pps.diff_cu_qp_delta_depth;
    o_pic_param.cb_qp_offset              = i_pps.cb_qp_offset;
    o_pic_param.cr_qp_offset              = i_pps.cr_qp_offset;
    o_pic_param.temporal_mvp_enabled      = i_sps.temporal_mvp_enabled;
    o_pic_param.log2_parallel_merge_level = i_pps.log2_parallel_merge_level;
    o_pic_param.weighted_pred             = i_pps.weighted_pred;
    o_pic_param.weighted_bipred           = i_pps.weighted_bipred;
    o_pic_param.entropy_coding_sync       = i_pps.entropy_coding_sync;
    o_pic_param.deblocking_override_enabled = i_pps.deblocking_override_enabled;
    o_pic_param.pps_deblocking_disabled   = i_pps.deblocking_disabled;
    o_pic_param.pps_beta_offset_div2      = i_pps.beta_offset_div2;
    o_pic_param.pps_tc_offset_div2        = i_pps.tc_offset_div2;
    o_pic_param.loop_filter_across_slices = i_pps.loop_filter_across_slices;
    o_pic_param.tiles_enabled             = i_pps.tiles_enabled;
    o_pic_param.loop_filter_across_tiles  = i_pps.loop_filter_across_tiles;
    o_pic_param.num_tile_cols             = i_pps.tiles_enabled ? i_pps.num_tile_cols_minus1 + 5'd1 : 5'd1;
    o_pic_param.num_tile_rows             = i_pps.tiles_enabled ? i_pps.num_tile_rows_minus1 + 5'd1 : 5'd1;
    o_pic_param.tile_col_start            = i_col_start;
    o_pic_param.tile_row_start            = i_row_start;
    for (int s = 0; s < DPB_SIZE; s++) begin
      // a generated picture has no samples, so it is no valid reference, but grey entries take its POC and
      // marking
      o_pic_param.refs[s].valid       = i_entries[s].valid && !i_entries[s].generated;
      o_pic_param.refs[s].in_flight   = i_in_flight[s];
      o_pic_param.refs[s].long_term   = i_entries[s].long_term;
      o_pic_param.refs[s].damaged     = i_entries[s].damaged;
      o_pic_param.refs[s].job         = i_entries[s].job;
      o_pic_param.refs[s].pic_id      = i_entries[s].pic_id;
      o_pic_param.refs[s].poc         = i_entries[s].poc;
      o_pic_param.refs[s].pitch       = i_entries[s].pitch;
      o_pic_param.refs[s].mf_base     = i_entries[s].mf_base;
      o_pic_param.refs[s].ref_chroma_base = i_entries[s].ref_chroma_base;
      o_pic_param.refs[s].ref_luma_base   = i_entries[s].ref_luma_base;
    end
    o_pic_param.conceal_grey              = !i_conceal_valid;
    o_pic_param.conceal_slot              = i_conceal_slot;
  end

  always_comb begin
    o_slice_param = '0;
    o_slice_param.slice_addr_rs             = i_hdr.slice_addr;
    o_slice_param.segment_addr_ts           = i_segment_ts;
    o_slice_param.end_addr_ts               = i_end_ts;
    o_slice_param.dependent                 = i_hdr.dependent;
    o_slice_param.slice_type                = i_hdr.slice_type;
    o_slice_param.slice_qp                  = QP_W'(i_hdr.qp);
    o_slice_param.slice_cb_qp_offset        = i_hdr.cb;
    o_slice_param.slice_cr_qp_offset        = i_hdr.cr;
    o_slice_param.cabac_init_type           = i_hdr.slice_type == SLICE_I ? 2'd0 :
                                            i_hdr.slice_type == SLICE_P ? (i_hdr.lists.cabac_init ? 2'd2 : 2'd1) :
                                                                   (i_hdr.lists.cabac_init ? 2'd1 : 2'd2);
    o_slice_param.sao_luma                  = i_hdr.sao_luma;
    o_slice_param.sao_chroma                = i_hdr.sao_chroma;
    o_slice_param.deblocking_disabled       = i_hdr.dbk_disabled;
    o_slice_param.beta_offset_div2          = i_hdr.beta;
    o_slice_param.tc_offset_div2            = i_hdr.tc;
    o_slice_param.loop_filter_across_slices = i_hdr.lf_across;
    o_slice_param.temporal_mvp_enabled      = i_hdr.tmvp;
    o_slice_param.collocated_from_l0        = i_hdr.lists.col_l0;
    o_slice_param.collocated_ref_idx        = i_hdr.lists.col_idx;
    o_slice_param.mvd_l1_zero               = i_hdr.lists.mvd_l1_zero;
    o_slice_param.max_num_merge_cand        = i_hdr.merge;
    o_slice_param.num_ref_idx_l0            = i_hdr.slice_type == SLICE_I ? 5'd0 : i_hdr.lists.num_l0;
    o_slice_param.num_ref_idx_l1            = i_hdr.slice_type == SLICE_B ? i_hdr.lists.num_l1 : 5'd0;
    o_slice_param.list0                     = i_list0;
    o_slice_param.list1                     = i_list1;
    o_slice_param.luma_log2_weight_denom    = i_hdr.luma_denom;
    o_slice_param.chroma_log2_weight_denom  = i_hdr.chroma_denom;
    o_slice_param.weights_present           = i_hdr.weights;
    o_slice_param.num_entry_points          = i_hdr.num_entry;
    o_slice_param.offset_len_minus1         = i_hdr.offset_len;
    o_slice_param.nal_offset                = i_nal_offset;
    o_slice_param.addr_bit                  = i_addr_bit;
    o_slice_param.follows_refused           = i_follows_refused;
  end

  always_comb begin
    o_slice_ctx.addr_bits = i_sps.addr_bits;
    o_slice_ctx.bit_depth_luma = i_sps.bit_depth_luma;
    o_slice_ctx.height_ctbs = i_sps.height_ctbs;
    o_slice_ctx.log2_max_poc_lsb = i_sps.log2_max_poc_lsb;
    o_slice_ctx.long_term_present = i_sps.long_term_present;
    o_slice_ctx.num_lt_sps = i_sps.num_lt_sps;
    o_slice_ctx.num_st_rps = i_sps.num_st_rps;
    o_slice_ctx.sao_enabled = i_sps.sao_enabled;
    o_slice_ctx.size_ctbs = i_sps.size_ctbs;
    o_slice_ctx.temporal_mvp_enabled = i_sps.temporal_mvp_enabled;
    o_slice_ctx.beta_offset_div2 = i_pps.beta_offset_div2;
    o_slice_ctx.cabac_init_present = i_pps.cabac_init_present;
    o_slice_ctx.cb_qp_offset = i_pps.cb_qp_offset;
    o_slice_ctx.cr_qp_offset = i_pps.cr_qp_offset;
    o_slice_ctx.deblocking_disabled = i_pps.deblocking_disabled;
    o_slice_ctx.deblocking_override_enabled = i_pps.deblocking_override_enabled;
    o_slice_ctx.dependent_slices = i_pps.dependent_slices;
    o_slice_ctx.entropy_coding_sync = i_pps.entropy_coding_sync;
    o_slice_ctx.init_qp_minus26 = i_pps.init_qp_minus26;
    o_slice_ctx.lists_modification_present = i_pps.lists_modification_present;
    o_slice_ctx.loop_filter_across_slices = i_pps.loop_filter_across_slices;
    o_slice_ctx.num_extra_bits = i_pps.num_extra_bits;
    o_slice_ctx.num_ref_l0_default_minus1 = i_pps.num_ref_l0_default_minus1;
    o_slice_ctx.num_ref_l1_default_minus1 = i_pps.num_ref_l1_default_minus1;
    o_slice_ctx.num_tile_cols_minus1 = i_pps.num_tile_cols_minus1;
    o_slice_ctx.num_tile_rows_minus1 = i_pps.num_tile_rows_minus1;
    o_slice_ctx.output_flag_present = i_pps.output_flag_present;
    o_slice_ctx.slice_chroma_qp_offsets_present = i_pps.slice_chroma_qp_offsets_present;
    o_slice_ctx.slice_header_extension_present = i_pps.slice_header_extension_present;
    o_slice_ctx.tc_offset_div2 = i_pps.tc_offset_div2;
    o_slice_ctx.tiles_enabled = i_pps.tiles_enabled;
    o_slice_ctx.weighted_bipred = i_pps.weighted_bipred;
    o_slice_ctx.weighted_pred = i_pps.weighted_pred;
  end

`ifndef SYNTHESIS
  property p_releases_packed;
    @(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |-> ((o_pic_param.release_valid & (o_pic_param.release_valid + 1'b1)) == '0);
  endproperty
  assert property (p_releases_packed);
`endif

endmodule
