module nv_resid_step_level
  import nv_pkg::*;
  import nv_resid_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_err_seen,
  input  parse_t              i_base,
  input  logic                i_ack,
  input  logic [3:0]          i_bin_value,
  input  logic [4:0]          i_bin_count,
  input  logic [BITPOS_W-1:0] i_bin_bit_pos,
  input  logic [2:0]          i_rice_cur,
  input  logic [4:0]          i_suffix_len,
  output parse_t              o_state
);

  parse_t           n;
  logic             ack;
  logic             bin;
  logic [4:0]       total;
  logic [4:0]       need_next;
  logic [4:0]       short_suffix_len;
  logic [4:0]       rem_suffix_len;
  parse_state_e     after_level_state;
  bin_req_t         after_level_req;

  assign ack              = i_ack;
  assign bin              = i_bin_value[0];
  assign total            = i_base.prefix + i_bin_count - 5'(!bin);
  assign need_next        = highest_below(i_base.need, {1'b0, i_base.pos});
  assign short_suffix_len = 5'(i_rice_cur);
  assign rem_suffix_len   = i_suffix_len;

  // a level is complete: it commits in the next cycle while the next level's prefix is requested
  always_comb begin
    after_level_state = need_next[4] ? P_REM_PREFIX : P_REM_DRAIN;
    after_level_req   = need_next[4] ? bypass(BIN_BYPASS_UNARY, 5'd4) : '0;
  end

  always_comb begin
    n = i_base;
    case (i_base.state)
      P_REM_PREFIX: begin
        if (ack) begin
          n.prefix = total;
          n.suffix = '0;
          if (!bin && i_base.prefix == '0) begin
            // a prefix of at most three ones takes exactly cRiceParam suffix bits
            if (short_suffix_len == '0) begin
              n.commit        = 1'b1;
              n.commit_pos    = i_base.pos;
              n.commit_prefix = total;
              n.commit_suffix = '0;
              n.commit_sat    = 1'b0;
              n.pos           = need_next[3:0];
              n.prefix        = '0;
              n.req           = after_level_req;
              n.state         = after_level_state;
            end else begin
              n.left  = short_suffix_len;
              n.req   = bypass(BIN_BYPASS, at_most_four(short_suffix_len));
              n.state = P_REM_SUFFIX;
            end
          end else if (total >= 5'(PREFIX_MAX)) begin
            // No legal level has this many prefix ones, whether or not the request also read the prefix's 0.
            // The record names the 18th one, a bit per bypass bin before the request's end, and the level
            // saturates while the parse goes on.
            if (!i_err_seen) begin
              n.err_seen    = 1'b1;
              n.err_valid   = 1'b1;
              n.err_class   = ERR_SYNTAX_RANGE;
              n.err_detail  = DETAIL_LEVEL_PREFIX;
              n.err_bit_pos = i_bin_bit_pos - BITPOS_W'(i_bin_count) + BITPOS_W'(5'(PREFIX_MAX) - i_base.prefix);
            end
            n.commit        = 1'b1;
            n.commit_pos    = i_base.pos;
            n.commit_prefix = '0;
            n.commit_suffix = '0;
            n.commit_sat    = 1'b1;
            n.pos           = need_next[3:0];
            n.prefix        = '0;
            n.req           = after_level_req;
            n.state         = after_level_state;
          end else if (!bin) begin
            n.state = P_REM_SETUP;
          end else begin
            n.req = bypass(BIN_BYPASS_UNARY, 5'd4);
          end
        end
      end

      P_REM_SETUP: begin
        n.left = rem_suffix_len;
        if (rem_suffix_len == '0) begin
          n.commit        = 1'b1;
          n.commit_pos    = i_base.pos;
          n.commit_prefix = i_base.prefix;
          n.commit_suffix = '0;
          n.commit_sat    = 1'b0;
          n.pos           = need_next[3:0];
          n.prefix        = '0;
          n.req           = after_level_req;
          n.state         = after_level_state;
        end else begin
          n.req   = bypass(BIN_BYPASS, at_most_four(rem_suffix_len));
          n.state = P_REM_SUFFIX;
        end
      end

      P_REM_SUFFIX: begin
        if (ack) begin
          n.suffix = REM_SUFFIX_W'((i_base.suffix << i_bin_count) | REM_SUFFIX_W'(i_bin_value[3:0]));
          n.left   = i_base.left - i_bin_count;
          if (i_base.left > i_bin_count) begin
            n.req = bypass(BIN_BYPASS, at_most_four(i_base.left - i_bin_count));
          end else begin
            n.commit        = 1'b1;
            n.commit_pos    = i_base.pos;
            n.commit_prefix = i_base.prefix;
            n.commit_suffix = REM_SUFFIX_W'((i_base.suffix << i_bin_count) | REM_SUFFIX_W'(i_bin_value[3:0]));
            n.commit_sat    = 1'b0;
            n.pos           = need_next[3:0];
            n.prefix        = '0;
            n.req           = after_level_req;
            n.state         = after_level_state;
          end
        end
      end

      P_REM_DRAIN: begin
        n.state = P_GROUP_END;
      end

      default: begin
      end
    endcase
  end

  assign o_state = n;

`ifndef SYNTHESIS
  property p_level_needed;
    @(posedge i_clk) disable iff (!i_rst_n) (i_base.state inside {P_REM_PREFIX, P_REM_SETUP, P_REM_SUFFIX}) |-> i_base.need[i_base.pos];
  endproperty
  assert property (p_level_needed);

  property p_suffix_left;
    @(posedge i_clk) disable iff (!i_rst_n) (i_base.state == P_REM_SUFFIX) |-> i_base.left != '0;
  endproperty
  assert property (p_suffix_left);
`endif

endmodule
