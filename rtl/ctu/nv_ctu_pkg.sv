package nv_ctu_pkg;

  import nv_pkg::*;

  localparam int unsigned LINE_DEPTH_W = 24;

  // syntax element codes carried in err_event_t.detail
  typedef enum logic [7:0] {
    SE_NONE            = 8'd0,
    SE_SAO             = 8'd1,
    SE_SPLIT_CU        = 8'd2,
    SE_TRANSQUANT      = 8'd3,
    SE_SKIP            = 8'd4,
    SE_PRED_MODE       = 8'd5,
    SE_PART_MODE       = 8'd6,
    SE_PCM             = 8'd7,
    SE_INTRA_MODE      = 8'd8,
    SE_CHROMA_MODE     = 8'd9,
    SE_MERGE           = 8'd10,
    SE_INTER_DIR       = 8'd11,
    SE_REF_IDX         = 8'd12,
    SE_MVD             = 8'd13,
    SE_MVP             = 8'd14,
    SE_RQT_ROOT        = 8'd15,
    SE_SPLIT_TU        = 8'd16,
    SE_CBF             = 8'd17,
    SE_QP_DELTA        = 8'd18,
    SE_END_OF_SLICE    = 8'd19,
    SE_END_OF_SUBSET   = 8'd20,
    SE_ALIGN           = 8'd21,
    SE_ENTRY_POINT     = 8'd22,
    SE_ENGINE_INIT     = 8'd23,
    SE_TRAILING        = 8'd24,
    SE_CTU_SIZE        = 8'd25,
    SE_SLICE_BOUND     = 8'd26,
    SE_SEGMENT_ADDR    = 8'd27
  } syntax_elem_e;

  typedef enum logic [6:0] {
    T_IDLE,
    T_SAO_START,
    T_SAO_MERGE_LEFT,
    T_SAO_MERGE_UP,
    T_SAO_COMP,
    T_SAO_TYPE,
    T_SAO_TYPE_BYP,
    T_SAO_ABS,
    T_SAO_RUN_FIRST,
    T_SAO_RUN,
    T_SAO_EO,
    T_SAO_EMIT,
    T_CQT_NODE,
    T_SPLIT_CU,
    T_CQT_NEXT,
    T_CU_START,
    T_CU_TQB,
    T_CU_SKIP,
    T_PRED_MODE,
    T_PART_0,
    T_PART_1,
    T_PART_2,
    T_PART_AMP,
    T_PART_AMP_BYP,
    T_PCM_FLAG,
    T_PCM_ALIGN,
    T_PCM_EMIT,
    T_PCM_INIT,
    T_PREV_INTRA,
    T_MPM_IDX,
    T_REM_HI,
    T_REM_LO,
    T_CHROMA_0,
    T_CHROMA_1,
    T_CU_EMIT,
    T_PU_START,
    T_MERGE_FLAG,
    T_MERGE_IDX_0,
    T_MERGE_IDX_BYP,
    T_INTER_DIR_0,
    T_INTER_DIR_1,
    T_REF_IDX_0,
    T_REF_IDX_1,
    T_REF_IDX_BYP,
    T_MVD_GT0_X,
    T_MVD_GT0_Y,
    T_MVD_GT1_X,
    T_MVD_GT1_Y,
    T_MVD_COMP,
    T_EG_PREFIX,
    T_EG_SUFFIX,
    T_EG_SUM,
    T_MVD_SIGN,
    T_MVP,
    T_PU_EMIT,
    T_RQT_ROOT,
    T_TT_NODE,
    T_SPLIT_TU,
    T_CBF_CB,
    T_CBF_CR,
    T_CBF_LUMA,
    T_QPD_PREFIX,
    T_QPD_SIGN,
    T_QP_UPDATE,
    T_QP_CHROMA,
    T_TU_Y,
    T_TU_CB,
    T_TU_CR,
    T_RESID_WAIT,
    T_TT_NEXT,
    T_CU_END,
    T_DONE,
    T_ERROR
  } tree_phase_e;

  // slice and picture settings of the coding-tree parser: quad tree and coding-unit half
  typedef struct packed {
    logic [2:0]               log2_ctb;
    logic [2:0]               log2_min_cb;
    logic [2:0]               max_th_intra;
    slice_type_e              slice_type;
    logic                     sao_luma;
    logic                     sao_chroma;
    logic                     tqb_enabled;
    logic                     amp_enabled;
    logic                     pcm_enabled;
    logic [2:0]               log2_min_pcm;
    logic [2:0]               log2_max_pcm;
    logic [2:0]               log2_min_qg;
    logic [3:0]               bit_depth_luma;
    logic [3:0]               bit_depth_chroma;
    logic signed [QP_W-1:0]   slice_qp;
  } cu_cfg_t;

  // neighbourhood of the CTU in work
  typedef struct packed {
    logic [7:0]               rem_w;
    logic [7:0]               rem_h;
    logic                     avail_left;
    logic                     avail_up;
    logic                     qp_reset;
    sao_param_t               left_sao;
    sao_param_t               up_sao;
    logic [LINE_DEPTH_W-1:0]  up_depth_skip;
  } nb_cfg_t;

  // prediction-unit and transform-tree half
  typedef struct packed {
    logic [2:0]               log2_min_tb;
    logic [2:0]               log2_max_tb;
    logic [2:0]               max_th_inter;
    slice_type_e              slice_type;
    logic                     qp_delta_enabled;
    logic [3:0]               bit_depth_luma;
    logic [2:0]               max_merge;
    logic [4:0]               num_ref_l0;
    logic [4:0]               num_ref_l1;
    logic                     mvd_l1_zero;
  } tu_cfg_t;

  // component QP offsets
  typedef struct packed {
    logic signed [5:0]        cb_offset;
    logic signed [5:0]        cr_offset;
    logic [3:0]               bit_depth_chroma;
  } qp_cfg_t;

  typedef struct packed {
    cu_cfg_t                  cu;
    tu_cfg_t                  tu;
    qp_cfg_t                  qp;
  } tree_cfg_t;

  // parser state; one copy is registered, two next-state copies are computed per cycle
  typedef struct packed {
    tree_phase_e              phase;
    bin_req_t                 req;
    err_class_e               err_class;
    syntax_elem_e             err_elem;
    // bins of the failing answer after the bin that broke the limit
    logic [2:0]               err_back;
    // sao
    sao_param_t               sao;
    logic [1:0]               sao_comp;
    logic [1:0]               sao_k;
    // bins left of a bypass run
    logic [4:0]               run_left;
    // coding quad tree
    logic [5:0]               x;
    logic [5:0]               y;
    logic [2:0]               log2;
    logic [1:0]               depth;
    logic [3:0][1:0]          cqt_child;
    // neighbour columns and rows inside the CTB
    logic [7:0][1:0]          row_depth;
    logic [7:0][1:0]          col_depth;
    logic [7:0]               row_skip;
    logic [7:0]               col_skip;
    logic [15:0][5:0]         row_mode;
    logic [15:0][5:0]         col_mode;
    logic [7:0][QP_W-1:0]     row_qp;
    logic [7:0][QP_W-1:0]     col_qp;
    // quantization
    logic                     qg_new;
    logic                     qp_delta_coded;
    logic signed [QP_W-1:0]   qp_delta;
    logic signed [QP_W-1:0]   qp_pred;
    logic signed [QP_W-1:0]   qp_y;
    logic signed [QP_W-1:0]   last_qp;
    logic [QP_W-1:0]          qp_prime_y;
    logic [QP_W-1:0]          qp_prime_cb;
    logic [QP_W-1:0]          qp_prime_cr;
    // coding unit
    logic                     tqb;
    logic                     intra;
    logic                     skip;
    logic                     pcm;
    part_mode_e               part;
    logic                     intra_split;
    logic [3:0]               prev_flag;
    logic [3:0][5:0]          luma_mode;
    logic [2:0][5:0]          rem_sorted;
    // prediction blocks of an intra CU: index 1 is the right or lower half of an NxN CU
    logic [1:0][15:0]         pb_row_cover;
    logic [1:0][15:0]         pb_col_cover;
    logic [1:0][3:0]          pb_row_index;
    logic [1:0][3:0]          pb_col_index;
    logic [1:0]               pb_top_edge;
    logic [1:0]               pb_left_edge;
    logic [5:0]               chroma_mode;
    // prediction unit
    logic [1:0]               pu_idx;
    logic [5:0]               pu_x;
    logic [5:0]               pu_y;
    logic [6:0]               pu_w;
    logic [6:0]               pu_h;
    logic                     merge;
    logic [2:0]               merge_idx;
    logic [1:0]               inter_dir;
    logic [REF_IDX_W-1:0]     ref_l0;
    logic [REF_IDX_W-1:0]     ref_l1;
    mv_t                      mvd_l0;
    mv_t                      mvd_l1;
    logic                     mvp_l0;
    logic                     mvp_l1;
    logic                     list;
    logic [1:0]               mvd_gt0;
    logic [1:0]               mvd_gt1;
    logic [1:0]               mvd_comp;
    // exp-golomb and counters
    logic [4:0]               eg_k;
    logic [17:0]              eg_val;
    logic [2:0]               eg_base;
    logic [1:0]               eg_signs;
    tree_phase_e              eg_ret;
    logic [17:0]              acc;
    logic [2:0]               cnt;
    // transform tree
    logic                     rqt_root;
    logic [5:0]               tt_x;
    logic [5:0]               tt_y;
    logic [2:0]               tt_log2;
    logic [2:0]               tt_depth;
    logic [2:0]               max_tt;
    logic                     tt_split;
    logic [7:0][1:0]          tt_child;
    logic [7:0]               cbf_cb;
    logic [7:0]               cbf_cr;
    logic                     cbf_luma;
    // waiting for the residual parser
    tree_phase_e              wait_ret;
  } tree_state_t;

  // tile-scan position of the CTU in work
  typedef struct packed {
    ctb_addr_t                ts;
    ctb_addr_t                rs;
    logic [CTB_X_W-1:0]       x;
    logic [CTB_Y_W-1:0]       y;
    ctb_addr_t                tile_first_ts;
    logic [8:0]               tile_idx;
    logic [CTB_X_W-1:0]       col_start;
    logic [CTB_X_W-1:0]       col_end;
    logic [CTB_Y_W-1:0]       row_start;
    logic [CTB_Y_W-1:0]       row_end;
  } ctb_pos_t;

  // neighbour line entry, one per CTB column
  typedef struct packed {
    logic                     concealed;
    ctb_addr_t                slice_addr_rs;
    sao_param_t               sao;
    logic [LINE_DEPTH_W-1:0]  depth_skip;
  } line_entry_t;

  localparam logic [5:0] MODE_PLANAR = 6'd0;
  localparam logic [5:0] MODE_DC     = 6'd1;
  localparam logic [5:0] MODE_HOR    = 6'd10;
  localparam logic [5:0] MODE_VER    = 6'd26;
  localparam logic [5:0] MODE_DIAG   = 6'd34;

  function automatic logic [6:0] block_size(input logic [2:0] log2);
    return 7'd1 << log2;
  endfunction

  // entries of an 8-sample grid covered by [pos, pos + size)
  function automatic logic [7:0] cover8(input logic [5:0] pos, input logic [6:0] size);
    logic [7:0] mask;
    for (int i = 0; i < 8; i++) begin
      mask[i] = (7'(i) >= 7'(pos >> 3)) && (7'(i) < 7'((7'(pos) + size) >> 3));
    end
    return mask;
  endfunction

  function automatic logic [15:0] cover4(input logic [5:0] pos, input logic [6:0] size);
    logic [15:0] mask;
    for (int i = 0; i < 16; i++) begin
      mask[i] = (7'(i) >= 7'(pos >> 2)) && (7'(i) < 7'((7'(pos) + size) >> 2));
    end
    return mask;
  endfunction

  function automatic logic [5:0] sao_cmax(input logic [3:0] bit_depth);
    return bit_depth >= 4'd10 ? 6'd31 : (bit_depth == 4'd9 ? 6'd15 : 6'd7);
  endfunction

  function automatic logic [QP_W-1:0] chroma_qp_prime(input logic signed [QP_W-1:0] qp_y,
                                                      input logic signed [5:0] offset,
                                                      input logic [3:0] bit_depth);
    logic signed [7:0] qpi;
    logic signed [7:0] qpc;
    logic signed [7:0] bd_offset;
    bd_offset = 8'(6 * (int'(bit_depth) - 8));
    qpi = 8'(qp_y) + 8'(offset);
    if (qpi < -bd_offset) begin
      qpi = -bd_offset;
    end else if (qpi > 8'sd57) begin
      qpi = 8'sd57;
    end
    if (qpi < 8'sd30) begin
      qpc = qpi;
    end else if (qpi > 8'sd43) begin
      qpc = qpi - 8'sd6;
    end else begin
      case (qpi)
        8'sd30: qpc = 8'sd29;
        8'sd31: qpc = 8'sd30;
        8'sd32: qpc = 8'sd31;
        8'sd33: qpc = 8'sd32;
        8'sd34: qpc = 8'sd33;
        8'sd35: qpc = 8'sd33;
        8'sd36: qpc = 8'sd34;
        8'sd37: qpc = 8'sd34;
        8'sd38: qpc = 8'sd35;
        8'sd39: qpc = 8'sd35;
        8'sd40: qpc = 8'sd36;
        8'sd41: qpc = 8'sd36;
        8'sd42: qpc = 8'sd37;
        default: qpc = 8'sd37;
      endcase
    end
    return QP_W'(qpc + bd_offset);
  endfunction

  function automatic logic [2:0] pu_count(input part_mode_e part);
    case (part)
      PART_2NX2N: return 3'd1;
      PART_NXN:   return 3'd4;
      default:    return 3'd2;
    endcase
  endfunction

  function automatic syntax_elem_e elem_of(input tree_phase_e phase);
    case (phase)
      T_SAO_MERGE_LEFT, T_SAO_MERGE_UP, T_SAO_TYPE, T_SAO_TYPE_BYP, T_SAO_ABS, T_SAO_RUN_FIRST,
      T_SAO_RUN, T_SAO_EO: return SE_SAO;
      T_SPLIT_CU: return SE_SPLIT_CU;
      T_CU_TQB: return SE_TRANSQUANT;
      T_CU_SKIP: return SE_SKIP;
      T_PRED_MODE: return SE_PRED_MODE;
      T_PART_0, T_PART_1, T_PART_2, T_PART_AMP, T_PART_AMP_BYP: return SE_PART_MODE;
      T_PCM_FLAG: return SE_PCM;
      T_PCM_ALIGN: return SE_ALIGN;
      T_PCM_INIT: return SE_ENGINE_INIT;
      T_PREV_INTRA, T_MPM_IDX, T_REM_HI, T_REM_LO: return SE_INTRA_MODE;
      T_CHROMA_0, T_CHROMA_1: return SE_CHROMA_MODE;
      T_MERGE_FLAG, T_MERGE_IDX_0, T_MERGE_IDX_BYP: return SE_MERGE;
      T_INTER_DIR_0, T_INTER_DIR_1: return SE_INTER_DIR;
      T_REF_IDX_0, T_REF_IDX_1, T_REF_IDX_BYP: return SE_REF_IDX;
      T_MVD_GT0_X, T_MVD_GT0_Y, T_MVD_GT1_X, T_MVD_GT1_Y, T_MVD_SIGN: return SE_MVD;
      T_EG_PREFIX, T_EG_SUFFIX: return SE_MVD;
      T_MVP: return SE_MVP;
      T_RQT_ROOT: return SE_RQT_ROOT;
      T_SPLIT_TU: return SE_SPLIT_TU;
      T_CBF_CB, T_CBF_CR, T_CBF_LUMA: return SE_CBF;
      T_QPD_PREFIX, T_QPD_SIGN: return SE_QP_DELTA;
      default: return SE_NONE;
    endcase
  endfunction

  // first request of a coded block by the rule of nv_resid's block start: transform_skip_flag, or bin 0 of
  // last_sig_coeff_x_prefix with the context offset of 9.3.4.2.3
  function automatic bin_req_t resid_first_req(input logic [2:0] log2_size, input logic chroma, input logic tqb,
                                               input logic ts_enabled);
    bin_req_t   r;
    logic [2:0] log2;
    log2    = log2_size < 3'd2 ? 3'd2 : (log2_size > 3'd5 ? 3'd5 : log2_size);
    r       = '0;
    r.valid = 1'b1;
    r.op    = BIN_REGULAR;
    r.count = 5'd1;
    if (ts_enabled && !tqb && log2 == 3'd2) begin
      r.ctx = CTX_IDX_W'(CTX_TRANSFORM_SKIP) + CTX_IDX_W'(chroma);
    end else if (chroma) begin
      r.ctx = CTX_IDX_W'(CTX_LAST_X_PREFIX + 15);
    end else begin
      r.ctx = CTX_IDX_W'(CTX_LAST_X_PREFIX) + CTX_IDX_W'(3 * (int'(log2) - 2) + ((int'(log2) - 1) >> 2));
    end
    return r;
  endfunction

endpackage
