module nv_resid_step_head
  import nv_pkg::*;
  import nv_resid_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_err_seen,
  input  logic [BITPOS_W-1:0]  i_bit_pos,
  input  parse_t               i_base,
  input  logic                 i_start,
  input  tu_cmd_t              i_cmd,
  input  logic                 i_bank,
  input  logic                 i_ts_enabled,
  input  logic                 i_ack,
  input  logic [2:0]           i_bin_value,
  input  logic                 i_last_outside,
  input  logic [5:0]           i_locate_sb,
  input  logic [3:0]           i_locate_pos,
  input  logic [5:0]           i_locate_yx,
  input  logic [CTX_IDX_W-1:0] i_locate_sig_ctx,
  output parse_t               o_state
);

  parse_t     n;
  logic       ack;
  logic       bin;
  logic [2:0] log2_size;
  logic [3:0] last_cmax;
  logic [3:0] prefix_y_now;

  assign ack          = i_ack;
  assign bin          = i_bin_value[0];
  assign log2_size    = block_log2(i_base.cmd.log2_size);
  assign last_cmax    = 4'({log2_size, 1'b0} - 4'd1);
  assign prefix_y_now = i_base.bin_idx + 4'(bin);

  always_comb begin
    n = i_base;
    case (i_base.state)
      P_IDLE: begin
        if (i_start) begin
          n = block_start(i_base, i_cmd, i_bank, i_ts_enabled);
        end
      end

      P_TS: begin
        if (ack) begin
          n.ts    = bin;
          n.req   = regular(CTX_IDX_W'(CTX_LAST_X_PREFIX) + CTX_IDX_W'(last_ctx_inc(log2_size, i_base.chroma, 4'd0)));
          n.state = P_LAST_X;
        end
      end

      P_LAST_X: begin
        if (ack) begin
          if (bin && i_base.bin_idx + 4'd1 < last_cmax) begin
            n.bin_idx = i_base.bin_idx + 4'd1;
            n.req = regular(CTX_IDX_W'(CTX_LAST_X_PREFIX) +
                              CTX_IDX_W'(last_ctx_inc(log2_size, i_base.chroma, i_base.bin_idx + 4'd1)));
          end else begin
            n.prefix_x = i_base.bin_idx + 4'(bin);
            n.bin_idx  = '0;
            n.req      = regular(CTX_IDX_W'(CTX_LAST_Y_PREFIX) + CTX_IDX_W'(last_ctx_inc(log2_size, i_base.chroma, 4'd0)));
            n.state    = P_LAST_Y;
          end
        end
      end

      P_LAST_Y: begin
        if (ack) begin
          if (bin && i_base.bin_idx + 4'd1 < last_cmax) begin
            n.bin_idx = i_base.bin_idx + 4'd1;
            n.req = regular(CTX_IDX_W'(CTX_LAST_Y_PREFIX) +
                              CTX_IDX_W'(last_ctx_inc(log2_size, i_base.chroma, i_base.bin_idx + 4'd1)));
          end else begin
            n.prefix_y = prefix_y_now;
            n.suffix_x = '0;
            n.suffix_y = '0;
            if (i_base.prefix_x > 4'd3) begin
              n.req   = bypass(BIN_BYPASS, 5'(i_base.prefix_x[3:1]) - 5'd1);
              n.state = P_SUFFIX_X;
            end else if (prefix_y_now > 4'd3) begin
              n.req   = bypass(BIN_BYPASS, 5'(prefix_y_now[3:1]) - 5'd1);
              n.state = P_SUFFIX_Y;
            end else begin
              n.state = P_LOCATE;
            end
          end
        end
      end

      P_SUFFIX_X: begin
        if (ack) begin
          n.suffix_x = i_bin_value[2:0];
          if (i_base.prefix_y > 4'd3) begin
            n.req   = bypass(BIN_BYPASS, 5'(i_base.prefix_y[3:1]) - 5'd1);
            n.state = P_SUFFIX_Y;
          end else begin
            n.state = P_LOCATE;
          end
        end
      end

      P_SUFFIX_Y: begin
        if (ack) begin
          n.suffix_y = i_bin_value[2:0];
          n.state    = P_LOCATE;
        end
      end

      // the last group starts in the same cycle: its flag is inferred and its last position is significant

      P_LOCATE: begin
        if (i_last_outside && !i_err_seen) begin
          n.err_seen    = 1'b1;
          n.err_valid   = 1'b1;
          n.err_class   = ERR_SYNTAX_RANGE;
          n.err_detail  = DETAIL_LAST_POSITION;
          n.err_bit_pos = i_bit_pos;
        end
        n.sb       = i_locate_sb;
        n.sig      = 16'(1) << i_locate_pos;
        n.gt1      = '0;
        n.g1_found = 1'b0;
        n.gt2      = 1'b0;
        n.infer_dc = 1'b0;
        n.csbf[i_locate_yx] = 1'b1;
        if (i_locate_pos == '0) begin
          n.ctx_set  = i_base.chroma || i_locate_sb == '0 ? 2'd0 : 2'd2;
          n.c1       = 2'd1;
          n.pos      = '0;
          n.gt1_left = 4'd1;
          n.req      = regular(gt1_ctx(i_base.chroma, i_base.chroma || i_locate_sb == '0 ? 2'd0 : 2'd2, 2'd1));
          n.state    = P_GT1;
        end else begin
          n.n     = i_locate_pos - 4'd1;
          n.req   = regular(i_locate_sig_ctx);
          n.state = P_SIG;
        end
      end

      default: begin
      end
    endcase
  end

  assign o_state = n;

`ifndef SYNTHESIS
  property p_prefix_within_cmax;
    @(posedge i_clk) disable iff (!i_rst_n) (i_base.state inside {P_LAST_X, P_LAST_Y}) |-> i_base.bin_idx < last_cmax;
  endproperty
  assert property (p_prefix_within_cmax);

  property p_suffix_needs_prefix;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_base.state inside {P_SUFFIX_X, P_SUFFIX_Y}) |-> (i_base.state == P_SUFFIX_X ? i_base.prefix_x : i_base.prefix_y) > 4'd3;
  endproperty
  assert property (p_suffix_needs_prefix);
`endif

endmodule
