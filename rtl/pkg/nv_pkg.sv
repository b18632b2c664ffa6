package nv_pkg;

  // build limits of the large build; the small build narrows through nv_vdec parameters
  localparam int unsigned MAX_STREAMS      = 16;
  localparam int unsigned MAX_JOBS         = 16;
  localparam int unsigned MAX_WIDTH        = 4096;
  localparam int unsigned MAX_HEIGHT       = 2176;
  localparam int unsigned SAMPLE_W         = 10;
  localparam int unsigned CTB_MAX          = 64;
  localparam int unsigned DPB_SIZE         = 16;
  localparam int unsigned MAX_REFS         = 16;
  localparam int unsigned MAX_TILE_COLS    = 20;
  localparam int unsigned MAX_TILE_ROWS    = 22;
  localparam int unsigned MAX_DESCRIPTORS  = 64;
  localparam int unsigned NUM_CTX          = 154;

  // widths
  localparam int unsigned ADDR_W      = 40;
  localparam int unsigned STREAM_W    = 4;
  localparam int unsigned JOB_W       = 4;
  localparam int unsigned TAG_W       = 16;
  localparam int unsigned POC_W       = 32;
  localparam int unsigned X_W         = 13;
  localparam int unsigned Y_W         = 12;
  localparam int unsigned CTB_X_W     = 9;
  localparam int unsigned CTB_Y_W     = 8;
  localparam int unsigned CTB_ADDR_W  = 16;
  localparam int unsigned PITCH_W     = 16;
  localparam int unsigned SLOT_W      = 4;
  localparam int unsigned REF_IDX_W   = 4;
  localparam int unsigned QP_W        = 7;
  localparam int unsigned COEFF_W     = 16;
  localparam int unsigned RESID_W     = 16;
  localparam int unsigned MV_W        = 16;
  localparam int unsigned CTX_IDX_W   = 8;
  localparam int unsigned CTX_STATE_W = 7;
  localparam int unsigned BITPOS_W    = 32;
  localparam int unsigned OFFSET_W    = 32;
  localparam int unsigned PARAM_W     = 64;
  localparam int unsigned PARAM_IDX_W = 8;
  // picture numbers: every DPB picture of every stream and every job in flight holds a distinct one
  localparam int unsigned PIC_ID_W    = 9;

  typedef logic [ADDR_W-1:0]     addr_t;
  typedef logic [STREAM_W-1:0]   stream_t;
  typedef logic [JOB_W-1:0]      job_t;
  typedef logic [TAG_W-1:0]      tag_t;
  typedef logic [PIC_ID_W-1:0]   pic_id_t;
  typedef logic [POC_W-1:0]      poc_t;
  typedef logic [CTB_ADDR_W-1:0] ctb_addr_t;
  typedef logic [PITCH_W-1:0]    pitch_t;
  typedef logic [SLOT_W-1:0]     slot_t;
  typedef logic [SAMPLE_W-1:0]   sample_t;
  typedef logic signed [COEFF_W-1:0] coeff_t;
  typedef logic signed [RESID_W-1:0] resid_t;
  typedef logic signed [MV_W-1:0]    mv_comp_t;

  typedef struct packed {
    mv_comp_t y;
    mv_comp_t x;
  } mv_t;

  // error classes
  typedef enum logic [3:0] {
    ERR_SYNTAX_RANGE  = 4'd0,
    ERR_CABAC_OFFSET  = 4'd1,
    ERR_END_OF_SLICE  = 4'd2,
    ERR_RBSP_LEFTOVER = 4'd3,
    ERR_CTU_BITS      = 4'd4,
    ERR_TRUNCATED     = 4'd5,
    ERR_REF_MISSING   = 4'd6,
    ERR_PARAM_SET     = 4'd7,
    ERR_SLICE_ORDER   = 4'd8,
    ERR_UNSUPPORTED   = 4'd9,
    ERR_WATCHDOG      = 4'd10,
    ERR_BUS           = 4'd11
  } err_class_e;

  // error event from a unit to the error manager
  typedef struct packed {
    err_class_e            err_class;
    logic [7:0]            detail;
    job_t                  job;
    ctb_addr_t             slice_addr;
    ctb_addr_t             ctb_addr;
    logic [OFFSET_W-1:0]   nal_offset;
    logic [BITPOS_W-1:0]   bit_offset;
  } err_event_t;

  // error path: nv_axi's event queues, and the events of one slot counted in one cycle
  localparam int unsigned AXI_ERR_QUEUES = 3;
  localparam int unsigned ERR_ADD_W      = 5;

  typedef logic [ERR_ADD_W-1:0] err_add_t;

  // the POC of a job's picture, as soon as its first slice segment header has derived it
  typedef struct packed {
    job_t job;
    poc_t poc;
  } hdr_poc_t;

  // stream record kinds
  typedef enum logic [2:0] {
    K_PIC      = 3'd0,
    K_SLICE    = 3'd1,
    K_AUX      = 3'd2,
    K_CTU      = 3'd3,
    K_DATA     = 3'd4,
    K_CTU_END  = 3'd5,
    K_ABORT    = 3'd6,
    K_PIC_END  = 3'd7
  } rec_kind_e;

  typedef enum logic [1:0] {
    COMP_Y  = 2'd0,
    COMP_CB = 2'd1,
    COMP_CR = 2'd2
  } comp_e;

  typedef enum logic [1:0] {
    SLICE_B = 2'd0,
    SLICE_P = 2'd1,
    SLICE_I = 2'd2
  } slice_type_e;

  typedef enum logic [1:0] {
    PRED_INTER = 2'd0,
    PRED_INTRA = 2'd1,
    PRED_SKIP  = 2'd2,
    PRED_PCM   = 2'd3
  } pred_mode_e;

  typedef enum logic [2:0] {
    PART_2NX2N = 3'd0,
    PART_2NXN  = 3'd1,
    PART_NX2N  = 3'd2,
    PART_NXN   = 3'd3,
    PART_2NXNU = 3'd4,
    PART_2NXND = 3'd5,
    PART_NLX2N = 3'd6,
    PART_NRX2N = 3'd7
  } part_mode_e;

  // job, completion and error records (host-visible, see the interface specification)

  typedef struct packed {
    logic [31:0] ref_chroma_size;
    logic [31:0] ref_luma_size;
    addr_t       ref_base;
    logic [15:0] max_height;
    logic [15:0] max_width;
    pitch_t      pitch;
    addr_t       mf_base;
    addr_t       chroma_base;
    addr_t       luma_base;
    addr_t       desc_addr;
    logic [7:0]  flags;
    tag_t        tag;
    stream_t     stream;
  } job_rec_t;

  localparam int unsigned JOB_FLAG_NEW_SEQUENCE = 0;

  typedef enum logic [1:0] {
    DONE_DECODED    = 2'd0,
    DONE_NO_PICTURE = 2'd1,
    DONE_SKIPPED    = 2'd2,
    DONE_ABORTED    = 2'd3
  } done_status_e;

  // picture information reported by the header parser for the completion record
  typedef struct packed {
    job_t          job;
    done_status_e  status;
    poc_t          poc;
    slot_t         dpb_slot;
    logic [15:0]   release_mask;
    logic          pic_output_flag;
    logic          irap;
    logic          no_output_of_prior_pics;
    logic          uses_damaged_ref;
    // queue slots of the references still in flight when the picture started
    logic [MAX_JOBS-1:0] ref_jobs;
    logic [15:0]   conf_left;
    logic [15:0]   conf_right;
    logic [15:0]   conf_top;
    logic [15:0]   conf_bottom;
    logic [3:0]    max_num_reorder;
    logic [31:0]   max_latency_increase_plus1;
    logic [3:0]    max_dec_pic_buffering_minus1;
    // no DPB slot was free, so the picture is written out but not kept for reference
    logic          not_stored;
  } pic_info_t;

  // picture and slice parameters, carried as PARAM_W-bit beats of K_PIC and K_SLICE records

  // a DPB picture as the back end sees it; samples are read from its tiled reference copy
  typedef struct packed {
    logic                     valid;
    logic                     in_flight;
    logic                     long_term;
    logic                     damaged;
    job_t                     job;
    pic_id_t                  pic_id;
    poc_t                     poc;
    pitch_t                   pitch;
    addr_t                    mf_base;
    addr_t                    ref_chroma_base;
    addr_t                    ref_luma_base;
  } ref_pic_t;

  typedef struct packed {
    // output picture
    job_t                     job;
    stream_t                  stream;
    poc_t                     poc;
    slot_t                    dpb_slot;
    addr_t                    luma_base;
    addr_t                    chroma_base;
    addr_t                    mf_base;
    pitch_t                   pitch;
    logic                     p010;
    // tiled reference copy of this picture, and the picture numbers that left every DPB
    pic_id_t                  pic_id;
    addr_t                    ref_luma_base;
    addr_t                    ref_chroma_base;
    logic [DPB_SIZE-1:0]      release_valid;
    pic_id_t [DPB_SIZE-1:0]   release_id;
    // geometry
    logic [X_W-1:0]           width;
    logic [Y_W-1:0]           height;
    logic [CTB_X_W-1:0]       width_ctbs;
    logic [CTB_Y_W-1:0]       height_ctbs;
    logic [CTB_ADDR_W-1:0]    size_ctbs;
    logic [2:0]               log2_ctb;
    logic [2:0]               log2_min_cb;
    logic [2:0]               log2_min_tb;
    logic [2:0]               log2_max_tb;
    logic [2:0]               max_th_depth_inter;
    logic [2:0]               max_th_depth_intra;
    // sample format
    logic [3:0]               bit_depth_luma;
    logic [3:0]               bit_depth_chroma;
    logic                     pcm_enabled;
    logic [3:0]               pcm_bit_depth_luma;
    logic [3:0]               pcm_bit_depth_chroma;
    logic [2:0]               log2_min_pcm;
    logic [2:0]               log2_max_pcm;
    logic                     pcm_loop_filter_disabled;
    // coding tools
    logic                     amp_enabled;
    logic                     sao_enabled;
    logic                     scaling_list_enabled;
    logic                     strong_intra_smoothing;
    logic                     constrained_intra_pred;
    logic                     transform_skip_enabled;
    logic                     transquant_bypass_enabled;
    logic                     sign_data_hiding;
    logic                     cu_qp_delta_enabled;
    logic [2:0]               diff_cu_qp_delta_depth;
    logic signed [4:0]        cb_qp_offset;
    logic signed [4:0]        cr_qp_offset;
    logic                     temporal_mvp_enabled;
    logic [2:0]               log2_parallel_merge_level;
    logic                     weighted_pred;
    logic                     weighted_bipred;
    logic                     entropy_coding_sync;
    logic                     deblocking_override_enabled;
    logic                     pps_deblocking_disabled;
    logic signed [3:0]        pps_beta_offset_div2;
    logic signed [3:0]        pps_tc_offset_div2;
    logic                     loop_filter_across_slices;
    // tiles
    logic                     tiles_enabled;
    logic                     loop_filter_across_tiles;
    logic [4:0]               num_tile_cols;
    logic [4:0]               num_tile_rows;
    logic [MAX_TILE_COLS*CTB_X_W-1:0] tile_col_start;
    logic [MAX_TILE_ROWS*CTB_Y_W-1:0] tile_row_start;
    // references and concealment
    ref_pic_t [DPB_SIZE-1:0]  refs;
    logic                     conceal_grey;
    slot_t                    conceal_slot;
  } pic_param_t;

  localparam int unsigned PIC_PARAM_BEATS = ($bits(pic_param_t) + PARAM_W - 1) / PARAM_W;

  typedef struct packed {
    logic                     grey;
    slot_t                    slot;
  } ref_entry_t;

  typedef struct packed {
    ctb_addr_t                slice_addr_rs;
    ctb_addr_t                segment_addr_ts;
    ctb_addr_t                end_addr_ts;
    logic                     dependent;
    slice_type_e              slice_type;
    logic [QP_W-1:0]          slice_qp;
    logic signed [4:0]        slice_cb_qp_offset;
    logic signed [4:0]        slice_cr_qp_offset;
    logic [1:0]               cabac_init_type;
    logic                     sao_luma;
    logic                     sao_chroma;
    logic                     deblocking_disabled;
    logic signed [3:0]        beta_offset_div2;
    logic signed [3:0]        tc_offset_div2;
    logic                     loop_filter_across_slices;
    logic                     temporal_mvp_enabled;
    logic                     collocated_from_l0;
    logic [REF_IDX_W-1:0]     collocated_ref_idx;
    logic                     mvd_l1_zero;
    logic [2:0]               max_num_merge_cand;
    logic [4:0]               num_ref_idx_l0;
    logic [4:0]               num_ref_idx_l1;
    ref_entry_t [MAX_REFS-1:0] list0;
    ref_entry_t [MAX_REFS-1:0] list1;
    logic [2:0]               luma_log2_weight_denom;
    logic [2:0]               chroma_log2_weight_denom;
    logic                     weights_present;
    logic [8:0]               num_entry_points;
    logic [4:0]               offset_len_minus1;
    // where the segment starts in the job, for a record at its slice_segment_address
    logic [OFFSET_W-1:0]      nal_offset;
    logic [BITPOS_W-1:0]      addr_bit;
    // a segment of the picture was refused after the one sent before this one
    logic                     follows_refused;
  } slice_param_t;

  localparam int unsigned SLICE_PARAM_BEATS = ($bits(slice_param_t) + PARAM_W - 1) / PARAM_W;

  // explicit weights of one reference index, one K_AUX beat each (list 0 then list 1)
  typedef struct packed {
    logic signed [11:0]       cr_offset;
    logic signed [8:0]        cr_weight;
    logic signed [11:0]       cb_offset;
    logic signed [8:0]        cb_weight;
    logic signed [10:0]       luma_offset;
    logic signed [8:0]        luma_weight;
  } weight_t;

  // K_AUX beats: what each beat of a stream's auxiliary records holds
  typedef enum logic [1:0] {
    AUX_ENTRY   = 2'd0,
    AUX_WEIGHT  = 2'd1,
    AUX_SCALING = 2'd2
  } aux_kind_e;

  // parameter beat: K_PIC, K_SLICE and K_AUX records
  typedef struct packed {
    aux_kind_e                aux;
    logic [PARAM_IDX_W-1:0]   index;
    logic [PARAM_W-1:0]       word;
  } param_beat_t;

  // CTU start record, common to every stream that frames CTUs

  typedef struct packed {
    job_t                     job;
    logic [CTB_X_W-1:0]       ctb_x;
    logic [CTB_Y_W-1:0]       ctb_y;
    ctb_addr_t                addr_rs;
    ctb_addr_t                addr_ts;
    ctb_addr_t                slice_addr_rs;
    logic [8:0]               tile_idx;
    logic                     concealed;
    logic                     first_in_slice;
    logic                     first_in_tile;
    logic                     last_in_pic;
    // neighbours in the same slice and tile
    logic                     avail_left;
    logic                     avail_up;
    logic                     avail_up_left;
    logic                     avail_up_right;
    // loop-filter edges of this CTB: filter the left and top CTB edges
    logic                     filter_left;
    logic                     filter_top;
    logic                     tile_left;
    logic                     tile_top;
  } ctu_info_t;

  localparam int unsigned CTU_INFO_W = $bits(ctu_info_t);
  localparam int unsigned BEAT_W     = $bits(param_beat_t);
  // every framed stream carries at least a parameter beat or a CTU start record
  localparam int unsigned FRAME_W    = CTU_INFO_W > BEAT_W ? CTU_INFO_W : BEAT_W;

  // slice stream: nv_hdr -> nv_ctu
  //   K_PIC beats (pic_param_t), K_SLICE beats (slice_param_t), K_AUX weights
  //   and entry points, then K_PIC_END after the last segment of the picture

  typedef struct packed {
    rec_kind_e                kind;
    param_beat_t              beat;
  } slice_rec_t;

  // RBSP ring read port: nv_bsdma -> nv_hdr (header port) and nv_cabac (data port)

  typedef struct packed {
    logic                     valid;
    logic [31:0]              window;
    logic [5:0]               avail;
    logic                     nal_end;
    logic [BITPOS_W-1:0]      bit_pos;
    logic [OFFSET_W-1:0]      removed;
    logic [OFFSET_W-1:0]      nal_offset;
    logic [5:0]               nal_type;
    logic [2:0]               temporal_id_plus1;
    logic                     job_end;
    job_t                     job;
  } ring_port_t;

  typedef struct packed {
    logic [5:0]               advance;
    logic                     handover;
    logic                     done;
  } ring_ctl_t;

  // look-ahead record of the job's next VCL NAL unit
  typedef struct packed {
    logic                     job_end;
    job_t                     job;
    logic [5:0]               nal_type;
    logic [OFFSET_W-1:0]      nal_offset;
    logic [63:0]              header_bits;
  } lookahead_t;

  // bin interface: nv_ctu and nv_resid -> nv_cabac, answered in the same cycle

  typedef enum logic [3:0] {
    BIN_REGULAR     = 4'd0,
    BIN_BYPASS      = 4'd1,
    BIN_BYPASS_UNARY= 4'd2,
    BIN_TERMINATE   = 4'd3,
    BIN_RAW         = 4'd4,
    BIN_INIT_CTX    = 4'd5,
    BIN_INIT_ENGINE = 4'd6,
    BIN_SAVE_WPP    = 4'd7,
    BIN_LOAD_WPP    = 4'd8,
    BIN_SAVE_DEP    = 4'd9,
    BIN_LOAD_DEP    = 4'd10,
    BIN_ALIGN       = 4'd11,
    BIN_FINISH      = 4'd12
  } bin_op_e;

  typedef struct packed {
    logic                     valid;
    bin_op_e                  op;
    logic [CTX_IDX_W-1:0]     ctx;
    logic [4:0]               count;
    logic [QP_W-1:0]          slice_qp;
    logic [1:0]               init_type;
  } bin_req_t;

  typedef struct packed {
    logic                     ack;
    logic [15:0]              value;
    logic [4:0]               count;
    logic                     error;
    logic [BITPOS_W-1:0]      bit_pos;
    logic [OFFSET_W-1:0]      escaped_pos;
    logic [OFFSET_W-1:0]      nal_offset;
  } bin_rsp_t;

  // context index offsets (one context set, 154 contexts)
  localparam int unsigned CTX_SAO_MERGE        = 0;
  localparam int unsigned CTX_SAO_TYPE         = 1;
  localparam int unsigned CTX_SPLIT_CU         = 2;
  localparam int unsigned CTX_TRANSQUANT_BYPASS= 5;
  localparam int unsigned CTX_SKIP             = 6;
  localparam int unsigned CTX_PRED_MODE        = 9;
  localparam int unsigned CTX_PART_MODE        = 10;
  localparam int unsigned CTX_PREV_INTRA_LUMA  = 14;
  localparam int unsigned CTX_INTRA_CHROMA     = 15;
  localparam int unsigned CTX_RQT_ROOT_CBF     = 16;
  localparam int unsigned CTX_MERGE_FLAG       = 17;
  localparam int unsigned CTX_MERGE_IDX        = 18;
  localparam int unsigned CTX_INTER_PRED_IDC   = 19;
  localparam int unsigned CTX_REF_IDX          = 24;
  localparam int unsigned CTX_MVP_FLAG         = 26;
  localparam int unsigned CTX_SPLIT_TRANSFORM  = 27;
  localparam int unsigned CTX_CBF_LUMA         = 30;
  localparam int unsigned CTX_CBF_CHROMA       = 32;
  localparam int unsigned CTX_MVD_GT0          = 36;
  localparam int unsigned CTX_MVD_GT1          = 37;
  localparam int unsigned CTX_CU_QP_DELTA      = 38;
  localparam int unsigned CTX_TRANSFORM_SKIP   = 40;
  localparam int unsigned CTX_LAST_X_PREFIX    = 42;
  localparam int unsigned CTX_LAST_Y_PREFIX    = 60;
  localparam int unsigned CTX_CODED_SUB_BLOCK  = 78;
  localparam int unsigned CTX_SIG_COEFF        = 82;
  localparam int unsigned CTX_GREATER1         = 124;
  localparam int unsigned CTX_GREATER2         = 148;

  // residual block command: nv_ctu -> nv_resid
  typedef struct packed {
    comp_e                    comp;
    logic [5:0]               x;
    logic [5:0]               y;
    logic [2:0]               log2_size;
    logic                     cbf;
    logic                     intra;
    logic [5:0]               intra_mode;
    logic [QP_W-1:0]          qp;
    logic                     transquant_bypass;
    logic                     pcm;
    logic                     last_in_cu;
  } tu_cmd_t;

  // tu stream: nv_resid -> nv_itq
  //   K_PIC beats, K_AUX scaling-list beats, K_CTU, then per TU one K_DATA header
  //   followed by its coefficient groups or PCM rows, K_CTU_END

  typedef enum logic [1:0] {
    TU_HEADER = 2'd0,
    TU_COEFF  = 2'd1,
    TU_PCM    = 2'd2
  } tu_beat_e;

  typedef struct packed {
    tu_cmd_t                  cmd;
    logic                     transform_skip;
    logic [4:0]               num_groups;
  } tu_header_t;

  typedef struct packed {
    logic [2:0]               group_x;
    logic [2:0]               group_y;
    logic                     last;
    coeff_t [15:0]            coeff;
  } tu_coeff_t;

  typedef struct packed {
    logic                     last;
    sample_t [7:0]            sample;
  } tu_pcm_t;

  localparam int unsigned TU_PAYLOAD_W = $bits(tu_coeff_t);

  typedef struct packed {
    rec_kind_e                kind;
    tu_beat_e                 beat_kind;
    logic [TU_PAYLOAD_W-1:0]  payload;
  } tu_rec_t;

  // cu stream: nv_ctu -> nv_mvd, one K_DATA beat per PU (intra CUs send one)

  typedef struct packed {
    logic [5:0]               cu_x;
    logic [5:0]               cu_y;
    logic [2:0]               log2_cb;
    pred_mode_e               pred_mode;
    part_mode_e               part_mode;
    logic [1:0]               part_idx;
    logic [5:0]               pu_x;
    logic [5:0]               pu_y;
    logic [6:0]               pu_w;
    logic [6:0]               pu_h;
    logic                     merge_flag;
    logic [2:0]               merge_idx;
    logic [1:0]               inter_dir;
    logic [REF_IDX_W-1:0]     ref_idx_l0;
    logic [REF_IDX_W-1:0]     ref_idx_l1;
    mv_t                      mvd_l0;
    mv_t                      mvd_l1;
    logic                     mvp_l0;
    logic                     mvp_l1;
    logic                     last_in_cu;
  } cu_pu_t;

  localparam int unsigned CU_PAYLOAD_W = $bits(cu_pu_t) > FRAME_W ? $bits(cu_pu_t) : FRAME_W;

  typedef struct packed {
    rec_kind_e                kind;
    logic [CU_PAYLOAD_W-1:0]  payload;
  } cu_rec_t;

  // pred stream: nv_ctu -> nv_intra
  //   per CU one PRED_CU beat, then one PRED_TU beat per transform block in decoding order

  typedef enum logic [0:0] {
    PRED_CU = 1'b0,
    PRED_TU = 1'b1
  } pred_beat_e;

  typedef struct packed {
    logic [5:0]               x;
    logic [5:0]               y;
    logic [2:0]               log2_size;
    pred_mode_e               pred_mode;
    part_mode_e               part_mode;
    logic                     transquant_bypass;
    logic [5:0]               luma_mode_0;
    logic [5:0]               luma_mode_1;
    logic [5:0]               luma_mode_2;
    logic [5:0]               luma_mode_3;
    logic [5:0]               chroma_mode;
  } pred_cu_t;

  typedef struct packed {
    comp_e                    comp;
    logic [5:0]               x;
    logic [5:0]               y;
    logic [2:0]               log2_size;
    logic [5:0]               intra_mode;
    logic                     cbf;
  } pred_tu_t;

  typedef struct packed {
    rec_kind_e                kind;
    pred_beat_e               beat_kind;
    logic [FRAME_W-1:0]       payload;
  } pred_rec_t;

  // lf stream: nv_ctu -> nv_dbf
  //   K_PIC, K_SLICE, K_CTU, LF_SAO, then LF_CU and LF_TU beats, K_CTU_END

  typedef enum logic [1:0] {
    LF_SAO = 2'd0,
    LF_CU  = 2'd1,
    LF_TU  = 2'd2
  } lf_beat_e;

  typedef struct packed {
    logic [1:0]               type_idx;
    logic [4:0]               band_position;
    logic [1:0]               eo_class;
    logic signed [5:0]        offset_0;
    logic signed [5:0]        offset_1;
    logic signed [5:0]        offset_2;
    logic signed [5:0]        offset_3;
  } sao_comp_t;

  typedef struct packed {
    sao_comp_t                cr;
    sao_comp_t                cb;
    sao_comp_t                luma;
  } sao_param_t;

  typedef struct packed {
    logic [5:0]               x;
    logic [5:0]               y;
    logic [2:0]               log2_size;
    logic [QP_W-1:0]          qp_y;
    logic                     intra;
    logic                     pcm;
    logic                     transquant_bypass;
  } lf_cu_t;

  typedef struct packed {
    logic [5:0]               x;
    logic [5:0]               y;
    logic [2:0]               log2_size;
    logic                     cbf_luma;
  } lf_tu_t;

  localparam int unsigned LF_PAYLOAD_W = $bits(sao_param_t) > FRAME_W ? $bits(sao_param_t) : FRAME_W;

  typedef struct packed {
    rec_kind_e                kind;
    lf_beat_e                 beat_kind;
    logic [LF_PAYLOAD_W-1:0]  payload;
  } lf_rec_t;

  // edge stream: nv_mvd -> nv_dbf
  //   K_CTU, four K_DATA beats (EDGE_V_PU, EDGE_V_MV, EDGE_H_PU, EDGE_H_MV), K_CTU_END
  //   bit 16*c + s: edge column (or row) c on the 8x8 grid, 4-sample segment s

  typedef enum logic [1:0] {
    EDGE_V_PU = 2'd0,
    EDGE_V_MV = 2'd1,
    EDGE_H_PU = 2'd2,
    EDGE_H_MV = 2'd3
  } edge_beat_e;

  localparam int unsigned EDGE_PAYLOAD_W = CTU_INFO_W > 128 ? CTU_INFO_W : 128;

  typedef struct packed {
    rec_kind_e                kind;
    edge_beat_e               beat_kind;
    logic [EDGE_PAYLOAD_W-1:0] payload;
  } edge_rec_t;

  // mf stream: nv_mvd -> nv_sao, one K_DATA beat per 16x16 block inside the picture, in raster order in the CTB

  typedef struct packed {
    logic                     pred_l0;
    logic                     pred_l1;
    logic                     long_term_l0;
    logic                     long_term_l1;
    logic signed [7:0]        poc_diff_l0;
    logic signed [7:0]        poc_diff_l1;
    mv_t                      mv_l0;
    mv_t                      mv_l1;
  } mf_entry_t;

  localparam int unsigned MF_PAYLOAD_W = $bits(mf_entry_t) > CTU_INFO_W ? $bits(mf_entry_t) : CTU_INFO_W;

  typedef struct packed {
    rec_kind_e                kind;
    logic [MF_PAYLOAD_W-1:0]  payload;
  } mf_rec_t;

  // ipred stream: nv_inter -> nv_intra
  //   per PU one IPRED_PU beat, then its luma rows (8 samples a beat, raster),
  //   then its interleaved CbCr rows (4 Cb and 4 Cr samples a beat)

  typedef enum logic [0:0] {
    IPRED_PU     = 1'b0,
    IPRED_SAMPLE = 1'b1
  } ipred_beat_e;

  typedef struct packed {
    logic [5:0]               x;
    logic [5:0]               y;
    logic [6:0]               w;
    logic [6:0]               h;
    logic                     last_in_cu;
  } ipred_pu_t;

  localparam int unsigned SAMPLES_W = 8 * SAMPLE_W;
  localparam int unsigned SAMPLE_PAYLOAD_W = SAMPLES_W > CTU_INFO_W ? SAMPLES_W : CTU_INFO_W;

  typedef struct packed {
    rec_kind_e                kind;
    ipred_beat_e              beat_kind;
    logic [SAMPLE_PAYLOAD_W-1:0] payload;
  } ipred_rec_t;

  // recon stream: nv_intra -> nv_dbf
  //   K_CTU, then the CTB as K_DATA beats of 8 samples: luma rows top to bottom
  //   (CTB/8 beats a row), then interleaved CbCr rows, K_CTU_END

  typedef struct packed {
    rec_kind_e                kind;
    logic [SAMPLE_PAYLOAD_W-1:0] payload;
  } recon_rec_t;

  // mv stream: nv_mvd -> nv_inter
  //   K_PIC, K_SLICE, K_AUX weights, K_CTU, one K_DATA beat per PU, K_CTU_END

  typedef struct packed {
    logic [5:0]               x;
    logic [5:0]               y;
    logic [6:0]               w;
    logic [6:0]               h;
    logic                     pred_l0;
    logic                     pred_l1;
    ref_entry_t               ref_l0;
    ref_entry_t               ref_l1;
    logic [REF_IDX_W-1:0]     ref_idx_l0;
    logic [REF_IDX_W-1:0]     ref_idx_l1;
    mv_t                      mv_l0;
    mv_t                      mv_l1;
    logic                     last_in_cu;
  } mv_pu_t;

  localparam int unsigned MV_PAYLOAD_W = $bits(mv_pu_t) > FRAME_W ? $bits(mv_pu_t) : FRAME_W;

  typedef struct packed {
    rec_kind_e                kind;
    logic [MV_PAYLOAD_W-1:0]  payload;
  } mv_rec_t;

  // resid stream: nv_itq -> nv_intra
  //   K_CTU, per TU one RESID_TU beat then its rows of 8 residuals (none when zero), K_CTU_END

  typedef enum logic [0:0] {
    RESID_TU  = 1'b0,
    RESID_ROW = 1'b1
  } resid_beat_e;

  typedef struct packed {
    comp_e                    comp;
    logic [5:0]               x;
    logic [5:0]               y;
    logic [2:0]               log2_size;
    logic                     zero;
    logic                     pcm;
  } resid_tu_t;

  typedef struct packed {
    rec_kind_e                kind;
    resid_beat_e              beat_kind;
    logic [8*RESID_W-1:0]     payload;
  } resid_rec_t;

  // dbk stream: nv_dbf -> nv_sao, payload layout in the deblocking unit's own package

  localparam int unsigned DBK_PAYLOAD_W = 128;

  typedef struct packed {
    rec_kind_e                kind;
    logic [1:0]               beat_kind;
    logic [DBK_PAYLOAD_W-1:0] payload;
  } dbk_rec_t;

  // control between nv_ctl and the units

  typedef struct packed {
    job_t                     job;
    job_rec_t                 rec;
    addr_t                    context_base;
  } job_start_t;

  // one record per CTU issued by nv_ctu, decoded or concealed
  typedef struct packed {
    job_t                     job;
    ctb_addr_t                addr_ts;
    logic                     concealed;
    logic                     pic_end;
  } ctu_progress_t;

  // nv_ctu asks, before a slice's first CTU and at the picture's end, how many CTUs to conceal
  typedef struct packed {
    job_t                     job;
    ctb_addr_t                next_ts;
    ctb_addr_t                size_ctbs;
    logic                     pic_end;
  } conceal_query_t;

  typedef struct packed {
    ctb_addr_t                count;
    logic                     skip_slice;
  } conceal_rsp_t;

  // a picture number whose cache lines nv_inter has dropped, free for nv_hdr to hand out again
  typedef struct packed {
    logic                     valid;
    pic_id_t                  pic_id;
  } pic_release_t;

  // watermarks of the picture nv_sao is writing: luma rows with every write acknowledged
  typedef struct packed {
    logic                     active;
    job_t                     job;
    logic [Y_W:0]             sample_rows;
    logic [Y_W:0]             mf_rows;
  } watermark_t;

  // error sources, one error port each into nv_ctl
  localparam int unsigned ERR_SRC_AXI   = 0;
  localparam int unsigned ERR_SRC_BSDMA = 1;
  localparam int unsigned ERR_SRC_HDR   = 2;
  localparam int unsigned ERR_SRC_CTU   = 3;
  localparam int unsigned ERR_SRC_RESID = 4;
  localparam int unsigned ERR_SRC_MVD   = 5;
  localparam int unsigned ERR_SRC_ITQ   = 6;
  localparam int unsigned ERR_SRC_INTER = 7;
  localparam int unsigned ERR_SRC_INTRA = 8;
  localparam int unsigned ERR_SRC_DBF   = 9;
  localparam int unsigned ERR_SRC_SAO   = 10;
  localparam int unsigned NUM_ERR_SRC   = 11;

endpackage
