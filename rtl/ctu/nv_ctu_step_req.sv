module nv_ctu_step_req
  import nv_pkg::*;
  import nv_ctu_pkg::*;
(
  input  tree_phase_e        i_phase,
  input  logic [5:0]         i_x,
  input  logic [5:0]         i_y,
  input  logic [1:0]         i_depth,
  input  logic [7:0][1:0]    i_row_depth,
  input  logic [7:0][1:0]    i_col_depth,
  input  logic [7:0]         i_row_skip,
  input  logic [7:0]         i_col_skip,
  input  logic [1:0]         i_sao_comp,
  input  logic [4:0]         i_run_left,
  input  logic [5:0]         i_acc,
  input  logic [2:0]         i_cnt,
  input  logic               i_list,
  input  logic [2:0]         i_tt_log2,
  input  logic [2:0]         i_tt_depth,
  input  logic               i_avail_left,
  input  logic               i_avail_up,
  input  logic [3:0]         i_bit_depth_luma,
  input  logic [3:0]         i_bit_depth_chroma,
  input  logic [2:0]         i_max_merge,
  input  logic [4:0]         i_num_ref_l0,
  input  logic [4:0]         i_num_ref_l1,
  output bin_req_t           o_req
);

  bin_req_t   req;
  logic [4:0] nref;
  logic [5:0] remaining;

  // the request of a phase is a function of the state that enters it
  always_comb begin
    nref = '0;
    remaining = '0;
    req = '0;
    req.valid = 1'b1;
    req.op = BIN_REGULAR;
    req.count = 5'd1;
    case (i_phase)
      T_SAO_MERGE_LEFT, T_SAO_MERGE_UP: req.ctx = CTX_IDX_W'(CTX_SAO_MERGE);
      T_SAO_TYPE: req.ctx = CTX_IDX_W'(CTX_SAO_TYPE);
      T_SAO_TYPE_BYP, T_REM_LO, T_PART_AMP_BYP, T_QPD_SIGN: req.op = BIN_BYPASS;
      T_SAO_ABS: begin
        req.op = BIN_BYPASS_UNARY;
        remaining = sao_cmax(i_sao_comp == 2'd0 ? i_bit_depth_luma : i_bit_depth_chroma) - i_acc;
        req.count = remaining > 6'd4 ? 5'd4 : 5'(remaining);
      end
      T_SAO_RUN, T_EG_SUFFIX: begin
        req.op = BIN_BYPASS;
        req.count = i_run_left > 5'd4 ? 5'd4 : i_run_left;
      end
      T_SAO_RUN_FIRST, T_REM_HI: begin
        req.op = BIN_BYPASS;
        req.count = 5'd4;
      end
      T_SAO_EO, T_CHROMA_1: begin
        req.op = BIN_BYPASS;
        req.count = 5'd2;
      end
      T_SPLIT_CU: begin
        req.ctx = CTX_IDX_W'(CTX_SPLIT_CU) +
                    CTX_IDX_W'(((i_x != 6'd0 || i_avail_left) && (i_row_depth[i_y[5:3]] > i_depth)) ? 1 : 0) +
                    CTX_IDX_W'(((i_y != 6'd0 || i_avail_up) && (i_col_depth[i_x[5:3]] > i_depth)) ? 1 : 0);
      end
      T_CU_TQB: req.ctx = CTX_IDX_W'(CTX_TRANSQUANT_BYPASS);
      T_CU_SKIP: begin
        req.ctx = CTX_IDX_W'(CTX_SKIP) +
                    CTX_IDX_W'(((i_x != 6'd0 || i_avail_left) && i_row_skip[i_y[5:3]]) ? 1 : 0) +
                    CTX_IDX_W'(((i_y != 6'd0 || i_avail_up) && i_col_skip[i_x[5:3]]) ? 1 : 0);
      end
      T_PRED_MODE: req.ctx = CTX_IDX_W'(CTX_PRED_MODE);
      T_PART_0: req.ctx = CTX_IDX_W'(CTX_PART_MODE);
      T_PART_1: req.ctx = CTX_IDX_W'(CTX_PART_MODE + 1);
      T_PART_2: req.ctx = CTX_IDX_W'(CTX_PART_MODE + 2);
      T_PART_AMP: req.ctx = CTX_IDX_W'(CTX_PART_MODE + 3);
      T_PCM_FLAG: req.op = BIN_TERMINATE;
      T_PCM_ALIGN: req.op = BIN_ALIGN;
      T_PCM_INIT: req.op = BIN_INIT_ENGINE;
      T_PREV_INTRA: req.ctx = CTX_IDX_W'(CTX_PREV_INTRA_LUMA);
      T_MPM_IDX: begin
        req.op = BIN_BYPASS_UNARY;
        req.count = 5'd2;
      end
      T_CHROMA_0: req.ctx = CTX_IDX_W'(CTX_INTRA_CHROMA);
      T_MERGE_FLAG: req.ctx = CTX_IDX_W'(CTX_MERGE_FLAG);
      T_MERGE_IDX_0: req.ctx = CTX_IDX_W'(CTX_MERGE_IDX);
      T_MERGE_IDX_BYP: begin
        req.op = BIN_BYPASS_UNARY;
        remaining = 6'(i_max_merge - 3'd1) - i_acc;
        req.count = remaining > 6'd4 ? 5'd4 : 5'(remaining);
      end
      T_INTER_DIR_0: req.ctx = CTX_IDX_W'(CTX_INTER_PRED_IDC) + CTX_IDX_W'(i_depth);
      T_INTER_DIR_1: req.ctx = CTX_IDX_W'(CTX_INTER_PRED_IDC + 4);
      T_REF_IDX_0: req.ctx = CTX_IDX_W'(CTX_REF_IDX);
      T_REF_IDX_1: req.ctx = CTX_IDX_W'(CTX_REF_IDX + 1);
      T_REF_IDX_BYP: begin
        nref = i_list ? i_num_ref_l1 : i_num_ref_l0;
        req.op = BIN_BYPASS_UNARY;
        remaining = 6'(nref - 5'd1) - i_acc;
        req.count = remaining > 6'd4 ? 5'd4 : 5'(remaining);
      end
      T_MVD_GT0_X, T_MVD_GT0_Y: req.ctx = CTX_IDX_W'(CTX_MVD_GT0);
      T_MVD_GT1_X, T_MVD_GT1_Y: req.ctx = CTX_IDX_W'(CTX_MVD_GT1);
      T_EG_PREFIX: begin
        req.op = BIN_BYPASS_UNARY;
        req.count = 5'd4;
      end
      T_MVD_SIGN: begin
        req.op = BIN_BYPASS;
        req.count = i_run_left;
      end
      T_MVP: req.ctx = CTX_IDX_W'(CTX_MVP_FLAG);
      T_RQT_ROOT: req.ctx = CTX_IDX_W'(CTX_RQT_ROOT_CBF);
      T_SPLIT_TU: req.ctx = CTX_IDX_W'(CTX_SPLIT_TRANSFORM + 5) - CTX_IDX_W'(i_tt_log2);
      T_CBF_CB, T_CBF_CR: req.ctx = CTX_IDX_W'(CTX_CBF_CHROMA) + CTX_IDX_W'(i_tt_depth);
      T_CBF_LUMA: req.ctx = CTX_IDX_W'(CTX_CBF_LUMA) + CTX_IDX_W'(i_tt_depth == 3'd0 ? 1 : 0);
      T_QPD_PREFIX: req.ctx = CTX_IDX_W'(CTX_CU_QP_DELTA) + CTX_IDX_W'(i_cnt == '0 ? 0 : 1);
      default: req = '0;
    endcase
    o_req = req;
  end

endmodule
