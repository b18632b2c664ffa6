module nv_ctu_param
  import nv_pkg::*;
  import nv_ctu_pkg::*;
(
  input  logic        i_clk,
  input  logic [PARAM_IDX_W-1:0] i_index,
  input  logic [PARAM_W-1:0] i_word,
  input  logic        i_pic_load,
  input  logic        i_slice_load,
  output pic_cfg_t    o_pic,
  output slice_cfg_t  o_slice
);

  localparam int unsigned PIC_BITS   = $bits(pic_param_t);

  // lowest set bit of a probe, the offset of one field in its record
  function automatic int unsigned lsb_of(input logic [PIC_BITS-1:0] probe);
    for (int i = 0; i < PIC_BITS; i++) begin
      if (probe[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  // bits of a field that the beat at index carries; the offset and width are constants
  function automatic logic [63:0] capture(input logic [63:0] old_value, input int unsigned offset,
                                          input int unsigned width, input logic [PARAM_IDX_W-1:0] index,
                                          input logic [PARAM_W-1:0] word);
    logic [63:0] value;
    value = old_value;
    for (int b = 0; b < 64; b++) begin
      if (b < width && 32'(index) == (offset + b) / PARAM_W) begin
        value[b] = word[(offset + b) % PARAM_W];
      end
    end
    return value;
  endfunction

  // offset of one field in its record, found from a probe with only that field set
`define NV_CTU_OFFSET(NAME, TYPE, FIELD) \
  function automatic int unsigned NAME(); \
    TYPE probe; \
    probe = '0; \
    probe.FIELD = type(probe.FIELD)'('1); \
    return lsb_of(PIC_BITS'(probe)); \
  endfunction

  `NV_CTU_OFFSET(pic_offset_job, pic_param_t, job)
  `NV_CTU_OFFSET(pic_offset_width, pic_param_t, width)
  `NV_CTU_OFFSET(pic_offset_height, pic_param_t, height)
  `NV_CTU_OFFSET(pic_offset_width_ctbs, pic_param_t, width_ctbs)
  `NV_CTU_OFFSET(pic_offset_height_ctbs, pic_param_t, height_ctbs)
  `NV_CTU_OFFSET(pic_offset_size_ctbs, pic_param_t, size_ctbs)
  `NV_CTU_OFFSET(pic_offset_log2_ctb, pic_param_t, log2_ctb)
  `NV_CTU_OFFSET(pic_offset_log2_min_cb, pic_param_t, log2_min_cb)
  `NV_CTU_OFFSET(pic_offset_log2_min_tb, pic_param_t, log2_min_tb)
  `NV_CTU_OFFSET(pic_offset_log2_max_tb, pic_param_t, log2_max_tb)
  `NV_CTU_OFFSET(pic_offset_max_th_depth_inter, pic_param_t, max_th_depth_inter)
  `NV_CTU_OFFSET(pic_offset_max_th_depth_intra, pic_param_t, max_th_depth_intra)
  `NV_CTU_OFFSET(pic_offset_bit_depth_luma, pic_param_t, bit_depth_luma)
  `NV_CTU_OFFSET(pic_offset_bit_depth_chroma, pic_param_t, bit_depth_chroma)
  `NV_CTU_OFFSET(pic_offset_pcm_enabled, pic_param_t, pcm_enabled)
  `NV_CTU_OFFSET(pic_offset_log2_min_pcm, pic_param_t, log2_min_pcm)
  `NV_CTU_OFFSET(pic_offset_log2_max_pcm, pic_param_t, log2_max_pcm)
  `NV_CTU_OFFSET(pic_offset_amp_enabled, pic_param_t, amp_enabled)
  `NV_CTU_OFFSET(pic_offset_transquant_bypass_enabled, pic_param_t, transquant_bypass_enabled)
  `NV_CTU_OFFSET(pic_offset_transform_skip_enabled, pic_param_t, transform_skip_enabled)
  `NV_CTU_OFFSET(pic_offset_cu_qp_delta_enabled, pic_param_t, cu_qp_delta_enabled)
  `NV_CTU_OFFSET(pic_offset_diff_cu_qp_delta_depth, pic_param_t, diff_cu_qp_delta_depth)
  `NV_CTU_OFFSET(pic_offset_cb_qp_offset, pic_param_t, cb_qp_offset)
  `NV_CTU_OFFSET(pic_offset_cr_qp_offset, pic_param_t, cr_qp_offset)
  `NV_CTU_OFFSET(pic_offset_entropy_coding_sync, pic_param_t, entropy_coding_sync)
  `NV_CTU_OFFSET(pic_offset_tiles_enabled, pic_param_t, tiles_enabled)
  `NV_CTU_OFFSET(pic_offset_loop_filter_across_tiles, pic_param_t, loop_filter_across_tiles)
  `NV_CTU_OFFSET(pic_offset_num_tile_cols, pic_param_t, num_tile_cols)
  `NV_CTU_OFFSET(pic_offset_num_tile_rows, pic_param_t, num_tile_rows)
  `NV_CTU_OFFSET(slice_offset_slice_addr_rs, slice_param_t, slice_addr_rs)
  `NV_CTU_OFFSET(slice_offset_segment_addr_ts, slice_param_t, segment_addr_ts)
  `NV_CTU_OFFSET(slice_offset_end_addr_ts, slice_param_t, end_addr_ts)
  `NV_CTU_OFFSET(slice_offset_dependent, slice_param_t, dependent)
  `NV_CTU_OFFSET(slice_offset_slice_type, slice_param_t, slice_type)
  `NV_CTU_OFFSET(slice_offset_slice_qp, slice_param_t, slice_qp)
  `NV_CTU_OFFSET(slice_offset_slice_cb_qp_offset, slice_param_t, slice_cb_qp_offset)
  `NV_CTU_OFFSET(slice_offset_slice_cr_qp_offset, slice_param_t, slice_cr_qp_offset)
  `NV_CTU_OFFSET(slice_offset_cabac_init_type, slice_param_t, cabac_init_type)
  `NV_CTU_OFFSET(slice_offset_sao_luma, slice_param_t, sao_luma)
  `NV_CTU_OFFSET(slice_offset_sao_chroma, slice_param_t, sao_chroma)
  `NV_CTU_OFFSET(slice_offset_loop_filter_across_slices, slice_param_t, loop_filter_across_slices)
  `NV_CTU_OFFSET(slice_offset_mvd_l1_zero, slice_param_t, mvd_l1_zero)
  `NV_CTU_OFFSET(slice_offset_max_num_merge_cand, slice_param_t, max_num_merge_cand)
  `NV_CTU_OFFSET(slice_offset_num_ref_idx_l0, slice_param_t, num_ref_idx_l0)
  `NV_CTU_OFFSET(slice_offset_num_ref_idx_l1, slice_param_t, num_ref_idx_l1)
  `NV_CTU_OFFSET(slice_offset_weights_present, slice_param_t, weights_present)
  `NV_CTU_OFFSET(slice_offset_num_entry_points, slice_param_t, num_entry_points)
  `NV_CTU_OFFSET(pic_offset_tile_col_start, pic_param_t, tile_col_start)
  `NV_CTU_OFFSET(pic_offset_tile_row_start, pic_param_t, tile_row_start)
`undef NV_CTU_OFFSET

  localparam int unsigned PIC_OFF_JOB = pic_offset_job();
  localparam int unsigned PIC_OFF_WIDTH = pic_offset_width();
  localparam int unsigned PIC_OFF_HEIGHT = pic_offset_height();
  localparam int unsigned PIC_OFF_WIDTH_CTBS = pic_offset_width_ctbs();
  localparam int unsigned PIC_OFF_HEIGHT_CTBS = pic_offset_height_ctbs();
  localparam int unsigned PIC_OFF_SIZE_CTBS = pic_offset_size_ctbs();
  localparam int unsigned PIC_OFF_LOG2_CTB = pic_offset_log2_ctb();
  localparam int unsigned PIC_OFF_LOG2_MIN_CB = pic_offset_log2_min_cb();
  localparam int unsigned PIC_OFF_LOG2_MIN_TB = pic_offset_log2_min_tb();
  localparam int unsigned PIC_OFF_LOG2_MAX_TB = pic_offset_log2_max_tb();
  localparam int unsigned PIC_OFF_MAX_TH_DEPTH_INTER = pic_offset_max_th_depth_inter();
  localparam int unsigned PIC_OFF_MAX_TH_DEPTH_INTRA = pic_offset_max_th_depth_intra();
  localparam int unsigned PIC_OFF_BIT_DEPTH_LUMA = pic_offset_bit_depth_luma();
  localparam int unsigned PIC_OFF_BIT_DEPTH_CHROMA = pic_offset_bit_depth_chroma();
  localparam int unsigned PIC_OFF_PCM_ENABLED = pic_offset_pcm_enabled();
  localparam int unsigned PIC_OFF_LOG2_MIN_PCM = pic_offset_log2_min_pcm();
  localparam int unsigned PIC_OFF_LOG2_MAX_PCM = pic_offset_log2_max_pcm();
  localparam int unsigned PIC_OFF_AMP_ENABLED = pic_offset_amp_enabled();
  localparam int unsigned PIC_OFF_TRANSQUANT_BYPASS_ENABLED = pic_offset_transquant_bypass_enabled();
  localparam int unsigned PIC_OFF_TRANSFORM_SKIP_ENABLED = pic_offset_transform_skip_enabled();
  localparam int unsigned PIC_OFF_CU_QP_DELTA_ENABLED = pic_offset_cu_qp_delta_enabled();
  localparam int unsigned PIC_OFF_DIFF_CU_QP_DELTA_DEPTH = pic_offset_diff_cu_qp_delta_depth();
  localparam int unsigned PIC_OFF_CB_QP_OFFSET = pic_offset_cb_qp_offset();
  localparam int unsigned PIC_OFF_CR_QP_OFFSET = pic_offset_cr_qp_offset();
  localparam int unsigned PIC_OFF_ENTROPY_CODING_SYNC = pic_offset_entropy_coding_sync();
  localparam int unsigned PIC_OFF_TILES_ENABLED = pic_offset_tiles_enabled();
  localparam int unsigned PIC_OFF_LOOP_FILTER_ACROSS_TILES = pic_offset_loop_filter_across_tiles();
  localparam int unsigned PIC_OFF_NUM_TILE_COLS = pic_offset_num_tile_cols();
  localparam int unsigned PIC_OFF_TILE_COL_START = pic_offset_tile_col_start();
  localparam int unsigned PIC_OFF_TILE_ROW_START = pic_offset_tile_row_start();
  localparam int unsigned PIC_OFF_NUM_TILE_ROWS = pic_offset_num_tile_rows();
  localparam int unsigned SLICE_OFF_SLICE_ADDR_RS = slice_offset_slice_addr_rs();
  localparam int unsigned SLICE_OFF_SEGMENT_ADDR_TS = slice_offset_segment_addr_ts();
  localparam int unsigned SLICE_OFF_END_ADDR_TS = slice_offset_end_addr_ts();
  localparam int unsigned SLICE_OFF_DEPENDENT = slice_offset_dependent();
  localparam int unsigned SLICE_OFF_SLICE_TYPE = slice_offset_slice_type();
  localparam int unsigned SLICE_OFF_SLICE_QP = slice_offset_slice_qp();
  localparam int unsigned SLICE_OFF_SLICE_CB_QP_OFFSET = slice_offset_slice_cb_qp_offset();
  localparam int unsigned SLICE_OFF_SLICE_CR_QP_OFFSET = slice_offset_slice_cr_qp_offset();
  localparam int unsigned SLICE_OFF_CABAC_INIT_TYPE = slice_offset_cabac_init_type();
  localparam int unsigned SLICE_OFF_SAO_LUMA = slice_offset_sao_luma();
  localparam int unsigned SLICE_OFF_SAO_CHROMA = slice_offset_sao_chroma();
  localparam int unsigned SLICE_OFF_LOOP_FILTER_ACROSS_SLICES = slice_offset_loop_filter_across_slices();
  localparam int unsigned SLICE_OFF_MVD_L1_ZERO = slice_offset_mvd_l1_zero();
  localparam int unsigned SLICE_OFF_MAX_NUM_MERGE_CAND = slice_offset_max_num_merge_cand();
  localparam int unsigned SLICE_OFF_NUM_REF_IDX_L0 = slice_offset_num_ref_idx_l0();
  localparam int unsigned SLICE_OFF_NUM_REF_IDX_L1 = slice_offset_num_ref_idx_l1();
  localparam int unsigned SLICE_OFF_WEIGHTS_PRESENT = slice_offset_weights_present();
  localparam int unsigned SLICE_OFF_NUM_ENTRY_POINTS = slice_offset_num_entry_points();

  pic_cfg_t   pic_r;
  pic_cfg_t   pic_nxt;
  slice_cfg_t slice_r;
  slice_cfg_t slice_nxt;

  always_comb begin
    pic_nxt = pic_r;
    if (i_pic_load) begin
      pic_nxt.job = $bits(pic_r.job)'(capture(64'(pic_r.job), PIC_OFF_JOB, $bits(pic_r.job), i_index, i_word));
      pic_nxt.width = $bits(pic_r.width)'(capture(64'(pic_r.width), PIC_OFF_WIDTH, $bits(pic_r.width), i_index, i_word));
      pic_nxt.height = $bits(pic_r.height)'(capture(64'(pic_r.height), PIC_OFF_HEIGHT, $bits(pic_r.height), i_index, i_word));
      pic_nxt.width_ctbs = $bits(pic_r.width_ctbs)'(capture(64'(pic_r.width_ctbs), PIC_OFF_WIDTH_CTBS, $bits(pic_r.width_ctbs), i_index, i_word));
      pic_nxt.height_ctbs = $bits(pic_r.height_ctbs)'(capture(64'(pic_r.height_ctbs), PIC_OFF_HEIGHT_CTBS, $bits(pic_r.height_ctbs), i_index, i_word));
      pic_nxt.size_ctbs = $bits(pic_r.size_ctbs)'(capture(64'(pic_r.size_ctbs), PIC_OFF_SIZE_CTBS, $bits(pic_r.size_ctbs), i_index, i_word));
      pic_nxt.log2_ctb = $bits(pic_r.log2_ctb)'(capture(64'(pic_r.log2_ctb), PIC_OFF_LOG2_CTB, $bits(pic_r.log2_ctb), i_index, i_word));
      pic_nxt.log2_min_cb = $bits(pic_r.log2_min_cb)'(capture(64'(pic_r.log2_min_cb), PIC_OFF_LOG2_MIN_CB, $bits(pic_r.log2_min_cb), i_index, i_word));
      pic_nxt.log2_min_tb = $bits(pic_r.log2_min_tb)'(capture(64'(pic_r.log2_min_tb), PIC_OFF_LOG2_MIN_TB, $bits(pic_r.log2_min_tb), i_index, i_word));
      pic_nxt.log2_max_tb = $bits(pic_r.log2_max_tb)'(capture(64'(pic_r.log2_max_tb), PIC_OFF_LOG2_MAX_TB, $bits(pic_r.log2_max_tb), i_index, i_word));
      pic_nxt.max_th_depth_inter = $bits(pic_r.max_th_depth_inter)'(capture(64'(pic_r.max_th_depth_inter), PIC_OFF_MAX_TH_DEPTH_INTER, $bits(pic_r.max_th_depth_inter), i_index, i_word));
      pic_nxt.max_th_depth_intra = $bits(pic_r.max_th_depth_intra)'(capture(64'(pic_r.max_th_depth_intra), PIC_OFF_MAX_TH_DEPTH_INTRA, $bits(pic_r.max_th_depth_intra), i_index, i_word));
      pic_nxt.bit_depth_luma = $bits(pic_r.bit_depth_luma)'(capture(64'(pic_r.bit_depth_luma), PIC_OFF_BIT_DEPTH_LUMA, $bits(pic_r.bit_depth_luma), i_index, i_word));
      pic_nxt.bit_depth_chroma = $bits(pic_r.bit_depth_chroma)'(capture(64'(pic_r.bit_depth_chroma), PIC_OFF_BIT_DEPTH_CHROMA, $bits(pic_r.bit_depth_chroma), i_index, i_word));
      pic_nxt.pcm_enabled = $bits(pic_r.pcm_enabled)'(capture(64'(pic_r.pcm_enabled), PIC_OFF_PCM_ENABLED, $bits(pic_r.pcm_enabled), i_index, i_word));
      pic_nxt.log2_min_pcm = $bits(pic_r.log2_min_pcm)'(capture(64'(pic_r.log2_min_pcm), PIC_OFF_LOG2_MIN_PCM, $bits(pic_r.log2_min_pcm), i_index, i_word));
      pic_nxt.log2_max_pcm = $bits(pic_r.log2_max_pcm)'(capture(64'(pic_r.log2_max_pcm), PIC_OFF_LOG2_MAX_PCM, $bits(pic_r.log2_max_pcm), i_index, i_word));
      pic_nxt.amp_enabled = $bits(pic_r.amp_enabled)'(capture(64'(pic_r.amp_enabled), PIC_OFF_AMP_ENABLED, $bits(pic_r.amp_enabled), i_index, i_word));
      pic_nxt.transquant_bypass_enabled = $bits(pic_r.transquant_bypass_enabled)'(capture(64'(pic_r.transquant_bypass_enabled), PIC_OFF_TRANSQUANT_BYPASS_ENABLED, $bits(pic_r.transquant_bypass_enabled), i_index, i_word));
      pic_nxt.transform_skip_enabled = $bits(pic_r.transform_skip_enabled)'(capture(64'(pic_r.transform_skip_enabled), PIC_OFF_TRANSFORM_SKIP_ENABLED, $bits(pic_r.transform_skip_enabled), i_index, i_word));
      pic_nxt.cu_qp_delta_enabled = $bits(pic_r.cu_qp_delta_enabled)'(capture(64'(pic_r.cu_qp_delta_enabled), PIC_OFF_CU_QP_DELTA_ENABLED, $bits(pic_r.cu_qp_delta_enabled), i_index, i_word));
      pic_nxt.diff_cu_qp_delta_depth = $bits(pic_r.diff_cu_qp_delta_depth)'(capture(64'(pic_r.diff_cu_qp_delta_depth), PIC_OFF_DIFF_CU_QP_DELTA_DEPTH, $bits(pic_r.diff_cu_qp_delta_depth), i_index, i_word));
      pic_nxt.cb_qp_offset = $bits(pic_r.cb_qp_offset)'(capture(64'(pic_r.cb_qp_offset), PIC_OFF_CB_QP_OFFSET, $bits(pic_r.cb_qp_offset), i_index, i_word));
      pic_nxt.cr_qp_offset = $bits(pic_r.cr_qp_offset)'(capture(64'(pic_r.cr_qp_offset), PIC_OFF_CR_QP_OFFSET, $bits(pic_r.cr_qp_offset), i_index, i_word));
      pic_nxt.entropy_coding_sync = $bits(pic_r.entropy_coding_sync)'(capture(64'(pic_r.entropy_coding_sync), PIC_OFF_ENTROPY_CODING_SYNC, $bits(pic_r.entropy_coding_sync), i_index, i_word));
      pic_nxt.tiles_enabled = $bits(pic_r.tiles_enabled)'(capture(64'(pic_r.tiles_enabled), PIC_OFF_TILES_ENABLED, $bits(pic_r.tiles_enabled), i_index, i_word));
      pic_nxt.loop_filter_across_tiles = $bits(pic_r.loop_filter_across_tiles)'(capture(64'(pic_r.loop_filter_across_tiles), PIC_OFF_LOOP_FILTER_ACROSS_TILES, $bits(pic_r.loop_filter_across_tiles), i_index, i_word));
      pic_nxt.num_tile_cols = $bits(pic_r.num_tile_cols)'(capture(64'(pic_r.num_tile_cols), PIC_OFF_NUM_TILE_COLS, $bits(pic_r.num_tile_cols), i_index, i_word));
      pic_nxt.num_tile_rows = $bits(pic_r.num_tile_rows)'(capture(64'(pic_r.num_tile_rows), PIC_OFF_NUM_TILE_ROWS, $bits(pic_r.num_tile_rows), i_index, i_word));
      for (int c = 0; c < MAX_TILE_COLS; c++) begin
        pic_nxt.tile_col_start[CTB_X_W * c +: CTB_X_W] =
            CTB_X_W'(capture(64'(pic_r.tile_col_start[CTB_X_W * c +: CTB_X_W]), PIC_OFF_TILE_COL_START + CTB_X_W * c,
                             CTB_X_W, i_index, i_word));
      end
      for (int r = 0; r < MAX_TILE_ROWS; r++) begin
        pic_nxt.tile_row_start[CTB_Y_W * r +: CTB_Y_W] =
            CTB_Y_W'(capture(64'(pic_r.tile_row_start[CTB_Y_W * r +: CTB_Y_W]), PIC_OFF_TILE_ROW_START + CTB_Y_W * r,
                             CTB_Y_W, i_index, i_word));
      end
    end
  end

  always_comb begin
    slice_nxt = slice_r;
    if (i_slice_load) begin
      slice_nxt.slice_addr_rs = $bits(slice_r.slice_addr_rs)'(capture(64'(slice_r.slice_addr_rs), SLICE_OFF_SLICE_ADDR_RS, $bits(slice_r.slice_addr_rs), i_index, i_word));
      slice_nxt.segment_addr_ts = $bits(slice_r.segment_addr_ts)'(capture(64'(slice_r.segment_addr_ts), SLICE_OFF_SEGMENT_ADDR_TS, $bits(slice_r.segment_addr_ts), i_index, i_word));
      slice_nxt.end_addr_ts = $bits(slice_r.end_addr_ts)'(capture(64'(slice_r.end_addr_ts), SLICE_OFF_END_ADDR_TS, $bits(slice_r.end_addr_ts), i_index, i_word));
      slice_nxt.dependent = $bits(slice_r.dependent)'(capture(64'(slice_r.dependent), SLICE_OFF_DEPENDENT, $bits(slice_r.dependent), i_index, i_word));
      slice_nxt.slice_type = slice_type_e'(capture(64'(slice_r.slice_type), SLICE_OFF_SLICE_TYPE, $bits(slice_r.slice_type), i_index, i_word));
      slice_nxt.slice_qp = $bits(slice_r.slice_qp)'(capture(64'(slice_r.slice_qp), SLICE_OFF_SLICE_QP, $bits(slice_r.slice_qp), i_index, i_word));
      slice_nxt.slice_cb_qp_offset = $bits(slice_r.slice_cb_qp_offset)'(capture(64'(slice_r.slice_cb_qp_offset), SLICE_OFF_SLICE_CB_QP_OFFSET, $bits(slice_r.slice_cb_qp_offset), i_index, i_word));
      slice_nxt.slice_cr_qp_offset = $bits(slice_r.slice_cr_qp_offset)'(capture(64'(slice_r.slice_cr_qp_offset), SLICE_OFF_SLICE_CR_QP_OFFSET, $bits(slice_r.slice_cr_qp_offset), i_index, i_word));
      slice_nxt.cabac_init_type = $bits(slice_r.cabac_init_type)'(capture(64'(slice_r.cabac_init_type), SLICE_OFF_CABAC_INIT_TYPE, $bits(slice_r.cabac_init_type), i_index, i_word));
      slice_nxt.sao_luma = $bits(slice_r.sao_luma)'(capture(64'(slice_r.sao_luma), SLICE_OFF_SAO_LUMA, $bits(slice_r.sao_luma), i_index, i_word));
      slice_nxt.sao_chroma = $bits(slice_r.sao_chroma)'(capture(64'(slice_r.sao_chroma), SLICE_OFF_SAO_CHROMA, $bits(slice_r.sao_chroma), i_index, i_word));
      slice_nxt.loop_filter_across_slices = $bits(slice_r.loop_filter_across_slices)'(capture(64'(slice_r.loop_filter_across_slices), SLICE_OFF_LOOP_FILTER_ACROSS_SLICES, $bits(slice_r.loop_filter_across_slices), i_index, i_word));
      slice_nxt.mvd_l1_zero = $bits(slice_r.mvd_l1_zero)'(capture(64'(slice_r.mvd_l1_zero), SLICE_OFF_MVD_L1_ZERO, $bits(slice_r.mvd_l1_zero), i_index, i_word));
      slice_nxt.max_num_merge_cand = $bits(slice_r.max_num_merge_cand)'(capture(64'(slice_r.max_num_merge_cand), SLICE_OFF_MAX_NUM_MERGE_CAND, $bits(slice_r.max_num_merge_cand), i_index, i_word));
      slice_nxt.num_ref_idx_l0 = $bits(slice_r.num_ref_idx_l0)'(capture(64'(slice_r.num_ref_idx_l0), SLICE_OFF_NUM_REF_IDX_L0, $bits(slice_r.num_ref_idx_l0), i_index, i_word));
      slice_nxt.num_ref_idx_l1 = $bits(slice_r.num_ref_idx_l1)'(capture(64'(slice_r.num_ref_idx_l1), SLICE_OFF_NUM_REF_IDX_L1, $bits(slice_r.num_ref_idx_l1), i_index, i_word));
      slice_nxt.weights_present = $bits(slice_r.weights_present)'(capture(64'(slice_r.weights_present), SLICE_OFF_WEIGHTS_PRESENT, $bits(slice_r.weights_present), i_index, i_word));
      slice_nxt.num_entry_points = $bits(slice_r.num_entry_points)'(capture(64'(slice_r.num_entry_points), SLICE_OFF_NUM_ENTRY_POINTS, $bits(slice_r.num_entry_points), i_index, i_word));
    end
  end

  // parameters are datapath: every field is written by the beats before it is used
  always_ff @(posedge i_clk) begin
    pic_r <= pic_nxt;
    slice_r <= slice_nxt;
  end

  assign o_pic = pic_r;
  assign o_slice = slice_r;

endmodule
