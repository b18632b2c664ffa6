module nv_hdr_slice_tail
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // from nv_hdr_slice: where to begin, and what the first part of the header decided
  input  logic                     i_start,
  input  logic [1:0]               i_entry,
  input  logic                     i_abort,
  input  logic                     i_clear,
  /* verilator lint_off UNUSEDSIGNAL */
  input  slice_ctx_t               i_ctx,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [2:0]               i_bit_pos,
  input  slice_type_e              i_slice_type,
  input  logic                     i_tmvp,
  input  logic [4:0]               i_curr_count,
  input  slice_hdr_t               i_hdr,
  output slice_hdr_t               o_hdr,
  output logic                     o_busy,
  output logic                     o_done,
  output logic                     o_fail,
  output err_class_e               o_fail_class,
  output logic [7:0]               o_fail_detail,
  output logic                     o_indep_valid,
  output logic                     o_col_flag,
  // field reader
  output logic                     o_rd_valid,
  output rd_kind_e                 o_rd_kind,
  output logic [5:0]               o_rd_width,
  input  logic                     i_rd_done,
  input  logic [31:0]              i_rd_value,
  // weights and entry points
  output logic                     o_weight_we,
  output logic [4:0]               o_weight_index,
  output weight_t                  o_weight,
  output logic                     o_entry_we,
  output logic [8:0]               o_entry_index,
  output logic [31:0]              o_entry
);

  // codes as in nv_hdr_slice, whose error details they make
  typedef enum logic [6:0] {
    SH_IDLE          = 7'd0,
    SH_NUM_ENTRY     = 7'd7,
    SH_EXT_LEN       = 7'd8,
    SH_ALIGN1        = 7'd9,
    SH_SAO_LUMA      = 7'd18,
    SH_LISTS         = 7'd21,
    SH_QP            = 7'd22,
    SH_SAO_CHROMA    = 7'd23,
    SH_WT_LUMA_DENOM = 7'd31,
    SH_PWT           = 7'd32,
    SH_MERGE         = 7'd34,
    SH_CB            = 7'd35,
    SH_DBK_OVERRIDE  = 7'd36,
    SH_LF_ACROSS     = 7'd37,
    SH_CR            = 7'd38,
    SH_DBK_DISABLE   = 7'd39,
    SH_BETA          = 7'd40,
    SH_TC            = 7'd41,
    SH_ENTRY         = 7'd42,
    SH_EXT_SKIP      = 7'd43,
    SH_ALIGN0        = 7'd44
  } tail_state_e;

  tail_state_e             state_r;
  tail_state_e             state_nxt;

  logic                    sh_sao_luma_r;
  logic                    sh_sao_luma_nxt;
  logic                    sh_sao_chroma_r;
  logic                    sh_sao_chroma_nxt;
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
  logic [8:0]              loop_r;
  logic [8:0]              loop_nxt;
  logic [4:0]              num_curr_r;
  logic [4:0]              num_curr_nxt;

  logic                    fail;
  err_class_e              fail_class;
  logic                    done_nxt;
  logic                    indep_valid_nxt;
  logic signed [7:0]       qp_bd_offset;
  slice_lists_t            lists;
  logic                    lists_start;
  logic                    lists_done;
  logic                    lists_fail;
  logic [7:0]              lists_fail_detail;
  logic                    lists_rd_valid;
  rd_kind_e                lists_rd_kind;
  logic [5:0]              lists_rd_width;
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
  logic                    pwt_start;
  logic                    pwt_done;
  logic                    pwt_fail;
  logic [7:0]              pwt_fail_detail;
  logic [2:0]              pwt_luma_denom;
  logic [2:0]              pwt_chroma_denom;
  logic                    pwt_rd_valid;
  rd_kind_e                pwt_rd_kind;
  logic [5:0]              pwt_rd_width;

  assign qp_bd_offset = 8'(6 * (32'(i_ctx.bit_depth_luma) - 8));

  always_comb begin
    state_nxt           = state_r;
    sh_sao_luma_nxt     = sh_sao_luma_r;
    sh_sao_chroma_nxt   = sh_sao_chroma_r;
    sh_luma_denom_nxt   = sh_luma_denom_r;
    sh_chroma_denom_nxt = sh_chroma_denom_r;
    sh_weights_nxt      = sh_weights_r;
    sh_merge_nxt        = sh_merge_r;
    sh_qp_nxt           = sh_qp_r;
    sh_cb_nxt           = sh_cb_r;
    sh_cr_nxt           = sh_cr_r;
    sh_dbk_override_nxt = sh_dbk_override_r;
    sh_dbk_disabled_nxt = sh_dbk_disabled_r;
    sh_beta_nxt         = sh_beta_r;
    sh_tc_nxt           = sh_tc_r;
    sh_lf_across_nxt    = sh_lf_across_r;
    loop_nxt            = loop_r;
    num_curr_nxt        = num_curr_r;
    done_nxt            = 1'b0;
    indep_valid_nxt     = 1'b0;
    fail                = 1'b0;
    fail_class          = ERR_SYNTAX_RANGE;
    o_rd_valid          = 1'b0;
    o_rd_kind           = RD_U;
    o_rd_width          = 6'd1;
    pwt_start           = 1'b0;
    entry_start         = 1'b0;
    lists_start         = 1'b0;

    case (state_r)
      SH_IDLE: begin
        if (i_start) begin
          case (i_entry)
            2'd0:    state_nxt = SH_SAO_LUMA;
            2'd1:    state_nxt = SH_NUM_ENTRY;
            2'd2:    state_nxt = SH_EXT_LEN;
            default: state_nxt = SH_ALIGN1;
          endcase
        end
      end

      SH_SAO_LUMA: begin
        num_curr_nxt        = i_curr_count;
        sh_sao_luma_nxt     = 1'b0;
        sh_sao_chroma_nxt   = 1'b0;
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
          lists_start = i_slice_type != SLICE_I;
          state_nxt   = i_slice_type != SLICE_I ? SH_LISTS : SH_QP;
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
          lists_start       = i_slice_type != SLICE_I;
          state_nxt         = i_slice_type != SLICE_I ? SH_LISTS : SH_QP;
        end
      end
      // reference counts, list modification and collocated picture in their own parser
      SH_LISTS: begin
        o_rd_valid = lists_rd_valid;
        o_rd_kind  = lists_rd_kind;
        o_rd_width = lists_rd_width;
        if (lists_fail) begin
          fail = 1'b1;
        end else if (lists_done) begin
          state_nxt = SH_WT_LUMA_DENOM;
        end
      end

      // pred_weight_table( ) in its own parser
      SH_WT_LUMA_DENOM: begin
        if (!((i_ctx.weighted_pred && i_slice_type == SLICE_P) || (i_ctx.weighted_bipred && i_slice_type == SLICE_B))) begin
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
      // slice_segment_header_extension_data_byte, one byte a read
      SH_EXT_SKIP: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_SKIP;
        o_rd_width = 6'd8;
        if (i_rd_done) begin
          loop_nxt  = loop_r - 9'd1;
          state_nxt = loop_r == 9'd1 ? SH_ALIGN1 : SH_EXT_SKIP;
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
          // one bit a cycle, so that a fault is placed at the failing bit
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            fail = i_rd_value[0];
          end
        end
      end

      default: begin
        state_nxt = SH_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = SH_IDLE;
    end
  end

  assign o_busy        = state_r != SH_IDLE;
  assign o_done        = done_nxt;
  assign o_fail        = fail && state_r != SH_IDLE;
  assign o_fail_class  = fail_class;
  assign o_fail_detail = state_r == SH_LISTS ? lists_fail_detail :
                         state_r == SH_PWT ? pwt_fail_detail :
                         state_r == SH_ENTRY ? entry_fail_detail : 8'd64 + 8'(state_r);
  assign o_indep_valid = indep_valid_nxt;

  nv_hdr_lists u_lists (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_init(state_r == SH_SAO_LUMA),
    .i_start(lists_start),
    .i_abort(i_abort),
    .i_ctx(i_ctx),
    .i_slice_type(i_slice_type),
    .i_tmvp(i_tmvp),
    .i_num_curr(num_curr_r),
    .o_lists(lists),
    .o_done(lists_done),
    .o_fail(lists_fail),
    .o_fail_detail(lists_fail_detail),
    .o_col_flag(o_col_flag),
    .o_rd_valid(lists_rd_valid),
    .o_rd_kind(lists_rd_kind),
    .o_rd_width(lists_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value)
  );

  nv_hdr_entry u_entry (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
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

  nv_hdr_pwt u_pwt (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(pwt_start),
    .i_abort(i_abort),
    .i_b_slice(i_slice_type == SLICE_B),
    .i_num_l0(lists.num_l0),
    .i_num_l1(lists.num_l1),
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
    o_hdr              = i_hdr;
    o_hdr.sao_luma     = sh_sao_luma_r;
    o_hdr.sao_chroma   = sh_sao_chroma_r;
    o_hdr.lists        = lists;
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
      loop_r  <= '0;
    end else begin
      state_r <= state_nxt;
      loop_r  <= loop_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sh_sao_luma_r <= sh_sao_luma_nxt;
    sh_sao_chroma_r <= sh_sao_chroma_nxt;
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

  // one sub-parser owns the reader at a time
  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0({lists_rd_valid, pwt_rd_valid, entry_rd_valid});
  endproperty
  assert property (p_one_reader);

  property p_done_from_alignment;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> state_r == SH_ALIGN0;
  endproperty
  assert property (p_done_from_alignment);

  // the list parser runs only while this parser waits for it
  property p_lists_owned;
    @(posedge i_clk) disable iff (!i_rst_n) (lists_rd_valid || lists_done) |-> state_r == SH_LISTS;
  endproperty
  assert property (p_lists_owned);
`endif

endmodule
