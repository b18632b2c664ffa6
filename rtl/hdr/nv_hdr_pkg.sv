package nv_hdr_pkg;

  import nv_pkg::*;

  localparam int unsigned WORD_W       = 256;
  localparam int unsigned WORD_BYTES   = WORD_W / 8;

  // context area of a stream
  localparam int unsigned SPS_SLOTS      = 16;
  localparam int unsigned PPS_SLOTS      = 64;
  localparam int unsigned VPS_SLOTS      = 16;
  localparam int unsigned SPS_SLOT_BYTES = 4096;
  localparam int unsigned PPS_SLOT_BYTES = 2048;
  localparam int unsigned PPS_AREA_BASE  = SPS_SLOTS * SPS_SLOT_BYTES;

  // SPS record, in 32-byte words
  localparam int unsigned SPS_W_MAIN     = 0;
  localparam int unsigned SPS_W_RPS_CNT  = 2;
  localparam int unsigned SPS_W_RPS      = 10;
  localparam int unsigned SPS_W_LT       = 74;
  localparam int unsigned SPS_W_SCALING  = 78;
  localparam int unsigned SPS_WORDS      = 110;

  // PPS record, in 32-byte words
  localparam int unsigned PPS_W_MAIN     = 0;
  localparam int unsigned PPS_W_COLS     = 1;
  localparam int unsigned PPS_W_ROWS     = 2;
  localparam int unsigned PPS_W_SCALING  = 3;
  localparam int unsigned PPS_WORDS      = 35;

  // on-chip parameter-set SRAM: active SPS, active PPS, record being built
  localparam int unsigned PS_RAM_SPS     = 0;
  localparam int unsigned PS_RAM_PPS     = 128;
  localparam int unsigned PS_RAM_STAGE   = 192;
  localparam int unsigned PS_RAM_DEPTH   = 320;
  localparam int unsigned PS_RAM_AW      = 9;

  localparam int unsigned SCALING_BYTES  = 1000;
  localparam int unsigned SCALING_WORDS  = 32;
  localparam int unsigned SCALING_BEATS  = 125;

  localparam int unsigned MAX_ST_RPS     = 64;
  localparam int unsigned MAX_LT_SPS     = 32;
  localparam int unsigned MAX_ENTRY      = 512;
  localparam int unsigned MAX_LT_SLICE   = 16;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    logic [3:0]               sps_id;
    logic [3:0]               vps_id;
    logic [2:0]               max_sub_layers_minus1;
    logic [1:0]               chroma_format_idc;
    logic [12:0]              width;
    logic [11:0]              height;
    logic [CTB_X_W-1:0]       width_ctbs;
    logic [CTB_Y_W-1:0]       height_ctbs;
    logic [15:0]              size_ctbs;
    logic [4:0]               addr_bits;
    logic [15:0]              conf_left;
    logic [15:0]              conf_right;
    logic [15:0]              conf_top;
    logic [15:0]              conf_bottom;
    logic [3:0]               bit_depth_luma;
    logic [3:0]               bit_depth_chroma;
    logic [4:0]               log2_max_poc_lsb;
    logic [3:0]               max_dec_pic_buffering_minus1;
    logic [3:0]               max_num_reorder;
    logic [31:0]              max_latency_increase_plus1;
    logic [2:0]               log2_min_cb;
    logic [2:0]               log2_ctb;
    logic [2:0]               log2_min_tb;
    logic [2:0]               log2_max_tb;
    logic [2:0]               max_th_depth_inter;
    logic [2:0]               max_th_depth_intra;
    logic                     scaling_list_enabled;
    logic                     amp_enabled;
    logic                     sao_enabled;
    logic                     pcm_enabled;
    logic [3:0]               pcm_bit_depth_luma;
    logic [3:0]               pcm_bit_depth_chroma;
    logic [2:0]               log2_min_pcm;
    logic [2:0]               log2_max_pcm;
    logic                     pcm_loop_filter_disabled;
    logic [6:0]               num_st_rps;
    logic                     long_term_present;
    logic [5:0]               num_lt_sps;
    logic                     temporal_mvp_enabled;
    logic                     strong_intra_smoothing;
  } sps_rec_t;

  typedef struct packed {
    logic [5:0]               pps_id;
    logic [3:0]               sps_id;
    logic                     dependent_slices;
    logic                     output_flag_present;
    logic [2:0]               num_extra_bits;
    logic                     sign_data_hiding;
    logic                     cabac_init_present;
    logic [3:0]               num_ref_l0_default_minus1;
    logic [3:0]               num_ref_l1_default_minus1;
    logic signed [6:0]        init_qp_minus26;
    logic                     constrained_intra_pred;
    logic                     transform_skip_enabled;
    logic                     cu_qp_delta_enabled;
    logic [2:0]               diff_cu_qp_delta_depth;
    logic signed [4:0]        cb_qp_offset;
    logic signed [4:0]        cr_qp_offset;
    logic                     slice_chroma_qp_offsets_present;
    logic                     weighted_pred;
    logic                     weighted_bipred;
    logic                     transquant_bypass_enabled;
    logic                     tiles_enabled;
    logic                     entropy_coding_sync;
    logic [4:0]               num_tile_cols_minus1;
    logic [4:0]               num_tile_rows_minus1;
    logic                     uniform_spacing;
    logic                     loop_filter_across_tiles;
    logic                     loop_filter_across_slices;
    logic                     deblocking_override_enabled;
    logic                     deblocking_disabled;
    logic signed [3:0]        beta_offset_div2;
    logic signed [3:0]        tc_offset_div2;
    logic                     scaling_list_present;
    logic                     lists_modification_present;
    logic [2:0]               log2_parallel_merge_level;
    logic                     slice_header_extension_present;
  } pps_rec_t;

  // one decoded picture of a stream
  typedef struct packed {
    logic                     valid;
    logic                     long_term;
    logic                     damaged;
    job_t                     job;
    pic_id_t                  pic_id;
    poc_t                     poc;
    pitch_t                   pitch;
    addr_t                    ref_luma_base;
    addr_t                    ref_chroma_base;
    addr_t                    mf_base;
    logic [12:0]              width;
    logic [11:0]              height;
    logic [2:0]               tid;
    logic                     concealed;
    // mid-grey picture made for a missing reference, with no number, samples or motion in memory
    logic                     generated;
  } dpb_entry_t;

  localparam int unsigned STATE_W = $bits(dpb_entry_t) > $bits(sps_rec_t) ? $bits(dpb_entry_t) : $bits(sps_rec_t);

  // stream state besides its DPB
  typedef struct packed {
    logic [VPS_SLOTS-1:0]     vps_valid;
    logic                     vps_seen;
    logic [5:0]               max_layer_id;
    logic [SPS_SLOTS-1:0]     sps_valid;
    logic [PPS_SLOTS-1:0]     pps_valid;
    poc_t                     prev_tid0_poc;
    logic                     first_pic;
    logic                     rasl_skip;
    logic                     active_valid;
    logic [3:0]               active_sps;
    logic [5:0]               active_pps;
    logic [31:0]              active_crc;
    logic                     last_valid;
    slot_t                    last_slot;
    logic                     irap_valid;
    poc_t                     irap_poc;
  } stream_misc_t;

  localparam int unsigned MISC_W = $bits(stream_misc_t);

  // field reader
  typedef enum logic [1:0] {
    RD_U    = 2'd0,
    RD_UE   = 2'd1,
    RD_SE   = 2'd2,
    RD_SKIP = 2'd3
  } rd_kind_e;

  // field reader request and answer of the parameter-set parsers
  // cont: the read carries on the element of the previous read, whose first bit a truncation names
  typedef struct packed {
    logic                     valid;
    rd_kind_e                 kind;
    logic [5:0]               width;
    logic                     cont;
  } rd_req_t;

  typedef struct packed {
    logic                     done;
    logic [31:0]              value;
    logic                     tail_ok;
    logic                     tail_bad;
  } rd_rsp_t;

  // derived RPS of one set: entries 0..num_neg-1 are S0, then S1
  typedef struct packed {
    logic [4:0]               num_neg;
    logic [4:0]               num_pos;
    logic [15:0]              used;
    logic [15:0][15:0]        delta;
  } rps_t;

  // parameter-set fields that the slice segment header syntax depends on
  typedef struct packed {
    logic [4:0]               addr_bits;
    logic [3:0]               bit_depth_luma;
    logic [CTB_Y_W-1:0]       height_ctbs;
    logic [4:0]               log2_max_poc_lsb;
    logic                     long_term_present;
    logic [5:0]               num_lt_sps;
    logic [6:0]               num_st_rps;
    logic                     sao_enabled;
    logic [15:0]              size_ctbs;
    logic                     temporal_mvp_enabled;
    logic signed [3:0]        beta_offset_div2;
    logic                     cabac_init_present;
    logic signed [4:0]        cb_qp_offset;
    logic signed [4:0]        cr_qp_offset;
    logic                     deblocking_disabled;
    logic                     deblocking_override_enabled;
    logic                     dependent_slices;
    logic                     entropy_coding_sync;
    logic signed [6:0]        init_qp_minus26;
    logic                     lists_modification_present;
    logic                     loop_filter_across_slices;
    logic [2:0]               num_extra_bits;
    logic [3:0]               num_ref_l0_default_minus1;
    logic [3:0]               num_ref_l1_default_minus1;
    logic [4:0]               num_tile_cols_minus1;
    logic [4:0]               num_tile_rows_minus1;
    logic                     output_flag_present;
    logic                     slice_chroma_qp_offsets_present;
    logic                     slice_header_extension_present;
    logic signed [3:0]        tc_offset_div2;
    logic                     tiles_enabled;
    logic                     weighted_bipred;
    logic                     weighted_pred;
  } slice_ctx_t;

  // reference counts, list modification and collocated picture of a slice segment header
  typedef struct packed {
    logic [4:0]               num_l0;
    logic [4:0]               num_l1;
    logic                     mod_l0;
    logic                     mod_l1;
    logic [MAX_REFS-1:0][3:0] entry_l0;
    logic [MAX_REFS-1:0][3:0] entry_l1;
    logic                     mvd_l1_zero;
    logic                     cabac_init;
    logic                     col_l0;
    logic [3:0]               col_idx;
  } slice_lists_t;

  // parsed slice segment header, as the slice parser hands it to the picture and slice setup
  typedef struct packed {
    logic                     first;
    logic                     no_output;
    logic [5:0]               pps_id;
    logic                     dependent;
    ctb_addr_t                addr;
    ctb_addr_t                slice_addr;
    slice_type_e              slice_type;
    logic                     output_flag;
    poc_t                     poc;
    logic [4:0]               lt_total;
    poc_t [15:0]              lt_poc;
    logic [15:0]              lt_used;
    logic [15:0]              lt_msb;
    logic                     tmvp;
    logic                     sao_luma;
    logic                     sao_chroma;
    slice_lists_t             lists;
    logic [2:0]               luma_denom;
    logic [2:0]               chroma_denom;
    logic                     weights;
    logic [2:0]               merge;
    logic signed [7:0]        qp;
    logic signed [4:0]        cb;
    logic signed [4:0]        cr;
    logic                     dbk_disabled;
    logic signed [3:0]        beta;
    logic signed [3:0]        tc;
    logic                     lf_across;
    logic [8:0]               num_entry;
    logic [4:0]               offset_len;
    logic [4:0]               num_curr;
    logic [2:0]               tid;
  } slice_hdr_t;

  // where a slice segment header fault is recorded, when not at the element being read
  typedef enum logic [2:0] {
    AT_ELEMENT,
    AT_NAL_TYPE,
    AT_TEMPORAL_ID,
    AT_NO_OUTPUT,
    AT_RPS,
    AT_POC_LSB
  } fail_at_e;

endpackage
