module nv_hdr_slice
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_start,
  input  logic                     i_abort,
  input  logic                     i_refused,
  input  logic [5:0]               i_nal_type,
  input  logic [2:0]               i_tid,
  input  logic [3:0]               i_max_dec_minus1,
  input  logic                     i_pic_started,
  input  poc_t                     i_pic_poc,
  input  logic                     i_first_pic,
  input  logic                     i_rasl_skip,
  input  poc_t                     i_prev_tid0_poc,
  // POC of the stream's last IRAP picture
  input  logic                     i_irap_valid,
  input  poc_t                     i_irap_poc,
  input  logic [5:0]               i_active_pps,
  input  logic [63:0]              i_pps_valid,
  input  logic                     i_pps_changed,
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
  output fail_at_e                 o_fail_at,
  output slice_hdr_t               o_hdr,
  output logic                     o_rps_flag,
  output logic                     o_poc_flag,
  // o_hdr.poc holds the picture's POC, derived in its first slice segment
  output logic                     o_poc_valid,
  output logic                     o_col_flag,
  // POC of a picture of the DPB, concealed ones left out, equal to the header's, two cycles after the POC
  input  logic                     i_poc_in_dpb,
  output logic                     o_addr_flag,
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

  // codes 7 to 9 and 18 and above 20 belong to nv_hdr_slice_tail, and every code appears in error details
  typedef enum logic [6:0] {
    SH_IDLE      = 7'd0,
    SH_FIRST     = 7'd1,
    SH_NOOUT     = 7'd2,
    SH_PPS       = 7'd3,
    SH_ACT       = 7'd4,
    SH_DEP       = 7'd5,
    SH_ADDR      = 7'd6,
    SH_EXTRA     = 7'd10,
    SH_TYPE      = 7'd11,
    SH_OUTPUT    = 7'd12,
    SH_POC_LSB   = 7'd13,
    SH_POC_CALC  = 7'd14,
    SH_ST_WAIT   = 7'd15,
    SH_ST_SPS    = 7'd16,
    SH_ST_IDX    = 7'd17,
    SH_LT        = 7'd19,
    SH_TMVP      = 7'd20,
    SH_TAIL      = 7'd45,
    SH_RPS_CHECK = 7'd46,
    SH_POC_CHECK = 7'd47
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
  ctb_addr_t               indep_addr_r;
  ctb_addr_t               indep_addr_nxt;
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
  logic                    indep_valid_r;
  logic                    indep_valid_nxt;
  logic [8:0]              loop_r;
  logic [8:0]              loop_nxt;
  logic                    done_r;
  logic                    done_nxt;

  // values of the picture's first segment
  logic [5:0]              pic_nal_type_r;
  logic [2:0]              pic_tid_r;
  logic                    pic_no_output_r;
  logic                    pic_no_output_nxt;
  logic                    pic_output_r;
  logic                    pic_output_nxt;
  logic                    pic_tmvp_r;
  logic                    pic_tmvp_nxt;
  logic [31:0]             pic_rps_sig_r;
  logic [31:0]             pic_rps_sig_nxt;
  logic                    no_output_diff_r;
  logic                    no_output_diff_nxt;

  // signature of the RPS and long-term elements
  logic                    rps_region;
  logic                    sig_pending_r;
  logic [31:0]             sig_value_r;
  logic [31:0]             rps_sig_r;
  logic                    sig_clear;
  fail_at_e                fail_at;
  logic                    refused_r;
  logic                    tail_col_flag;
  logic                    nal_is_leading;
  logic                    nal_is_trailing;
  logic                    poc_order_bad_r;
  logic                    poc_order_bad_nxt;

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
  logic                    tail_start;
  logic [1:0]              tail_entry;
  logic                    tail_busy;
  logic                    tail_done;
  logic                    tail_fail;
  err_class_e              tail_fail_class;
  logic [7:0]              tail_fail_detail;
  logic                    tail_indep_valid;
  logic                    tail_rd_valid;
  rd_kind_e                tail_rd_kind;
  logic [5:0]              tail_rd_width;
  slice_hdr_t              head;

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

  // CRC-32 step over one element value, MSB first
  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [31:0] value);
    logic [31:0] result;
    result = crc;
    for (int b = 31; b >= 0; b--) begin
      result = {result[30:0], 1'b0} ^ ((result[31] ^ value[b]) ? 32'h04C1_1DB7 : 32'd0);
    end
    return result;
  endfunction

  assign nal_is_irap = i_nal_type >= 6'd16 && i_nal_type <= 6'd23;
  assign nal_is_idr  = i_nal_type == 6'd19 || i_nal_type == 6'd20;
  assign nal_is_rasl = i_nal_type == 6'd8 || i_nal_type == 6'd9;
  assign nal_is_leading  = i_nal_type >= 6'd6 && i_nal_type <= 6'd9;
  assign nal_is_trailing = i_nal_type <= 6'd5;
  assign no_rasl     = nal_is_idr || (i_nal_type >= 6'd16 && i_nal_type <= 6'd18) || (i_nal_type == 6'd21 && i_first_pic);

  // picture order count, 8.3.1
  // PicOrderCntMsb is a multiple of MaxPicOrderCntLsb, so the LSBs are placed beside it rather than added
  assign max_lsb  = 32'd1 << i_ctx.log2_max_poc_lsb;
  assign lsb_mask = max_lsb - 32'd1;
  assign prev_lsb = i_prev_tid0_poc & lsb_mask;
  assign prev_msb = i_prev_tid0_poc & ~lsb_mask;
  always_comb begin
    if (nal_is_irap && no_rasl) begin
      poc_calc = 32'(sh_poc_lsb_r);
    end else if (32'(sh_poc_lsb_r) < prev_lsb && prev_lsb - 32'(sh_poc_lsb_r) >= (max_lsb >> 1)) begin
      poc_calc = (prev_msb + max_lsb) | 32'(sh_poc_lsb_r);
    end else if (32'(sh_poc_lsb_r) > prev_lsb && 32'(sh_poc_lsb_r) - prev_lsb > (max_lsb >> 1)) begin
      poc_calc = (prev_msb - max_lsb) | 32'(sh_poc_lsb_r);
    end else begin
      poc_calc = prev_msb | 32'(sh_poc_lsb_r);
    end
  end

  assign curr_count   = popcount16(i_rps_used0, i_rps_num_neg) + popcount16(i_rps_used1, i_rps_num_pos) +
                        popcount16(lt_used, lt_total);
  // registered from the context, which holds still while a header is parsed
  always_ff @(posedge i_clk) begin
    st_idx_bits <= ceil_log2(8'(i_ctx.num_st_rps));
  end

  // where the RPS syntax starts, which a REF_MISSING record names
  assign o_rps_flag = state_r == SH_ST_SPS;
  assign o_poc_flag = state_r == SH_POC_LSB;

  logic poc_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poc_valid_r <= 1'b0;
    end else begin
      poc_valid_r <= state_r == SH_POC_CALC && sh_first_r && !i_abort;
    end
  end

  assign o_poc_valid = poc_valid_r;
  assign o_col_flag = state_r == SH_TAIL && tail_col_flag;

  // where slice_segment_address starts, which a segment order record names
  assign o_addr_flag = state_r == SH_ADDR;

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
    indep_addr_nxt = indep_addr_r;
    sh_type_nxt = sh_type_r;
    sh_output_nxt = sh_output_r;
    sh_poc_lsb_nxt = sh_poc_lsb_r;
    pic_no_output_nxt  = pic_no_output_r;
    pic_output_nxt     = pic_output_r;
    pic_tmvp_nxt       = pic_tmvp_r;
    pic_rps_sig_nxt    = pic_rps_sig_r;
    no_output_diff_nxt = no_output_diff_r;
    sig_clear          = 1'b0;
    poc_order_bad_nxt  = poc_order_bad_r;
    fail_at            = AT_ELEMENT;
    sh_poc_nxt = sh_poc_r;
    sh_tmvp_nxt = sh_tmvp_r;
    indep_valid_nxt = indep_valid_r;
    loop_nxt = loop_r;
    done_nxt = done_r;
    done_nxt  = 1'b0;
    fail       = 1'b0;
    fail_class = ERR_SYNTAX_RANGE;
    act_req    = 1'b0;
    skip       = 1'b0;
    drop       = 1'b0;
    o_rd_valid = 1'b0;
    lt_clear   = 1'b0;
    lt_start   = 1'b0;
    o_rd_kind  = RD_U;
    o_rd_width = 6'd1;
    o_rps_start = 1'b0;
    o_rps_load  = 1'b0;
    o_ram_en    = 1'b0;
    o_ram_addr  = PS_RAM_AW'(PS_RAM_SPS + SPS_W_LT);
    tail_start  = 1'b0;
    tail_entry  = 2'd0;

    case (state_r)
      SH_IDLE: begin
        // a record before slice_segment_address gives addresses 0, not the last segment's
        if (i_start) begin
          sh_addr_nxt       = '0;
          sh_slice_addr_nxt = '0;
          state_nxt         = SH_FIRST;
        end
      end

      SH_FIRST: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_first_nxt      = i_rd_value[0];
          sh_no_output_nxt  = 1'b0;
          no_output_diff_nxt = 1'b0;
          sh_dependent_nxt = 1'b0;
          if (nal_is_rasl && i_rasl_skip && !i_pic_started) begin
            skip      = 1'b1;
            state_nxt = SH_IDLE;
          end else if (i_rd_value[0] == i_pic_started) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
          end else if (!i_rd_value[0] && i_nal_type != pic_nal_type_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
            fail_at    = AT_NAL_TYPE;
          end else if (!i_rd_value[0] && i_tid != pic_tid_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
            fail_at    = AT_TEMPORAL_ID;
          end else begin
            state_nxt = nal_is_irap ? SH_NOOUT : SH_PPS;
          end
        end
      end
      SH_NOOUT: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_no_output_nxt = i_rd_value[0];
          if (sh_first_r) begin
            pic_no_output_nxt = i_rd_value[0];
          end
          // compared once the segment is known to be independent
          no_output_diff_nxt = !sh_first_r && i_rd_value[0] != pic_no_output_r;
          state_nxt          = SH_PPS;
        end
      end
      SH_PPS: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          sh_pps_id_nxt = i_rd_value[5:0];
          loop_nxt      = '0;
          if (i_rd_value > 32'd63) begin
            fail = 1'b1;
          end else if (!sh_first_r) begin
            if (i_rd_value[5:0] != i_active_pps) begin
              fail       = 1'b1;
              fail_class = ERR_SLICE_ORDER;
            end else if (i_pps_changed) begin
              fail       = 1'b1;
              fail_class = ERR_PARAM_SET;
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
          if (!sh_dependent_r && no_output_diff_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
            fail_at    = AT_NO_OUTPUT;
          end else if (i_rd_value >= 32'(i_ctx.size_ctbs)) begin
            fail = 1'b1;
          end else if (sh_dependent_r) begin
            sh_slice_addr_nxt = indep_addr_r;
            if (!indep_valid_r) begin
              drop      = 1'b1;
              state_nxt = SH_IDLE;
            end else begin
              tail_start = 1'b1;
              tail_entry = i_ctx.tiles_enabled || i_ctx.entropy_coding_sync ? 2'd1 :
                           i_ctx.slice_header_extension_present ? 2'd2 : 2'd3;
              state_nxt  = SH_TAIL;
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
        indep_addr_nxt = sh_first_r ? '0 : sh_slice_addr_r;
        // slice_reserved_flag[i], one flag a read
        if (loop_r[2:0] == i_ctx.num_extra_bits) begin
          state_nxt = SH_TYPE;
        end else begin
          o_rd_valid = 1'b1;
          o_rd_kind  = RD_SKIP;
          if (i_rd_done) begin
            loop_nxt = loop_r + 9'd1;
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
          if (sh_first_r) begin
            pic_output_nxt = i_rd_value[0];
          end else if (i_rd_value[0] != pic_output_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
          end
          state_nxt = SH_POC_LSB;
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
        sig_clear  = 1'b1;
        if (!sh_first_r && (i_pic_poc & lsb_mask) != 32'(sh_poc_lsb_r)) begin
          fail       = 1'b1;
          fail_class = ERR_SLICE_ORDER;
        end else if (nal_is_idr) begin
          state_nxt      = SH_ST_WAIT;
          loop_nxt       = 9'd1;
        end else if (sh_first_r && !no_rasl) begin
          loop_nxt  = '0;
          state_nxt = SH_POC_CHECK;
        end else begin
          state_nxt = SH_ST_SPS;
        end
      end
      // the DPB compares the registered POC and registers its answer, so it is read in the second cycle
      // a leading picture's POC must be below, and a trailing picture's above, that of the last IRAP picture
      SH_POC_CHECK: begin
        loop_nxt = loop_r + 9'd1;
        if (loop_r == 9'd0) begin
          poc_order_bad_nxt = i_irap_valid &&
                              ((nal_is_leading && $signed(sh_poc_r) >= $signed(i_irap_poc)) ||
                               (nal_is_trailing && $signed(sh_poc_r) <= $signed(i_irap_poc)));
        end else begin
          if (i_poc_in_dpb || poc_order_bad_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
            fail_at    = AT_POC_LSB;
          end else begin
            state_nxt = SH_ST_SPS;
          end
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
            tail_start = 1'b1;
            state_nxt  = SH_TAIL;
          end else if (i_ctx.long_term_present) begin
            lt_start  = 1'b1;
            state_nxt = SH_LT;
          end else begin
            state_nxt = SH_RPS_CHECK;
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
          state_nxt = SH_RPS_CHECK;
        end
      end
      // the last element is folded one cycle after it is read
      SH_RPS_CHECK: begin
        if (!sig_pending_r) begin
          if (sh_first_r) begin
            pic_rps_sig_nxt = rps_sig_r;
          end
          if (!sh_first_r && rps_sig_r != pic_rps_sig_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
            fail_at    = AT_RPS;
          end else begin
            tail_start = !i_ctx.temporal_mvp_enabled;
            state_nxt  = i_ctx.temporal_mvp_enabled ? SH_TMVP : SH_TAIL;
          end
        end
      end
      SH_TMVP: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sh_tmvp_nxt = i_rd_value[0];
          if (sh_first_r) begin
            pic_tmvp_nxt = i_rd_value[0];
          end
          if (!sh_first_r && i_rd_value[0] != pic_tmvp_r) begin
            fail       = 1'b1;
            fail_class = ERR_SLICE_ORDER;
          end else begin
            tail_start = 1'b1;
            state_nxt  = SH_TAIL;
          end
        end
      end
      // the rest of the header in its own parser
      SH_TAIL: begin
        o_rd_valid = tail_rd_valid;
        o_rd_kind  = tail_rd_kind;
        o_rd_width = tail_rd_width;
        if (tail_indep_valid) begin
          indep_valid_nxt = 1'b1;
        end
        if (tail_fail) begin
          fail       = 1'b1;
          fail_class = tail_fail_class;
        end else if (tail_done) begin
          done_nxt  = 1'b1;
          state_nxt = SH_IDLE;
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
    // a refused segment of any kind drops the dependent segments after it
    if (fail || i_abort) begin
      state_nxt = SH_IDLE;
    end
    if (refused_r) begin
      indep_valid_nxt = 1'b0;
    end
  end

  assign o_act_req     = act_req;
  assign o_done        = done_r;
  assign o_skip        = skip;
  assign o_drop        = drop;
  assign o_fail        = fail && state_r != SH_IDLE;
  assign o_fail_class  = fail_class;
  assign o_fail_at     = fail_at;
  assign o_fail_detail = state_r == SH_ST_WAIT ? i_rps_fail_detail :
                         state_r == SH_LT ? lt_fail_detail :
                         state_r == SH_TAIL ? tail_fail_detail : 8'd64 + 8'(state_r);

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
    .i_max_dec_minus1(i_max_dec_minus1),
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

  nv_hdr_slice_tail u_tail (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(tail_start),
    .i_entry(tail_entry),
    .i_abort(i_abort),
    .i_clear(state_r == SH_FIRST && i_rd_done),
    .i_ctx(i_ctx),
    .i_bit_pos(i_bit_pos),
    .i_slice_type(sh_type_r),
    .i_tmvp(sh_tmvp_r),
    .i_curr_count(curr_count),
    .i_hdr(head),
    .o_hdr(o_hdr),
    .o_busy(tail_busy),
    .o_done(tail_done),
    .o_fail(tail_fail),
    .o_fail_class(tail_fail_class),
    .o_fail_detail(tail_fail_detail),
    .o_col_flag(tail_col_flag),
    .o_indep_valid(tail_indep_valid),
    .o_rd_valid(tail_rd_valid),
    .o_rd_kind(tail_rd_kind),
    .o_rd_width(tail_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value),
    .o_weight_we(o_weight_we),
    .o_weight_index(o_weight_index),
    .o_weight(o_weight),
    .o_entry_we(o_entry_we),
    .o_entry_index(o_entry_index),
    .o_entry(o_entry)
  );

  always_comb begin
    head             = '0;
    head.first       = sh_first_r;
    head.no_output   = sh_no_output_r;
    head.pps_id      = sh_pps_id_r;
    head.dependent   = sh_dependent_r;
    head.addr        = sh_addr_r;
    head.slice_addr  = sh_slice_addr_r;
    head.slice_type  = sh_type_r;
    head.output_flag = sh_output_r;
    head.poc         = sh_poc_r;
    head.lt_total    = lt_total;
    head.lt_poc      = lt_poc;
    head.lt_used     = lt_used;
    head.lt_msb      = lt_msb;
    head.tmvp        = sh_tmvp_r;
    head.tid         = i_tid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SH_IDLE;
      indep_valid_r <= '0;
      loop_r <= '0;
      done_r <= '0;
    end else begin
      state_r <= state_nxt;
      indep_valid_r <= indep_valid_nxt;
      loop_r <= loop_nxt;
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
    indep_addr_r <= indep_addr_nxt;
    sh_type_r <= sh_type_nxt;
    sh_output_r <= sh_output_nxt;
    sh_poc_lsb_r <= sh_poc_lsb_nxt;
    sh_poc_r <= sh_poc_nxt;
    sh_tmvp_r <= sh_tmvp_nxt;
    pic_no_output_r <= pic_no_output_nxt;
    pic_output_r <= pic_output_nxt;
    pic_tmvp_r <= pic_tmvp_nxt;
    pic_rps_sig_r <= pic_rps_sig_nxt;
    no_output_diff_r <= no_output_diff_nxt;
    // the NAL unit header of a first segment that reads its flag as 1
    if (state_r == SH_FIRST && i_rd_done && i_rd_value[0]) begin
      pic_nal_type_r <= i_nal_type;
      pic_tid_r      <= i_tid;
    end
    sig_value_r <= i_rd_value;
    poc_order_bad_r <= poc_order_bad_nxt;
  end

  // RPS signature, folded from a registered element so that it stays off the reader's path
  assign rps_region = state_r == SH_ST_SPS || state_r == SH_ST_IDX || state_r == SH_ST_WAIT || state_r == SH_LT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_pending_r <= 1'b0;
      rps_sig_r     <= '1;
      refused_r     <= 1'b0;
    end else begin
      refused_r     <= i_refused;
      sig_pending_r <= i_rd_done && rps_region;
      if (sig_clear) begin
        rps_sig_r <= '1;
      end else if (sig_pending_r) begin
        rps_sig_r <= crc_word(rps_sig_r, sig_value_r);
      end
    end
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SH_IDLE;
  endproperty
  assert property (p_start_idle);

  // the tail runs only while this parser waits for it
  property p_tail_owned;
    @(posedge i_clk) disable iff (!i_rst_n) tail_busy |-> state_r == SH_TAIL;
  endproperty
  assert property (p_tail_owned);

  property p_activation_waited;
    @(posedge i_clk) disable iff (!i_rst_n) i_act_done |-> state_r == SH_ACT;
  endproperty
  assert property (p_activation_waited);
`endif

endmodule
