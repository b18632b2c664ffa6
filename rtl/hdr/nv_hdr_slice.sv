module nv_hdr_slice
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_start,
  input  logic                     i_abort,
  input  logic [5:0]               i_nal_type,
  input  logic                     i_pic_started,
  input  poc_t                     i_pic_poc,
  input  logic                     i_first_pic,
  input  logic                     i_rasl_skip,
  input  poc_t                     i_prev_tid0_poc,
  input  logic [5:0]               i_active_pps,
  input  logic [63:0]              i_pps_valid,
  input  slice_ctx_t               i_ctx,
  input  logic [2:0]               i_bit_pos,
  // activation of the parameter sets, between slice_pic_parameter_set_id and the rest
  output logic                     o_act_req,
  input  logic                     i_act_done,
  output logic                     o_done,
  output logic                     o_skip,
  output logic                     o_drop,
  output logic                     o_fail,
  output err_class_e               o_fail_class,
  output logic [7:0]               o_fail_detail,
  output slice_hdr_t               o_hdr,
  output logic                     o_rps_flag,
  // field reader
  output logic                     o_rd_valid,
  output rd_kind_e                 o_rd_kind,
  output logic [5:0]               o_rd_width,
  input  logic                     i_rd_done,
  input  logic [31:0]              i_rd_value,
  // short-term RPS sub-parser
  output logic                     o_rps_start,
  output logic                     o_rps_load,
  output logic [6:0]               o_rps_idx,
  input  logic                     i_rps_done,
  input  logic                     i_rps_fail,
  input  logic [7:0]               i_rps_fail_detail,
  input  logic [4:0]               i_rps_num_neg,
  input  logic [4:0]               i_rps_num_pos,
  input  logic [15:0]              i_rps_used0,
  input  logic [15:0]              i_rps_used1,
  // long-term table of the active SPS
  output logic                     o_ram_en,
  output logic [PS_RAM_AW-1:0]     o_ram_addr,
  input  word_t                    i_ram_rdata,
  // weights and entry points
  output logic                     o_weight_we,
  output logic [4:0]               o_weight_index,
  output weight_t                  o_weight,
  output logic                     o_entry_we,
  output logic [8:0]               o_entry_index,
  output logic [31:0]              o_entry
);

  typedef enum logic [6:0] {
    SH_IDLE,
    SH_FIRST,
    SH_NOOUT,
    SH_PPS,
    SH_ACT,
    SH_DEP,
    SH_ADDR,
    SH_NUM_ENTRY,
    SH_EXT_LEN,
    SH_ALIGN1,
    SH_EXTRA,
    SH_TYPE,
    SH_OUTPUT,
    SH_POC_LSB,
    SH_POC_CALC,
    SH_ST_WAIT,
    SH_ST_SPS,
    SH_ST_IDX,
    SH_SAO_LUMA,
    SH_LT,
    SH_TMVP,
    SH_OVERRIDE,
    SH_QP,
    SH_SAO_CHROMA,
    SH_NUM_L0,
    SH_MOD_FLAG,
    SH_NUM_L1,
    SH_MVD_ZERO,
    SH_CABAC_INIT,
    SH_MOD_ENTRY,
    SH_COL_L0,
    SH_WT_LUMA_DENOM,
    SH_PWT,
    SH_COL_IDX,
    SH_MERGE,
    SH_CB,
    SH_DBK_OVERRIDE,
    SH_LF_ACROSS,
    SH_CR,
    SH_DBK_DISABLE,
    SH_BETA,
    SH_TC,
    SH_ENTRY,
    SH_EXT_SKIP,
    SH_ALIGN0
  } slice_state_e;

  slice_state_e            state_r;
  slice_state_e            state_nxt;

  // slice segment header
  logic                    sh_first_r;
  logic                    sh_first_nxt;
  logic                    sh_no_output_r;
  logic                    sh_no_output_nxt;
  logic [5:0]              sh_pps_id_r;
  logic [5:0]              sh_pps_id_nxt;
  logic                    sh_dependent_r;
  logic                    sh_dependent_nxt;
  ctb_addr_t               sh_addr_r;
  ctb_addr_t               sh_addr_nxt;
  ctb_addr_t               sh_slice_addr_r;
  ctb_addr_t               sh_slice_addr_nxt;
  slice_type_e             sh_type_r;
  slice_type_e             sh_type_nxt;
  logic                    sh_output_r;
  logic                    sh_output_nxt;
  logic [15:0]             sh_poc_lsb_r;
  logic [15:0]             sh_poc_lsb_nxt;
  poc_t                    sh_poc_r;
  poc_t                    sh_poc_nxt;
  logic                    sh_tmvp_r;
  logic                    sh_tmvp_nxt;
  logic                    sh_sao_luma_r;
  logic                    sh_sao_luma_nxt;
  logic                    sh_sao_chroma_r;
  logic                    sh_sao_chroma_nxt;
  logic [4:0]              sh_num_l0_r;
  logic [4:0]              sh_num_l0_nxt;
  logic [4:0]              sh_num_l1_r;
  logic [4:0]              sh_num_l1_nxt;
  logic                    sh_mod_l0_r;
  logic                    sh_mod_l0_nxt;
  logic                    sh_mod_l1_r;
  logic                    sh_mod_l1_nxt;
  logic [MAX_REFS-1:0][3:0] sh_entry_l0_r;
  logic [MAX_REFS-1:0][3:0] sh_entry_l0_nxt;
  logic [MAX_REFS-1:0][3:0] sh_entry_l1_r;
  logic [MAX_REFS-1:0][3:0] sh_entry_l1_nxt;
  logic                    sh_mvd_l1_zero_r;
  logic                    sh_mvd_l1_zero_nxt;
  logic                    sh_cabac_init_r;
  logic                    sh_cabac_init_nxt;
  logic                    sh_col_l0_r;
  logic                    sh_col_l0_nxt;
  logic [3:0]              sh_col_idx_r;
  logic [3:0]              sh_col_idx_nxt;
  logic [2:0]              sh_luma_denom_r;
  logic [2:0]              sh_luma_denom_nxt;
  logic [2:0]              sh_chroma_denom_r;
  logic [2:0]              sh_chroma_denom_nxt;
  logic                    sh_weights_r;
  logic                    sh_weights_nxt;
  logic [2:0]              sh_merge_r;
  logic [2:0]              sh_merge_nxt;
  logic signed [7:0]       sh_qp_r;
  logic signed [7:0]       sh_qp_nxt;
  logic signed [4:0]       sh_cb_r;
  logic signed [4:0]       sh_cb_nxt;
  logic signed [4:0]       sh_cr_r;
  logic signed [4:0]       sh_cr_nxt;
  logic                    sh_dbk_override_r;
  logic                    sh_dbk_override_nxt;
  logic                    sh_dbk_disabled_r;
  logic                    sh_dbk_disabled_nxt;
  logic signed [3:0]       sh_beta_r;
  logic signed [3:0]       sh_beta_nxt;
  logic signed [3:0]       sh_tc_r;
  logic signed [3:0]       sh_tc_nxt;
  logic                    sh_lf_across_r;
  logic                    sh_lf_across_nxt;
  logic                    indep_valid_r;
  logic                    indep_valid_nxt;
  logic [8:0]              loop_r;
  logic [8:0]              loop_nxt;
  logic                    list_sel_r;
  logic                    list_sel_nxt;
  logic [4:0]              num_curr_r;
  logic [4:0]              num_curr_nxt;
  logic                    done_r;
  logic                    done_nxt;

  logic                    fail;
  err_class_e              fail_class;
  logic                    act_req;
  logic                    skip;
  logic                    drop;
  logic                    nal_is_irap;
  logic                    nal_is_idr;
  logic                    nal_is_rasl;
  logic                    no_rasl;
  poc_t                    max_lsb;
  poc_t                    lsb_mask;
  poc_t                    prev_lsb;
  poc_t                    prev_msb;
  poc_t                    poc_calc;
  logic [4:0]              curr_count;
  logic [5:0]              st_idx_bits;
  logic [5:0]              entry_bits;
  logic signed [7:0]       qp_bd_offset;
  logic                    entry_start;
  logic                    entry_done;
  logic                    entry_fail;
  err_class_e              entry_fail_class;
  logic [7:0]              entry_fail_detail;
  logic                    entry_rd_valid;
  rd_kind_e                entry_rd_kind;
  logic [5:0]              entry_rd_width;
  logic [8:0]              num_entry;
  logic [4:0]              offset_len;
  logic                    lt_clear;
  logic                    lt_start;
  logic                    lt_done;
  logic                    lt_fail;
  logic [7:0]              lt_fail_detail;
  logic                    lt_rd_valid;
  rd_kind_e                lt_rd_kind;
  logic [5:0]              lt_rd_width;
  logic                    lt_ram_en;
  logic [PS_RAM_AW-1:0]    lt_ram_addr;
  logic [4:0]              lt_total;
  poc_t [15:0]             lt_poc;
  logic [15:0]             lt_used;
  logic [15:0]             lt_msb;
  logic                    pwt_start;
  logic                    pwt_done;
  logic                    pwt_fail;
  logic [7:0]              pwt_fail_detail;
  logic [2:0]              pwt_luma_denom;
  logic [2:0]              pwt_chroma_denom;
  logic                    pwt_rd_valid;
  rd_kind_e                pwt_rd_kind;
  logic [5:0]              pwt_rd_width;

  function automatic logic [5:0] ceil_log2(input logic [7:0] value);
    logic [5:0] result;
    result = '0;
    for (int b = 0; b < 8; b++) begin
      if (value > (8'd1 << b)) begin
        result = 6'(b + 1);
      end
    end
    return result;
  endfunction

  function automatic logic [4:0] popcount16(input logic [15:0] value, input logic [4:0] count);
    logic [4:0] result;
    result = '0;
    for (int b = 0; b < 16; b++) begin
      if (value[b] && 5'(b) < count) begin
        result = result + 5'd1;
      end
    end
    return result;
  endfunction

  assign nal_is_irap = i_nal_type >= 6'd16 && i_nal_type <= 6'd23;
  assign nal_is_idr  = i_nal_type == 6'd19 || i_nal_type == 6'd20;
  assign nal_is_rasl = i_nal_type == 6'd8 || i_nal_type == 6'd9;
  assign no_rasl     = nal_is_idr || (i_nal_type >= 6'd16 && i_nal_type <= 6'd18) || (i_nal_type == 6'd21 && i_first_pic);

  // picture order count, 8.3.1
  assign max_lsb  = 32'd1 << i_ctx.log2_max_poc_lsb;
  assign lsb_mask = max_lsb - 32'd1;
  assign prev_lsb = i_prev_tid0_poc & lsb_mask;
  assign prev_msb = i_prev_tid0_poc - prev_lsb;
  always_comb begin
    if (nal_is_irap && no_rasl) begin
      poc_calc = 32'(sh_poc_lsb_r);
    end else if (32'(sh_poc_lsb_r) < prev_lsb && prev_lsb - 32'(sh_poc_lsb_r) >= (max_lsb >> 1)) begin
      poc_calc = prev_msb + max_lsb + 32'(sh_poc_lsb_r);
    end else if (32'(sh_poc_lsb_r) > prev_lsb && 32'(sh_poc_lsb_r) - prev_lsb > (max_lsb >> 1)) begin
      poc_calc = prev_msb - max_lsb + 32'(sh_poc_lsb_r);
    end else begin
      poc_calc = prev_msb + 32'(sh_poc_lsb_r);
    end
  end

  assign curr_count   = popcount16(i_rps_used0, i_rps_num_neg) + popcount16(i_rps_used1, i_rps_num_pos) +
                        popcount16(lt_used, lt_total);
  assign st_idx_bits  = ceil_log2(8'(i_ctx.num_st_rps));

  // where the RPS syntax starts, which a REF_MISSING record names
  assign o_rps_flag = state_r == SH_ST_SPS;
  assign entry_bits   = ceil_log2(8'(num_curr_r));
  assign qp_bd_offset = 8'(6 * (32'(i_ctx.bit_depth_luma) - 8));

  assign o_rps_idx = state_r == SH_ST_IDX ? 7'(i_rd_value) :
                     state_r == SH_ST_SPS && i_rd_value[0] ? 7'd0 : i_ctx.num_st_rps;

  always_comb begin
    state_nxt = state_r;
    sh_first_nxt = sh_first_r;
    sh_no_output_nxt = sh_no_output_r;
    sh_pps_id_nxt = sh_pps_id_r;
    sh_dependent_nxt = sh_dependent_r;
    sh_addr_nxt = sh_addr_r;
    sh_slice_addr_nxt = sh_slice_addr_r;
    sh_type_nxt = sh_type_r;
    sh_output_nxt = sh_output_r;
    sh_poc_lsb_nxt = sh_poc_lsb_r;
    sh_poc_nxt = sh_poc_r;
    sh_tmvp_nxt = sh_tmvp_r;
    sh_sao_luma_nxt = sh_sao_luma_r;
    sh_sao_chroma_nxt = sh_sao_chroma_r;
    sh_num_l0_nxt = sh_num_l0_r;
    sh_num_l1_nxt = sh_num_l1_r;
    sh_mod_l0_nxt = sh_mod_l0_r;
    sh_mod_l1_nxt = sh_mod_l1_r;
    sh_entry_l0_nxt = sh_entry_l0_r;
    sh_entry_l1_nxt = sh_entry_l1_r;
    sh_mvd_l1_zero_nxt = sh_mvd_l1_zero_r;
    sh_cabac_init_nxt = sh_cabac_init_r;
    sh_col_l0_nxt = sh_col_l0_r;
    sh_col_idx_nxt = sh_col_idx_r;
    sh_luma_denom_nxt = sh_luma_denom_r;
    sh_chroma_denom_nxt = sh_chroma_denom_r;
    sh_weights_nxt = sh_weights_r;
    sh_merge_nxt = sh_merge_r;
    sh_qp_nxt = sh_qp_r;
    sh_cb_nxt = sh_cb_r;
    sh_cr_nxt = sh_cr_r;
    sh_dbk_override_nxt = sh_dbk_override_r;
    sh_dbk_disabled_nxt = sh_dbk_disabled_r;
    sh_beta_nxt = sh_beta_r;
    sh_tc_nxt = sh_tc_r;
    sh_lf_across_nxt = sh_lf_across_r;
    indep_valid_nxt = indep_valid_r;
    loop_nxt = loop_r;
    list_sel_nxt = list_sel_r;
    num_curr_nxt = num_curr_r;
    done_nxt = done_r;
    done_nxt  = 1'b0;
    fail       = 1'b0;
    fail_class = ERR_SYNTAX_RANGE;
    act_req    = 1'b0;
    skip       = 1'b0;
    drop       = 1'b0;
    o_rd_valid = 1'b0;
    pwt_start  = 1'b0;
    lt_clear   = 1'b0;
    lt_start   = 1'b0;
    o_rd_kind  = RD_U;
    o_rd_width = 6'd1;
    o_rps_start = 1'b0;
    o_rps_load  = 1'b0;
    o_ram_en    = 1'b0;
    o_ram_addr  = PS_RAM_AW'(PS_RAM_SPS + SPS_W_LT);
    entry_start = 1'b0;

    case (state_r)
      SH_IDLE: begin
        if (i_start) begin
          state_nxt = SH_FIRST;
        end
      end

      SH_FIRST: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_first_nxt      = i_rd_value[0];
          sh_no_output_nxt  = 1'b0;
          sh_dependent_nxt = 1'b0;
          sh_addr_nxt      = '0;
          if (nal_is_rasl && i_rasl_skip && !i_pic_started) begin
            skip      = 1'b1;
            state_nxt = SH_IDLE;
          end else if (i_rd_value[0] == i_pic_started) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
          end else begin
            state_nxt = nal_is_irap ? SH_NOOUT : SH_PPS;
          end
        end
      end
      SH_NOOUT: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_no_output_nxt = i_rd_value[0];
          state_nxt        = SH_PPS;
        end
      end
      SH_PPS: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          sh_pps_id_nxt = i_rd_value[5:0];
          if (i_rd_value > 32'd63) begin
            fail = 1'b1;
          end else if (!sh_first_r) begin
            if (i_rd_value[5:0] != i_active_pps) begin
              fail       = 1'b1;
              fail_class = ERR_SLICE_ORDER;
            end else begin
              state_nxt = i_ctx.dependent_slices ? SH_DEP : SH_ADDR;
            end
          end else if (!i_pps_valid[i_rd_value[5:0]]) begin
            fail       = 1'b1;
            fail_class = ERR_PARAM_SET;
          end else begin
            act_req   = 1'b1;
            state_nxt = SH_ACT;
          end
        end
      end

      SH_DEP: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_dependent_nxt = i_rd_value[0];
          state_nxt        = SH_ADDR;
        end
      end
      SH_ADDR: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'(i_ctx.addr_bits);
        if (i_rd_done) begin
          sh_addr_nxt = i_rd_value[15:0];
          if (i_rd_value >= 32'(i_ctx.size_ctbs)) begin
            fail = 1'b1;
          end else if (sh_dependent_r) begin
            if (!indep_valid_r) begin
              drop      = 1'b1;
              state_nxt = SH_IDLE;
            end else begin
              state_nxt = i_ctx.tiles_enabled || i_ctx.entropy_coding_sync ? SH_NUM_ENTRY :
                          i_ctx.slice_header_extension_present ? SH_EXT_LEN : SH_ALIGN1;
            end
          end else begin
            sh_slice_addr_nxt = i_rd_value[15:0];
            state_nxt         = SH_EXTRA;
          end
        end
      end
      SH_EXTRA: begin
        indep_valid_nxt = 1'b0;
        if (sh_first_r) begin
          sh_slice_addr_nxt = '0;
        end
        if (i_ctx.num_extra_bits == '0) begin
          state_nxt = SH_TYPE;
        end else begin
          o_rd_valid = 1'b1;
          o_rd_kind  = RD_SKIP;
          o_rd_width = 6'(i_ctx.num_extra_bits);
          if (i_rd_done) begin
            state_nxt = SH_TYPE;
          end
        end
      end
      SH_TYPE: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          sh_type_nxt   = slice_type_e'(i_rd_value[1:0]);
          sh_output_nxt = 1'b1;
          fail = i_rd_value > 32'd2 || (nal_is_irap && i_rd_value != 32'd2);
          state_nxt = i_ctx.output_flag_present ? SH_OUTPUT : SH_POC_LSB;
        end
      end
      SH_OUTPUT: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_output_nxt = i_rd_value[0];
          state_nxt     = SH_POC_LSB;
        end
      end
      SH_POC_LSB: begin
        lt_clear = 1'b1;
        sh_tmvp_nxt      = 1'b0;
        if (nal_is_idr) begin
          sh_poc_lsb_nxt = '0;
          state_nxt      = SH_POC_CALC;
        end else begin
          o_rd_valid = 1'b1;
          o_rd_width = 6'(i_ctx.log2_max_poc_lsb);
          if (i_rd_done) begin
            sh_poc_lsb_nxt = i_rd_value[15:0];
            state_nxt      = SH_POC_CALC;
          end
        end
      end
      SH_POC_CALC: begin
        sh_poc_nxt = poc_calc;
        if (!sh_first_r && (i_pic_poc & lsb_mask) != 32'(sh_poc_lsb_r)) begin
          fail       = 1'b1;
          fail_class = ERR_SLICE_ORDER;
        end else if (nal_is_idr) begin
          state_nxt      = SH_ST_WAIT;
          loop_nxt       = 9'd1;
        end else begin
          state_nxt = SH_ST_SPS;
        end
      end
      SH_ST_SPS: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          if (!i_rd_value[0]) begin
            o_rps_start = 1'b1;
            state_nxt = SH_ST_WAIT;
            loop_nxt  = '0;
          end else if (i_ctx.num_st_rps == '0) begin
            fail = 1'b1;
          end else if (i_ctx.num_st_rps > 7'd1) begin
            state_nxt = SH_ST_IDX;
          end else begin
            o_rps_load = 1'b1;
            state_nxt      = SH_ST_WAIT;
            loop_nxt       = '0;
          end
        end
      end
      SH_ST_IDX: begin
        o_rd_valid = 1'b1;
        o_rd_width = st_idx_bits;
        if (i_rd_done) begin
          if (i_rd_value >= 32'(i_ctx.num_st_rps)) begin
            fail = 1'b1;
          end else begin
            o_rps_load = 1'b1;
            state_nxt      = SH_ST_WAIT;
            loop_nxt       = '0;
          end
        end
      end
      // an IDR picture has an empty set, so the sub-parser is not run
      SH_ST_WAIT: begin
        if (i_rps_fail) begin
          fail = 1'b1;
        end else if (i_rps_done || loop_r == 9'd1) begin
          if (loop_r == 9'd1) begin
            state_nxt = SH_SAO_LUMA;
          end else if (i_ctx.long_term_present) begin
            lt_start  = 1'b1;
            state_nxt = SH_LT;
          end else begin
            state_nxt = i_ctx.temporal_mvp_enabled ? SH_TMVP : SH_SAO_LUMA;
          end
        end
      end
      // long-term pictures in their own parser
      SH_LT: begin
        o_rd_valid = lt_rd_valid;
        o_rd_kind  = lt_rd_kind;
        o_rd_width = lt_rd_width;
        o_ram_en   = lt_ram_en;
        o_ram_addr = lt_ram_addr;
        if (lt_fail) begin
          fail = 1'b1;
        end else if (lt_done) begin
          state_nxt = i_ctx.temporal_mvp_enabled ? SH_TMVP : SH_SAO_LUMA;
        end
      end
      SH_TMVP: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_tmvp_nxt = i_rd_value[0];
          state_nxt   = SH_SAO_LUMA;
        end
      end
      SH_SAO_LUMA: begin
        num_curr_nxt        = curr_count;
        sh_sao_luma_nxt     = 1'b0;
        sh_sao_chroma_nxt   = 1'b0;
        sh_num_l0_nxt       = 5'(i_ctx.num_ref_l0_default_minus1) + 5'd1;
        sh_num_l1_nxt       = 5'(i_ctx.num_ref_l1_default_minus1) + 5'd1;
        sh_mod_l0_nxt       = 1'b0;
        sh_mod_l1_nxt       = 1'b0;
        sh_mvd_l1_zero_nxt  = 1'b0;
        sh_cabac_init_nxt   = 1'b0;
        sh_col_l0_nxt       = 1'b1;
        sh_col_idx_nxt      = '0;
        sh_weights_nxt      = 1'b0;
        sh_luma_denom_nxt   = '0;
        sh_chroma_denom_nxt = '0;
        sh_merge_nxt        = 3'd5;
        sh_cb_nxt           = '0;
        sh_cr_nxt           = '0;
        sh_dbk_override_nxt = 1'b0;
        sh_dbk_disabled_nxt = i_ctx.deblocking_disabled;
        sh_beta_nxt         = i_ctx.beta_offset_div2;
        sh_tc_nxt           = i_ctx.tc_offset_div2;
        sh_lf_across_nxt    = i_ctx.loop_filter_across_slices;
        if (!i_ctx.sao_enabled) begin
          state_nxt = sh_type_r != SLICE_I ? SH_OVERRIDE : SH_QP;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            sh_sao_luma_nxt = i_rd_value[0];
            state_nxt       = SH_SAO_CHROMA;
          end
        end
      end
      SH_SAO_CHROMA: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_sao_chroma_nxt = i_rd_value[0];
          state_nxt         = sh_type_r != SLICE_I ? SH_OVERRIDE : SH_QP;
        end
      end
      SH_OVERRIDE: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          if (num_curr_r == '0) begin
            fail = 1'b1;
          end
          state_nxt = i_rd_value[0] ? SH_NUM_L0 : SH_MOD_FLAG;
          list_sel_nxt = 1'b0;
        end
      end
      SH_NUM_L0, SH_NUM_L1: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd14;
          if (state_r == SH_NUM_L0) begin
            sh_num_l0_nxt = 5'(i_rd_value) + 5'd1;
            state_nxt     = sh_type_r == SLICE_B ? SH_NUM_L1 : SH_MOD_FLAG;
          end else begin
            sh_num_l1_nxt = 5'(i_rd_value) + 5'd1;
            state_nxt     = SH_MOD_FLAG;
          end
          list_sel_nxt = 1'b0;
        end
      end
      // ref_pic_lists_modification( )
      SH_MOD_FLAG: begin
        loop_nxt = '0;
        if (!i_ctx.lists_modification_present || num_curr_r <= 5'd1) begin
          state_nxt = sh_type_r == SLICE_B ? SH_MVD_ZERO : SH_CABAC_INIT;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            if (list_sel_r) begin
              sh_mod_l1_nxt = i_rd_value[0];
            end else begin
              sh_mod_l0_nxt = i_rd_value[0];
            end
            if (i_rd_value[0]) begin
              state_nxt = SH_MOD_ENTRY;
            end else if (!list_sel_r && sh_type_r == SLICE_B) begin
              list_sel_nxt = 1'b1;
            end else begin
              state_nxt = sh_type_r == SLICE_B ? SH_MVD_ZERO : SH_CABAC_INIT;
            end
          end
        end
      end
      SH_MOD_ENTRY: begin
        o_rd_valid = 1'b1;
        o_rd_width = entry_bits;
        if (i_rd_done) begin
          fail = i_rd_value >= 32'(num_curr_r);
          if (list_sel_r) begin
            sh_entry_l1_nxt[loop_r[3:0]] = i_rd_value[3:0];
          end else begin
            sh_entry_l0_nxt[loop_r[3:0]] = i_rd_value[3:0];
          end
          loop_nxt = loop_r + 9'd1;
          if (loop_r + 9'd1 == 9'(list_sel_r ? sh_num_l1_r : sh_num_l0_r)) begin
            if (!list_sel_r && sh_type_r == SLICE_B) begin
              list_sel_nxt = 1'b1;
              state_nxt    = SH_MOD_FLAG;
            end else begin
              state_nxt = sh_type_r == SLICE_B ? SH_MVD_ZERO : SH_CABAC_INIT;
            end
          end
        end
      end
      SH_MVD_ZERO: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_mvd_l1_zero_nxt = i_rd_value[0];
          state_nxt          = SH_CABAC_INIT;
        end
      end
      SH_CABAC_INIT: begin
        if (!i_ctx.cabac_init_present) begin
          state_nxt = sh_tmvp_r ? SH_COL_L0 : SH_WT_LUMA_DENOM;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            sh_cabac_init_nxt = i_rd_value[0];
            state_nxt         = sh_tmvp_r ? SH_COL_L0 : SH_WT_LUMA_DENOM;
          end
        end
      end
      SH_COL_L0: begin
        if (sh_type_r != SLICE_B) begin
          state_nxt = sh_num_l0_r > 5'd1 ? SH_COL_IDX : SH_WT_LUMA_DENOM;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            sh_col_l0_nxt = i_rd_value[0];
            state_nxt     = (i_rd_value[0] ? sh_num_l0_r : sh_num_l1_r) > 5'd1 ? SH_COL_IDX : SH_WT_LUMA_DENOM;
          end
        end
      end
      SH_COL_IDX: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail           = i_rd_value >= 32'(sh_col_l0_r ? sh_num_l0_r : sh_num_l1_r);
          sh_col_idx_nxt = i_rd_value[3:0];
          state_nxt      = SH_WT_LUMA_DENOM;
        end
      end

      // pred_weight_table( ) in its own parser
      SH_WT_LUMA_DENOM: begin
        if (!((i_ctx.weighted_pred && sh_type_r == SLICE_P) || (i_ctx.weighted_bipred && sh_type_r == SLICE_B))) begin
          state_nxt = SH_MERGE;
        end else begin
          pwt_start      = 1'b1;
          sh_weights_nxt = 1'b1;
          state_nxt      = SH_PWT;
        end
      end
      SH_PWT: begin
        o_rd_valid = pwt_rd_valid;
        o_rd_kind  = pwt_rd_kind;
        o_rd_width = pwt_rd_width;
        if (pwt_fail) begin
          fail = 1'b1;
        end else if (pwt_done) begin
          sh_luma_denom_nxt   = pwt_luma_denom;
          sh_chroma_denom_nxt = pwt_chroma_denom;
          state_nxt           = SH_MERGE;
        end
      end

      SH_MERGE: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail         = i_rd_value > 32'd4;
          sh_merge_nxt = 3'd5 - i_rd_value[2:0];
          state_nxt    = SH_QP;
        end
      end
      SH_QP: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          sh_qp_nxt = 8'(32'sd26 + 32'($signed(i_ctx.init_qp_minus26)) + $signed(i_rd_value));
          fail = 32'sd26 + 32'($signed(i_ctx.init_qp_minus26)) + $signed(i_rd_value) > 32'sd51 ||
                 32'sd26 + 32'($signed(i_ctx.init_qp_minus26)) + $signed(i_rd_value) < -32'($signed(qp_bd_offset));
          state_nxt = i_ctx.slice_chroma_qp_offsets_present ? SH_CB :
                      i_ctx.deblocking_override_enabled ? SH_DBK_OVERRIDE : SH_LF_ACROSS;
        end
      end
      SH_CB, SH_CR: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          fail = $signed(i_rd_value) < -32'sd12 || $signed(i_rd_value) > 32'sd12 ||
                 $signed(i_rd_value) + 32'($signed(state_r == SH_CB ? i_ctx.cb_qp_offset : i_ctx.cr_qp_offset)) > 32'sd12 ||
                 $signed(i_rd_value) + 32'($signed(state_r == SH_CB ? i_ctx.cb_qp_offset : i_ctx.cr_qp_offset)) < -32'sd12;
          if (state_r == SH_CB) begin
            sh_cb_nxt = 5'(i_rd_value);
            state_nxt = SH_CR;
          end else begin
            sh_cr_nxt = 5'(i_rd_value);
            state_nxt = i_ctx.deblocking_override_enabled ? SH_DBK_OVERRIDE : SH_LF_ACROSS;
          end
        end
      end
      SH_DBK_OVERRIDE: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_dbk_override_nxt = i_rd_value[0];
          state_nxt           = i_rd_value[0] ? SH_DBK_DISABLE : SH_LF_ACROSS;
        end
      end
      SH_DBK_DISABLE: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_dbk_disabled_nxt = i_rd_value[0];
          state_nxt           = i_rd_value[0] ? SH_LF_ACROSS : SH_BETA;
        end
      end
      SH_BETA, SH_TC: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SE;
        if (i_rd_done) begin
          fail = $signed(i_rd_value) < -32'sd6 || $signed(i_rd_value) > 32'sd6;
          if (state_r == SH_BETA) begin
            sh_beta_nxt = 4'(i_rd_value);
            state_nxt   = SH_TC;
          end else begin
            sh_tc_nxt = 4'(i_rd_value);
            state_nxt = SH_LF_ACROSS;
          end
        end
      end
      SH_LF_ACROSS: begin
        indep_valid_nxt = 1'b1;
        if (!(i_ctx.loop_filter_across_slices && (sh_sao_luma_r || sh_sao_chroma_r || !sh_dbk_disabled_r))) begin
          state_nxt = i_ctx.tiles_enabled || i_ctx.entropy_coding_sync ? SH_NUM_ENTRY :
                      i_ctx.slice_header_extension_present ? SH_EXT_LEN : SH_ALIGN1;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            sh_lf_across_nxt = i_rd_value[0];
            state_nxt = i_ctx.tiles_enabled || i_ctx.entropy_coding_sync ? SH_NUM_ENTRY :
                        i_ctx.slice_header_extension_present ? SH_EXT_LEN : SH_ALIGN1;
          end
        end
      end
      // entry points in their own parser
      SH_NUM_ENTRY: begin
        entry_start = 1'b1;
        state_nxt   = SH_ENTRY;
      end
      SH_ENTRY: begin
        o_rd_valid = entry_rd_valid;
        o_rd_kind  = entry_rd_kind;
        o_rd_width = entry_rd_width;
        if (entry_fail) begin
          fail       = 1'b1;
          fail_class = entry_fail_class;
        end else if (entry_done) begin
          state_nxt = i_ctx.slice_header_extension_present ? SH_EXT_LEN : SH_ALIGN1;
        end
      end
      SH_EXT_LEN: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail      = i_rd_value > 32'd256;
          loop_nxt  = i_rd_value[8:0];
          state_nxt = i_rd_value != '0 ? SH_EXT_SKIP : SH_ALIGN1;
        end
      end
      SH_EXT_SKIP: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SKIP;
        o_rd_width = loop_r > 9'd4 ? 6'd32 : 6'({loop_r[2:0], 3'd0});
        if (i_rd_done) begin
          loop_nxt  = loop_r > 9'd4 ? loop_r - 9'd4 : '0;
          state_nxt = loop_r > 9'd4 ? SH_EXT_SKIP : SH_ALIGN1;
        end
      end
      // byte_alignment( )
      SH_ALIGN1: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          fail      = !i_rd_value[0];
          state_nxt = SH_ALIGN0;
        end
      end
      SH_ALIGN0: begin
        if (i_bit_pos == 3'd0) begin
          done_nxt  = 1'b1;
          state_nxt = SH_IDLE;
        end else begin
          o_rd_valid = 1'b1;
          o_rd_width = 6'd8 - 6'(i_bit_pos);
          if (i_rd_done) begin
            fail      = i_rd_value != '0;
            done_nxt  = !fail;
            state_nxt = SH_IDLE;
          end
        end
      end

      SH_ACT: begin
        if (i_act_done) begin
          state_nxt = SH_EXTRA;
        end
      end

      default: begin
        state_nxt = SH_IDLE;
      end
    endcase

    if (i_rps_fail && state_r == SH_ST_WAIT) begin
      fail = 1'b1;
    end
    if (fail || i_abort) begin
      state_nxt = SH_IDLE;
      if (!sh_dependent_r && state_r >= SH_EXTRA) begin
        indep_valid_nxt = 1'b0;
      end
    end
  end

  assign o_act_req     = act_req;
  assign o_done        = done_r;
  assign o_skip        = skip;
  assign o_drop        = drop;
  assign o_fail        = fail && state_r != SH_IDLE;
  assign o_fail_class  = fail_class;
  assign o_fail_detail = state_r == SH_ST_WAIT ? i_rps_fail_detail :
                         state_r == SH_PWT ? pwt_fail_detail :
                         state_r == SH_LT ? lt_fail_detail :
                         state_r == SH_ENTRY ? entry_fail_detail : 8'd64 + 8'(state_r);

  nv_hdr_entry u_entry (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(state_r == SH_FIRST && i_rd_done),
    .i_start(entry_start),
    .i_abort(i_abort),
    .i_tiles_enabled(i_ctx.tiles_enabled),
    .i_entropy_coding_sync(i_ctx.entropy_coding_sync),
    .i_num_tile_cols_minus1(i_ctx.num_tile_cols_minus1),
    .i_num_tile_rows_minus1(i_ctx.num_tile_rows_minus1),
    .i_height_ctbs(i_ctx.height_ctbs),
    .o_done(entry_done),
    .o_fail(entry_fail),
    .o_fail_class(entry_fail_class),
    .o_fail_detail(entry_fail_detail),
    .o_rd_valid(entry_rd_valid),
    .o_rd_kind(entry_rd_kind),
    .o_rd_width(entry_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value),
    .o_entry_we(o_entry_we),
    .o_entry_index(o_entry_index),
    .o_entry(o_entry),
    .o_num_entry(num_entry),
    .o_offset_len(offset_len)
  );

  nv_hdr_lt u_lt (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(lt_clear),
    .i_start(lt_start),
    .i_abort(i_abort),
    .i_num_lt_sps(i_ctx.num_lt_sps),
    .i_log2_max_poc_lsb(i_ctx.log2_max_poc_lsb),
    .i_num_neg(i_rps_num_neg),
    .i_num_pos(i_rps_num_pos),
    .i_poc(sh_poc_r),
    .i_lsb_mask(lsb_mask),
    .o_done(lt_done),
    .o_fail(lt_fail),
    .o_fail_detail(lt_fail_detail),
    .o_rd_valid(lt_rd_valid),
    .o_rd_kind(lt_rd_kind),
    .o_rd_width(lt_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value),
    .o_ram_en(lt_ram_en),
    .o_ram_addr(lt_ram_addr),
    .i_ram_rdata(i_ram_rdata),
    .o_total(lt_total),
    .o_poc(lt_poc),
    .o_used(lt_used),
    .o_msb(lt_msb)
  );

  nv_hdr_pwt u_pwt (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(pwt_start),
    .i_abort(i_abort),
    .i_b_slice(sh_type_r == SLICE_B),
    .i_num_l0(sh_num_l0_r),
    .i_num_l1(sh_num_l1_r),
    .o_done(pwt_done),
    .o_fail(pwt_fail),
    .o_fail_detail(pwt_fail_detail),
    .o_luma_denom(pwt_luma_denom),
    .o_chroma_denom(pwt_chroma_denom),
    .o_rd_valid(pwt_rd_valid),
    .o_rd_kind(pwt_rd_kind),
    .o_rd_width(pwt_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value),
    .o_weight_we(o_weight_we),
    .o_weight_index(o_weight_index),
    .o_weight(o_weight)
  );


  always_comb begin
    o_hdr              = '0;
    o_hdr.first        = sh_first_r;
    o_hdr.no_output    = sh_no_output_r;
    o_hdr.pps_id       = sh_pps_id_r;
    o_hdr.dependent    = sh_dependent_r;
    o_hdr.addr         = sh_addr_r;
    o_hdr.slice_addr   = sh_slice_addr_r;
    o_hdr.slice_type   = sh_type_r;
    o_hdr.output_flag  = sh_output_r;
    o_hdr.poc          = sh_poc_r;
    o_hdr.lt_total     = lt_total;
    o_hdr.lt_poc       = lt_poc;
    o_hdr.lt_used      = lt_used;
    o_hdr.lt_msb       = lt_msb;
    o_hdr.tmvp         = sh_tmvp_r;
    o_hdr.sao_luma     = sh_sao_luma_r;
    o_hdr.sao_chroma   = sh_sao_chroma_r;
    o_hdr.num_l0       = sh_num_l0_r;
    o_hdr.num_l1       = sh_num_l1_r;
    o_hdr.mod_l0       = sh_mod_l0_r;
    o_hdr.mod_l1       = sh_mod_l1_r;
    o_hdr.entry_l0     = sh_entry_l0_r;
    o_hdr.entry_l1     = sh_entry_l1_r;
    o_hdr.mvd_l1_zero  = sh_mvd_l1_zero_r;
    o_hdr.cabac_init   = sh_cabac_init_r;
    o_hdr.col_l0       = sh_col_l0_r;
    o_hdr.col_idx      = sh_col_idx_r;
    o_hdr.luma_denom   = sh_luma_denom_r;
    o_hdr.chroma_denom = sh_chroma_denom_r;
    o_hdr.weights      = sh_weights_r;
    o_hdr.merge        = sh_merge_r;
    o_hdr.qp           = sh_qp_r;
    o_hdr.cb           = sh_cb_r;
    o_hdr.cr           = sh_cr_r;
    o_hdr.dbk_disabled = sh_dbk_disabled_r;
    o_hdr.beta         = sh_beta_r;
    o_hdr.tc           = sh_tc_r;
    o_hdr.lf_across    = sh_lf_across_r;
    o_hdr.num_entry    = num_entry;
    o_hdr.offset_len   = offset_len;
    o_hdr.num_curr     = num_curr_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SH_IDLE;
      indep_valid_r <= '0;
      loop_r <= '0;
      list_sel_r <= '0;
      done_r <= '0;
    end else begin
      state_r <= state_nxt;
      indep_valid_r <= indep_valid_nxt;
      loop_r <= loop_nxt;
      list_sel_r <= list_sel_nxt;
      done_r <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sh_first_r <= sh_first_nxt;
    sh_no_output_r <= sh_no_output_nxt;
    sh_pps_id_r <= sh_pps_id_nxt;
    sh_dependent_r <= sh_dependent_nxt;
    sh_addr_r <= sh_addr_nxt;
    sh_slice_addr_r <= sh_slice_addr_nxt;
    sh_type_r <= sh_type_nxt;
    sh_output_r <= sh_output_nxt;
    sh_poc_lsb_r <= sh_poc_lsb_nxt;
    sh_poc_r <= sh_poc_nxt;
    sh_tmvp_r <= sh_tmvp_nxt;
    sh_sao_luma_r <= sh_sao_luma_nxt;
    sh_sao_chroma_r <= sh_sao_chroma_nxt;
    sh_num_l0_r <= sh_num_l0_nxt;
    sh_num_l1_r <= sh_num_l1_nxt;
    sh_mod_l0_r <= sh_mod_l0_nxt;
    sh_mod_l1_r <= sh_mod_l1_nxt;
    sh_entry_l0_r <= sh_entry_l0_nxt;
    sh_entry_l1_r <= sh_entry_l1_nxt;
    sh_mvd_l1_zero_r <= sh_mvd_l1_zero_nxt;
    sh_cabac_init_r <= sh_cabac_init_nxt;
    sh_col_l0_r <= sh_col_l0_nxt;
    sh_col_idx_r <= sh_col_idx_nxt;
    sh_luma_denom_r <= sh_luma_denom_nxt;
    sh_chroma_denom_r <= sh_chroma_denom_nxt;
    sh_weights_r <= sh_weights_nxt;
    sh_merge_r <= sh_merge_nxt;
    sh_qp_r <= sh_qp_nxt;
    sh_cb_r <= sh_cb_nxt;
    sh_cr_r <= sh_cr_nxt;
    sh_dbk_override_r <= sh_dbk_override_nxt;
    sh_dbk_disabled_r <= sh_dbk_disabled_nxt;
    sh_beta_r <= sh_beta_nxt;
    sh_tc_r <= sh_tc_nxt;
    sh_lf_across_r <= sh_lf_across_nxt;
    num_curr_r <= num_curr_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SH_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_activation_waited;
    @(posedge i_clk) disable iff (!i_rst_n) i_act_done |-> state_r == SH_ACT;
  endproperty
  assert property (p_activation_waited);
`endif

endmodule
