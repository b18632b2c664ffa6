module nv_resid_step_flags
  import nv_pkg::*;
  import nv_resid_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_err_seen,
  input  parse_t                   i_base,
  input  logic                     i_sdh_enabled,
  // the next block, started in the cycle the header of this one is pushed
  input  logic                     i_start,
  input  tu_cmd_t                  i_cmd,
  input  logic                     i_bank,
  input  logic                     i_ts_enabled,
  input  logic                     i_ack,
  input  logic [3:0]               i_bin_value,
  input  logic [4:0]               i_bin_count,
  input  logic                     i_space,
  // sub-block bookkeeping and levels
  input  logic [5:0]               i_group_yx,
  input  logic [CTX_IDX_W-1:0]     i_csbf_ctx,
  input  logic [CTX_IDX_W-1:0]     i_sig_ctx_first,
  input  logic [CTX_IDX_W-1:0]     i_sig_ctx_next,
  input  logic [3:0]               i_sig_high,
  input  logic [3:0]               i_sig_low,
  input  logic [4:0]               i_sig_count,
  input  logic [3:0]               i_sig_next,
  input  logic [15:0]              i_sig_end_zero,
  input  logic [15:0]              i_sig_end_one,
  input  logic [3:0]               i_sig_high_zero,
  input  logic [3:0]               i_sig_high_one,
  input  logic [4:0]               i_sig_count_zero,
  input  logic [4:0]               i_sig_count_one,
  input  logic [15:0]              i_rem_need,
  input  logic [15:0][LEVEL_W-1:0] i_rem_base,
  input  logic                     i_group_range_error,
  input  logic [BITPOS_W-1:0]      i_range_bit_pos,
  output parse_t                   o_state,
  // group store and record
  output logic                     o_group_we,
  output logic                     o_rec_valid,
  output tu_rec_t                  o_rec,
  output logic [GROUP_IDX_W:0]     o_rec_groups,
  output logic                     o_done
);

  parse_t               n;
  logic                 ack;
  logic                 bin;
  logic [5:0]           group_yx;
  logic [CTX_IDX_W-1:0] csbf_ctx;
  logic [CTX_IDX_W-1:0] sig_ctx_first;
  logic [CTX_IDX_W-1:0] sig_ctx_next;
  logic [3:0]           sig_high;
  logic [4:0]           sig_count;
  logic [3:0]           sig_next;
  logic [15:0]          sig_end_zero;
  logic [15:0]          sig_end_one;
  logic [3:0]           sig_high_zero;
  logic [3:0]           sig_high_one;
  logic [4:0]           sig_count_end;
  logic [15:0]          rem_need;
  logic [15:0][LEVEL_W-1:0] rem_base;
  logic [3:0]           need_first;
  logic                 group_range_error;
  logic                 hide;
  logic [1:0]           g_after;
  logic [1:0]           gt1_set_start;
  tu_header_t           header;
  logic [GROUP_IDX_W:0] groups_out;

  assign ack               = i_ack;
  assign bin               = i_bin_value[0];
  assign group_yx          = i_group_yx;
  assign csbf_ctx          = i_csbf_ctx;
  assign sig_ctx_first     = i_sig_ctx_first;
  assign sig_ctx_next      = i_sig_ctx_next;
  assign sig_high          = i_sig_high;
  assign sig_count         = i_sig_count;
  assign sig_next          = i_sig_next;
  assign sig_end_zero      = i_sig_end_zero;
  assign sig_end_one       = i_sig_end_one;
  assign sig_high_zero     = i_sig_high_zero;
  assign sig_high_one      = i_sig_high_one;
  assign sig_count_end     = bin ? i_sig_count_one : i_sig_count_zero;
  assign rem_need          = i_rem_need;
  assign rem_base          = i_rem_base;
  assign need_first        = highest_index(i_rem_need, 5'd16);
  assign group_range_error = i_group_range_error;

  // sign hiding, the greater-1 context set and its next context
  assign hide          = i_sdh_enabled && !i_base.cmd.transquant_bypass && (i_sig_high - i_sig_low > 4'd3);
  assign g_after       = (i_base.c1 == '0 || bin) ? 2'd0 : (i_base.c1 == 2'd3 ? 2'd3 : i_base.c1 + 2'd1);
  assign gt1_set_start = ((i_base.sb == '0 || i_base.chroma) ? 2'd0 : 2'd2) + 2'(i_base.c1 == '0);

  // the header that replaces the one received, counting a group stored in the same cycle
  assign groups_out = i_base.groups + (GROUP_IDX_W+1)'(i_base.state == P_GROUP_END);

  always_comb begin
    header.cmd            = i_base.cmd;
    header.transform_skip = i_base.ts;
    header.num_groups     = groups_out > 7'd31 ? 5'd31 : 5'(groups_out);
  end

  always_comb begin
    n           = i_base;
    o_group_we  = 1'b0;
    o_rec_valid = 1'b0;
    o_rec       = '0;
    o_done      = 1'b0;
    case (i_base.state)
      P_SB_START: begin
        n.sig      = '0;
        n.gt1      = '0;
        n.g1_found = 1'b0;
        n.gt2      = 1'b0;
        n.infer_dc = 1'b0;
        if (i_base.sb != '0) begin
          n.req   = regular(csbf_ctx);
          n.state = P_CSBF;
        end else begin
          n.csbf[group_yx] = 1'b1;
          n.n     = 4'd15;
          n.req   = regular(sig_ctx_first);
          n.state = P_SIG;
        end
      end

      P_CSBF: begin
        if (ack) begin
          n.csbf[group_yx] = bin;
          if (bin) begin
            n.infer_dc = 1'b1;
            n.n        = 4'd15;
            n.req      = regular(sig_ctx_first);
            n.state    = P_SIG;
          end else if (i_base.sb == '0) begin
            n.state = P_TU_END;
          end else begin
            n.sb    = i_base.sb - 6'd1;
            n.state = P_SB_START;
          end
        end
      end

      P_SIG: begin
        if (ack) begin
          n.sig[i_base.n] = bin;
          n.infer_dc = i_base.infer_dc && !bin;
          if (i_base.n == '0 || (i_base.n == 4'd1 && i_base.infer_dc && !bin)) begin
            n.sig = bin ? sig_end_one : sig_end_zero;
            if (sig_count_end == '0) begin
              n.state = P_GT1_START;
            end else begin
              n.ctx_set  = gt1_set_start;
              n.c1       = 2'd1;
              n.pos      = bin ? sig_high_one : sig_high_zero;
              n.gt1_left = sig_count_end > 5'(GT1_MAX) ? 4'(GT1_MAX) : 4'(sig_count_end);
              n.req      = regular(gt1_ctx(i_base.chroma, gt1_set_start, 2'd1));
              n.state    = P_GT1;
            end
          end else begin
            n.n   = i_base.n - 4'd1;
            n.req = regular(sig_ctx_next);
          end
        end
      end

      P_GT1_START: begin
        if (sig_count == '0) begin
          if (i_base.sb == '0) begin
            n.state = P_TU_END;
          end else begin
            n.sb    = i_base.sb - 6'd1;
            n.state = P_SB_START;
          end
        end else begin
          n.ctx_set  = ((i_base.sb == '0 || i_base.chroma) ? 2'd0 : 2'd2) + 2'(i_base.c1 == '0);
          n.c1       = 2'd1;
          n.pos      = sig_high;
          n.gt1_left = sig_count > 5'(GT1_MAX) ? 4'(GT1_MAX) : 4'(sig_count);
          n.req      = regular(gt1_ctx(i_base.chroma, ((i_base.sb == '0 || i_base.chroma) ? 2'd0 : 2'd2) + 2'(i_base.c1 == '0), 2'd1));
          n.state    = P_GT1;
        end
      end

      P_GT1: begin
        if (ack) begin
          n.gt1[i_base.pos] = bin;
          n.c1         = g_after;
          n.gt1_left   = i_base.gt1_left - 4'd1;
          if (bin && !i_base.g1_found) begin
            n.g1_found = 1'b1;
            n.g1_pos   = i_base.pos;
          end
          if (i_base.gt1_left > 4'd1) begin
            n.pos = sig_next;
            n.req = regular(gt1_ctx(i_base.chroma, i_base.ctx_set, g_after));
          end else if (bin || i_base.g1_found) begin
            n.req   = regular(CTX_IDX_W'(CTX_GREATER2) + CTX_IDX_W'({i_base.chroma, i_base.ctx_set}));
            n.state = P_GT2;
          end else begin
            n.hidden    = hide;
            n.signs     = '0;
            n.sign_left = sig_count - 5'(hide);
            n.req       = bypass(BIN_BYPASS, at_most_four(sig_count - 5'(hide)));
            n.state     = P_SIGN;
          end
        end
      end

      // the sign flags follow straight on, one request per four of them

      P_GT2: begin
        if (ack) begin
          n.gt2 = bin;
          n.hidden    = hide;
          n.signs     = '0;
          n.sign_left = sig_count - 5'(hide);
          n.req       = bypass(BIN_BYPASS, at_most_four(sig_count - 5'(hide)));
          n.state     = P_SIGN;
        end
      end

      P_SIGN: begin
        if (ack) begin
          n.signs     = 16'((i_base.signs << i_bin_count) | 16'(i_bin_value[3:0]));
          n.sign_left = i_base.sign_left - i_bin_count;
          if (i_base.sign_left > i_bin_count) begin
            n.req = bypass(BIN_BYPASS, at_most_four(i_base.sign_left - i_bin_count));
          end else begin
            // base levels and the levels that carry coeff_abs_level_remaining are known from registers
            n.abs  = rem_base;
            n.need = rem_need;
            n.rice = '0;
            if (rem_need == '0) begin
              n.state = P_GROUP_END;
            end else begin
              n.pos    = need_first;
              n.prefix = '0;
              n.req    = bypass(BIN_BYPASS_UNARY, 5'd4);
              n.state  = P_REM_PREFIX;
            end
          end
        end
      end

      P_GROUP_END: begin
        o_group_we = 1'b1;
        n.groups = i_base.groups + 1'b1;
        if (group_range_error && !i_err_seen) begin
          n.err_seen    = 1'b1;
          n.err_valid   = 1'b1;
          n.err_class   = ERR_SYNTAX_RANGE;
          n.err_detail  = DETAIL_LEVEL_RANGE;
          n.err_bit_pos = i_range_bit_pos;
        end
        if (i_base.sb == '0 && i_space) begin
          o_rec_valid     = 1'b1;
          o_rec.kind      = K_DATA;
          o_rec.beat_kind = TU_HEADER;
          o_rec.payload   = TU_PAYLOAD_W'(header);
          o_done          = 1'b1;
          n.state       = P_IDLE;
          if (i_start) begin
            n = block_start(n, i_cmd, i_bank, i_ts_enabled);
          end
        end else if (i_base.sb == '0) begin
          n.state = P_TU_END;
        end else begin
          n.sb    = i_base.sb - 6'd1;
          n.state = P_SB_START;
        end
      end

      P_TU_END: begin
        if (i_space) begin
          o_rec_valid     = 1'b1;
          o_rec.kind      = K_DATA;
          o_rec.beat_kind = TU_HEADER;
          o_rec.payload   = TU_PAYLOAD_W'(header);
          o_done          = 1'b1;
          n.state       = P_IDLE;
          if (i_start) begin
            n = block_start(n, i_cmd, i_bank, i_ts_enabled);
          end
        end
      end

      default: begin
      end
    endcase
  end

  assign o_state      = n;
  assign o_rec_groups = groups_out;

`ifndef SYNTHESIS
  property p_greater1_budget;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_base.state == P_GT1) |-> (i_base.gt1_left != '0 && i_base.gt1_left <= 4'(GT1_MAX) && i_base.sig[i_base.pos]);
  endproperty
  assert property (p_greater1_budget);

  property p_signs_left;
    @(posedge i_clk) disable iff (!i_rst_n) (i_base.state == P_SIGN) |-> (i_base.sign_left != '0 && i_base.sign_left <= 5'd16);
  endproperty
  assert property (p_signs_left);
`endif

endmodule
