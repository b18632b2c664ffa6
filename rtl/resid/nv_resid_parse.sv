module nv_resid_parse
  import nv_pkg::*;
  import nv_resid_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  // command from the input queue
  input  logic                  i_start,
  input  tu_cmd_t               i_cmd,
  input  logic                  i_bank,
  output logic                  o_idle,
  output logic                  o_bins_done,
  output logic                  o_done,
  // picture parameters
  input  logic                  i_ts_enabled,
  input  logic                  i_sdh_enabled,
  // bin interface
  output bin_req_t              o_bin_req,
  input  logic                  i_bin_ack,
  input  logic [3:0]            i_bin_value,
  input  logic [4:0]            i_bin_count,
  input  logic                  i_bin_error,
  input  logic [BITPOS_W-1:0]   i_bin_bit_pos,
  // coefficient groups
  output logic                  o_group_we,
  output logic [GROUP_IDX_W:0]  o_group_addr,
  output group_t                o_group,
  // records to the output queue
  input  logic                  i_space,
  output logic                  o_rec_valid,
  output tu_rec_t               o_rec,
  output logic [GROUP_IDX_W:0]  o_rec_groups,
  output logic                  o_rec_bank,
  // syntax errors
  output logic                  o_err_valid,
  output err_class_e            o_err_class,
  output logic [7:0]            o_err_detail,
  output logic [BITPOS_W-1:0]   o_err_bit_pos
);

  typedef enum logic [4:0] {
    P_IDLE,
    P_TS,
    P_LAST_X,
    P_LAST_Y,
    P_SUFFIX_X,
    P_SUFFIX_Y,
    P_LOCATE,
    P_SB_START,
    P_CSBF,
    P_SIG,
    P_GT1_START,
    P_GT1,
    P_GT2,
    P_SIGN,
    P_REM_PREFIX,
    P_REM_SETUP,
    P_REM_SUFFIX,
    P_REM_DRAIN,
    P_GROUP_END,
    P_TU_END
  } state_e;

  localparam int unsigned SUFFIX_W = 20;

  // state
  state_e                 state_r;
  state_e                 state_nxt;
  bin_req_t               req_r;
  bin_req_t               req_nxt;
  tu_cmd_t                cmd_r;
  tu_cmd_t                cmd_nxt;
  logic                   bank_r;
  logic                   bank_nxt;
  logic                   chroma_r;
  logic                   chroma_nxt;
  scan_e                  scan_r;
  scan_e                  scan_nxt;
  logic                   ts_r;
  logic                   ts_nxt;
  logic [3:0]             bin_idx_r;
  logic [3:0]             bin_idx_nxt;
  logic [3:0]             prefix_x_r;
  logic [3:0]             prefix_x_nxt;
  logic [3:0]             prefix_y_r;
  logic [3:0]             prefix_y_nxt;
  logic [2:0]             suffix_x_r;
  logic [2:0]             suffix_x_nxt;
  logic [2:0]             suffix_y_r;
  logic [2:0]             suffix_y_nxt;
  logic [5:0]             sb_r;
  logic [5:0]             sb_nxt;
  logic [63:0]            csbf_r;
  logic [63:0]            csbf_nxt;
  logic [3:0]             n_r;
  logic [3:0]             n_nxt;
  logic [15:0]            sig_r;
  logic [15:0]            sig_nxt;
  logic                   infer_dc_r;
  logic                   infer_dc_nxt;
  logic [1:0]             c1_r;
  logic [1:0]             c1_nxt;
  logic [1:0]             ctx_set_r;
  logic [1:0]             ctx_set_nxt;
  logic [3:0]             gt1_left_r;
  logic [3:0]             gt1_left_nxt;
  logic [3:0]             pos_r;
  logic [3:0]             pos_nxt;
  logic [15:0]            gt1_r;
  logic [15:0]            gt1_nxt;
  logic                   g1_found_r;
  logic                   g1_found_nxt;
  logic [3:0]             g1_pos_r;
  logic [3:0]             g1_pos_nxt;
  logic                   gt2_r;
  logic                   gt2_nxt;
  logic                   hidden_r;
  logic                   hidden_nxt;
  logic [15:0]            signs_r;
  logic [15:0]            signs_nxt;
  logic [4:0]             sign_left_r;
  logic [4:0]             sign_left_nxt;
  logic [15:0]            need_r;
  logic [15:0]            need_nxt;
  logic [15:0][LEVEL_W-1:0] abs_r;
  logic [15:0][LEVEL_W-1:0] abs_nxt;
  logic [2:0]             rice_r;
  logic [2:0]             rice_nxt;
  logic [4:0]             prefix_r;
  logic [4:0]             prefix_nxt;
  logic [SUFFIX_W-1:0]    suffix_r;
  logic [SUFFIX_W-1:0]    suffix_nxt;
  logic [4:0]             left_r;
  logic [4:0]             left_nxt;
  logic                   commit_r;
  logic                   commit_nxt;
  logic [3:0]             commit_pos_r;
  logic [3:0]             commit_pos_nxt;
  logic [4:0]             commit_prefix_r;
  logic [4:0]             commit_prefix_nxt;
  logic [SUFFIX_W-1:0]    commit_suffix_r;
  logic [SUFFIX_W-1:0]    commit_suffix_nxt;
  logic                   commit_sat_r;
  logic                   commit_sat_nxt;
  logic [GROUP_IDX_W:0]   groups_r;
  logic [GROUP_IDX_W:0]   groups_nxt;
  logic                   err_seen_r;
  logic                   err_seen_nxt;
  logic                   bins_done_r;
  logic                   bins_done_nxt;
  logic                   err_valid_r;
  logic                   err_valid_nxt;
  logic [7:0]             err_detail_r;
  logic [7:0]             err_detail_nxt;
  err_class_e             err_class_r;
  err_class_e             err_class_nxt;
  logic [BITPOS_W-1:0]    bit_pos_r;
  logic [BITPOS_W-1:0]    bit_pos_nxt;
  logic [BITPOS_W-1:0]    err_bit_pos_r;
  logic [BITPOS_W-1:0]    err_bit_pos_nxt;

  // bin response
  logic ack;
  logic bin;

  assign ack = req_r.valid && i_bin_ack;
  assign bin = i_bin_value[0];

  // block geometry
  logic [2:0] log2_size;
  logic [3:0] last_cmax;

  assign log2_size = cmd_r.log2_size < 3'd2 ? 3'd2 : (cmd_r.log2_size > 3'd5 ? 3'd5 : cmd_r.log2_size);
  assign last_cmax = 4'({log2_size, 1'b0} - 4'd1);

  // context indices
  function automatic logic [CTX_IDX_W-1:0] gt1_ctx(input logic [1:0] set, input logic [1:0] g);
    return CTX_IDX_W'(CTX_GREATER1) + (chroma_r ? CTX_IDX_W'(16) : '0) + CTX_IDX_W'({set, g});
  endfunction

  function automatic bin_req_t regular(input logic [CTX_IDX_W-1:0] ctx);
    bin_req_t r;
    r       = '0;
    r.valid = 1'b1;
    r.op    = BIN_REGULAR;
    r.ctx   = ctx;
    r.count = 5'd1;
    return r;
  endfunction

  function automatic bin_req_t bypass(input bin_op_e op, input logic [4:0] count);
    bin_req_t r;
    r       = '0;
    r.valid = 1'b1;
    r.op    = op;
    r.count = count;
    return r;
  endfunction

  function automatic logic [4:0] at_most_four(input logic [4:0] count);
    return count > 5'd4 ? 5'd4 : count;
  endfunction

  // last position and the group that holds it
  logic                 last_outside;
  logic [5:0]           locate_sb;
  logic [3:0]           locate_pos;
  logic [5:0]           locate_yx;
  logic [CTX_IDX_W-1:0] locate_sig_ctx;

  nv_resid_last u_last (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_used(state_r == P_LOCATE),
    .i_log2_size(log2_size),
    .i_chroma(chroma_r),
    .i_scan(scan_r),
    .i_prefix_x(prefix_x_r),
    .i_prefix_y(prefix_y_r),
    .i_suffix_x(suffix_x_r),
    .i_suffix_y(suffix_y_r),
    .o_outside(last_outside),
    .o_sb(locate_sb),
    .o_pos(locate_pos),
    .o_yx(locate_yx),
    .o_sig_ctx(locate_sig_ctx)
  );

  // scan pattern of 7.4.9.11
  scan_e cmd_scan;

  always_comb begin
    cmd_scan = SCAN_DIAG;
    if (i_cmd.intra && (i_cmd.log2_size == 3'd2 || (i_cmd.log2_size == 3'd3 && i_cmd.comp == COMP_Y))) begin
      if (i_cmd.intra_mode >= 6'd6 && i_cmd.intra_mode <= 6'd14) begin
        cmd_scan = SCAN_VERT;
      end else if (i_cmd.intra_mode >= 6'd22 && i_cmd.intra_mode <= 6'd30) begin
        cmd_scan = SCAN_HORIZ;
      end
    end
  end

  // geometry of the block that starts
  logic [2:0] start_log2;
  logic       start_chroma;

  assign start_log2   = i_cmd.log2_size < 3'd2 ? 3'd2 : (i_cmd.log2_size > 3'd5 ? 3'd5 : i_cmd.log2_size);
  assign start_chroma = i_cmd.comp != COMP_Y;

  // geometry, contexts and significance of the sub-block
  logic [5:0]           group_yx;
  logic [CTX_IDX_W-1:0] csbf_ctx;
  logic [CTX_IDX_W-1:0] sig_ctx_first;
  logic [CTX_IDX_W-1:0] sig_ctx_next;
  logic [3:0]           sig_high;
  logic [3:0]           sig_low;
  logic [4:0]           sig_count;
  logic [3:0]           sig_next;
  logic [15:0]          sig_end_zero;
  logic [15:0]          sig_end_one;
  logic [3:0]           sig_high_zero;
  logic [3:0]           sig_high_one;
  logic [4:0]           sig_count_zero;
  logic [4:0]           sig_count_one;

  nv_resid_group u_group (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_used(state_r inside {P_SB_START, P_CSBF, P_SIG, P_GT1_START, P_GT1, P_GT2, P_SIGN, P_GROUP_END}),
    .i_log2_size(log2_size),
    .i_chroma(chroma_r),
    .i_scan(scan_r),
    .i_sb(sb_r),
    .i_csbf(csbf_r),
    .i_sig(sig_r),
    .i_n(n_r),
    .i_infer_dc(infer_dc_r),
    .i_pos(pos_r),
    .o_yx(group_yx),
    .o_csbf_ctx(csbf_ctx),
    .o_sig_ctx_first(sig_ctx_first),
    .o_sig_ctx_next(sig_ctx_next),
    .o_sig_high(sig_high),
    .o_sig_low(sig_low),
    .o_sig_count(sig_count),
    .o_sig_next(sig_next),
    .o_end_zero(sig_end_zero),
    .o_end_one(sig_end_one),
    .o_end_high_zero(sig_high_zero),
    .o_end_high_one(sig_high_one),
    .o_end_count_zero(sig_count_zero),
    .o_end_count_one(sig_count_one)
  );

  // levels still to be read
  logic [4:0] need_next;
  logic [3:0] need_first;

  assign need_next = highest_below(need_r, {1'b0, pos_r});

  // levels, Rice parameter and the signed group
  logic [15:0]               rem_need;
  logic [15:0][LEVEL_W-1:0]  rem_base;
  logic [LEVEL_W-1:0]        rem_level_sat;
  logic [2:0]                rice_commit;
  logic [2:0]                rice_cur;
  logic [4:0]                rem_suffix_len;
  logic [4:0]                short_suffix_len;
  group_t                    group;
  logic                      group_range_error;

  nv_resid_level #(
    .SUFFIX_W(SUFFIX_W)
  ) u_level (
    .i_scan(scan_r),
    .i_group_x(group_yx[2:0]),
    .i_group_y(group_yx[5:3]),
    .i_sig(sig_r),
    .i_gt1(gt1_r),
    .i_g1_found(g1_found_r),
    .i_g1_pos(g1_pos_r),
    .i_gt2(gt2_r),
    .i_hidden(hidden_r),
    .i_signs(signs_r),
    .i_abs(abs_r),
    .i_commit(commit_r),
    .i_commit_pos(commit_pos_r),
    .i_commit_prefix(commit_prefix_r),
    .i_commit_suffix(commit_suffix_r),
    .i_commit_sat(commit_sat_r),
    .i_rice(rice_r),
    .i_prefix(prefix_r),
    .o_rem_need(rem_need),
    .o_rem_base(rem_base),
    .o_level(rem_level_sat),
    .o_rice_commit(rice_commit),
    .o_rice_cur(rice_cur),
    .o_suffix_len(rem_suffix_len),
    .o_group(group),
    .o_range_error(group_range_error)
  );

  assign need_first       = highest_index(rem_need, 5'd16);
  assign short_suffix_len = 5'(rice_cur);

  // the header that replaces the one received, counting a group stored in the same cycle
  tu_header_t           header;
  logic [GROUP_IDX_W:0] groups_out;

  assign groups_out = groups_r + (GROUP_IDX_W+1)'(state_r == P_GROUP_END);

  always_comb begin
    header.cmd            = cmd_r;
    header.transform_skip = ts_r;
    header.num_groups     = groups_out > 7'd31 ? 5'd31 : 5'(groups_out);
  end

  // the greater-1 flags start after the last significance flag
  logic [4:0] sig_count_end;
  logic [1:0] gt1_set_start;

  assign sig_count_end = bin ? sig_count_one : sig_count_zero;
  assign gt1_set_start = ((sb_r == '0 || chroma_r) ? 2'd0 : 2'd2) + 2'(c1_r == '0);

  // values the parse steps derive from the current bin
  logic       hide;
  logic [1:0] g_after;
  logic [4:0] total;

  assign hide    = i_sdh_enabled && !cmd_r.transquant_bypass && (sig_high - sig_low > 4'd3);
  assign g_after = (c1_r == '0 || bin) ? 2'd0 : (c1_r == 2'd3 ? 2'd3 : c1_r + 2'd1);
  assign total   = prefix_r + i_bin_count - 5'(!bin);

  logic [3:0] prefix_y_now;

  assign prefix_y_now = bin_idx_r + 4'(bin);

  // a level is complete: it commits in the next cycle while the next level's prefix is requested
  state_e   after_level_state;
  bin_req_t after_level_req;

  always_comb begin
    after_level_state = need_next[4] ? P_REM_PREFIX : P_REM_DRAIN;
    after_level_req   = need_next[4] ? bypass(BIN_BYPASS_UNARY, 5'd4) : '0;
  end

  // parse
  always_comb begin
    state_nxt       = state_r;
    req_nxt         = req_r;
    cmd_nxt         = cmd_r;
    bank_nxt        = bank_r;
    chroma_nxt      = chroma_r;
    scan_nxt        = scan_r;
    ts_nxt          = ts_r;
    bin_idx_nxt     = bin_idx_r;
    prefix_x_nxt    = prefix_x_r;
    prefix_y_nxt    = prefix_y_r;
    suffix_x_nxt    = suffix_x_r;
    suffix_y_nxt    = suffix_y_r;
    sb_nxt          = sb_r;
    csbf_nxt        = csbf_r;
    n_nxt           = n_r;
    sig_nxt         = sig_r;
    infer_dc_nxt    = infer_dc_r;
    c1_nxt          = c1_r;
    ctx_set_nxt     = ctx_set_r;
    gt1_left_nxt    = gt1_left_r;
    pos_nxt         = pos_r;
    gt1_nxt         = gt1_r;
    g1_found_nxt    = g1_found_r;
    g1_pos_nxt      = g1_pos_r;
    gt2_nxt         = gt2_r;
    hidden_nxt      = hidden_r;
    signs_nxt       = signs_r;
    sign_left_nxt   = sign_left_r;
    need_nxt        = need_r;
    abs_nxt         = abs_r;
    rice_nxt        = rice_r;
    prefix_nxt      = prefix_r;
    suffix_nxt      = suffix_r;
    left_nxt        = left_r;
    commit_nxt      = 1'b0;
    commit_pos_nxt  = commit_pos_r;
    commit_prefix_nxt = commit_prefix_r;
    commit_suffix_nxt = commit_suffix_r;
    commit_sat_nxt  = 1'b0;
    groups_nxt      = groups_r;
    err_seen_nxt    = err_seen_r;
    bins_done_nxt   = bins_done_r;
    err_valid_nxt   = 1'b0;
    err_detail_nxt  = err_detail_r;
    err_class_nxt   = err_class_r;
    err_bit_pos_nxt = err_bit_pos_r;
    bit_pos_nxt     = ack ? i_bin_bit_pos : bit_pos_r;
    o_group_we      = 1'b0;
    o_rec_valid     = 1'b0;
    o_rec           = '0;
    o_done          = 1'b0;

    if (ack) begin
      req_nxt.valid = 1'b0;
    end

    if (commit_r) begin
      abs_nxt[commit_pos_r] = rem_level_sat;
      rice_nxt = rice_commit;
    end

    // the NAL unit ended inside one of this block's reads
    if (ack && i_bin_error && !err_seen_r) begin
      err_seen_nxt    = 1'b1;
      err_valid_nxt   = 1'b1;
      err_class_nxt   = ERR_TRUNCATED;
      err_detail_nxt  = '0;
      err_bit_pos_nxt = i_bin_bit_pos;
    end

    unique case (state_r)
      P_IDLE: begin
        if (i_start) begin
          cmd_nxt    = i_cmd;
          bank_nxt   = i_bank;
          chroma_nxt = i_cmd.comp != COMP_Y;
          scan_nxt   = cmd_scan;
          ts_nxt     = 1'b0;
          groups_nxt = '0;
          err_seen_nxt = 1'b0;
          bins_done_nxt = 1'b0;
          bin_idx_nxt = '0;
          csbf_nxt    = '0;
          c1_nxt      = 2'd1;
          if (i_ts_enabled && !i_cmd.transquant_bypass && start_log2 == 3'd2) begin
            req_nxt   = regular(CTX_IDX_W'(CTX_TRANSFORM_SKIP) + CTX_IDX_W'(start_chroma));
            state_nxt = P_TS;
          end else begin
            req_nxt   = regular(CTX_IDX_W'(CTX_LAST_X_PREFIX) +
                                CTX_IDX_W'(last_ctx_inc(start_log2, start_chroma, 4'd0)));
            state_nxt = P_LAST_X;
          end
        end
      end

      P_TS: begin
        if (ack) begin
          ts_nxt    = bin;
          req_nxt   = regular(CTX_IDX_W'(CTX_LAST_X_PREFIX) + CTX_IDX_W'(last_ctx_inc(log2_size, chroma_r, 4'd0)));
          state_nxt = P_LAST_X;
        end
      end

      P_LAST_X: begin
        if (ack) begin
          if (bin && bin_idx_r + 4'd1 < last_cmax) begin
            bin_idx_nxt = bin_idx_r + 4'd1;
            req_nxt = regular(CTX_IDX_W'(CTX_LAST_X_PREFIX) +
                              CTX_IDX_W'(last_ctx_inc(log2_size, chroma_r, bin_idx_r + 4'd1)));
          end else begin
            prefix_x_nxt = bin_idx_r + 4'(bin);
            bin_idx_nxt  = '0;
            req_nxt      = regular(CTX_IDX_W'(CTX_LAST_Y_PREFIX) + CTX_IDX_W'(last_ctx_inc(log2_size, chroma_r, 4'd0)));
            state_nxt    = P_LAST_Y;
          end
        end
      end

      P_LAST_Y: begin
        if (ack) begin
          if (bin && bin_idx_r + 4'd1 < last_cmax) begin
            bin_idx_nxt = bin_idx_r + 4'd1;
            req_nxt = regular(CTX_IDX_W'(CTX_LAST_Y_PREFIX) +
                              CTX_IDX_W'(last_ctx_inc(log2_size, chroma_r, bin_idx_r + 4'd1)));
          end else begin
            prefix_y_nxt = prefix_y_now;
            suffix_x_nxt = '0;
            suffix_y_nxt = '0;
            if (prefix_x_r > 4'd3) begin
              req_nxt   = bypass(BIN_BYPASS, 5'(prefix_x_r[3:1]) - 5'd1);
              state_nxt = P_SUFFIX_X;
            end else if (prefix_y_now > 4'd3) begin
              req_nxt   = bypass(BIN_BYPASS, 5'(prefix_y_now[3:1]) - 5'd1);
              state_nxt = P_SUFFIX_Y;
            end else begin
              state_nxt = P_LOCATE;
            end
          end
        end
      end

      P_SUFFIX_X: begin
        if (ack) begin
          suffix_x_nxt = i_bin_value[2:0];
          if (prefix_y_r > 4'd3) begin
            req_nxt   = bypass(BIN_BYPASS, 5'(prefix_y_r[3:1]) - 5'd1);
            state_nxt = P_SUFFIX_Y;
          end else begin
            state_nxt = P_LOCATE;
          end
        end
      end

      P_SUFFIX_Y: begin
        if (ack) begin
          suffix_y_nxt = i_bin_value[2:0];
          state_nxt    = P_LOCATE;
        end
      end

      // the last group starts in the same cycle: its flag is inferred and its last position is significant
      P_LOCATE: begin
        if (last_outside && !err_seen_r) begin
          err_seen_nxt    = 1'b1;
          err_valid_nxt   = 1'b1;
          err_class_nxt   = ERR_SYNTAX_RANGE;
          err_detail_nxt  = DETAIL_LAST_POSITION;
          err_bit_pos_nxt = bit_pos_r;
        end
        sb_nxt       = locate_sb;
        sig_nxt      = 16'(1) << locate_pos;
        gt1_nxt      = '0;
        g1_found_nxt = 1'b0;
        gt2_nxt      = 1'b0;
        infer_dc_nxt = 1'b0;
        csbf_nxt[locate_yx] = 1'b1;
        if (locate_pos == '0) begin
          ctx_set_nxt  = chroma_r || locate_sb == '0 ? 2'd0 : 2'd2;
          c1_nxt       = 2'd1;
          pos_nxt      = '0;
          gt1_left_nxt = 4'd1;
          req_nxt      = regular(gt1_ctx(chroma_r || locate_sb == '0 ? 2'd0 : 2'd2, 2'd1));
          state_nxt    = P_GT1;
        end else begin
          n_nxt     = locate_pos - 4'd1;
          req_nxt   = regular(locate_sig_ctx);
          state_nxt = P_SIG;
        end
      end

      P_SB_START: begin
        sig_nxt      = '0;
        gt1_nxt      = '0;
        g1_found_nxt = 1'b0;
        gt2_nxt      = 1'b0;
        infer_dc_nxt = 1'b0;
        if (sb_r != '0) begin
          req_nxt   = regular(csbf_ctx);
          state_nxt = P_CSBF;
        end else begin
          csbf_nxt[group_yx] = 1'b1;
          n_nxt     = 4'd15;
          req_nxt   = regular(sig_ctx_first);
          state_nxt = P_SIG;
        end
      end

      P_CSBF: begin
        if (ack) begin
          csbf_nxt[group_yx] = bin;
          if (bin) begin
            infer_dc_nxt = 1'b1;
            n_nxt        = 4'd15;
            req_nxt      = regular(sig_ctx_first);
            state_nxt    = P_SIG;
          end else if (sb_r == '0) begin
            state_nxt = P_TU_END;
          end else begin
            sb_nxt    = sb_r - 6'd1;
            state_nxt = P_SB_START;
          end
        end
      end

      P_SIG: begin
        if (ack) begin
          sig_nxt[n_r] = bin;
          infer_dc_nxt = infer_dc_r && !bin;
          if (n_r == '0 || (n_r == 4'd1 && infer_dc_r && !bin)) begin
            sig_nxt = bin ? sig_end_one : sig_end_zero;
            if (sig_count_end == '0) begin
              state_nxt = P_GT1_START;
            end else begin
              ctx_set_nxt  = gt1_set_start;
              c1_nxt       = 2'd1;
              pos_nxt      = bin ? sig_high_one : sig_high_zero;
              gt1_left_nxt = sig_count_end > 5'(GT1_MAX) ? 4'(GT1_MAX) : 4'(sig_count_end);
              req_nxt      = regular(gt1_ctx(gt1_set_start, 2'd1));
              state_nxt    = P_GT1;
            end
          end else begin
            n_nxt   = n_r - 4'd1;
            req_nxt = regular(sig_ctx_next);
          end
        end
      end

      P_GT1_START: begin
        if (sig_count == '0) begin
          if (sb_r == '0) begin
            state_nxt = P_TU_END;
          end else begin
            sb_nxt    = sb_r - 6'd1;
            state_nxt = P_SB_START;
          end
        end else begin
          ctx_set_nxt  = ((sb_r == '0 || chroma_r) ? 2'd0 : 2'd2) + 2'(c1_r == '0);
          c1_nxt       = 2'd1;
          pos_nxt      = sig_high;
          gt1_left_nxt = sig_count > 5'(GT1_MAX) ? 4'(GT1_MAX) : 4'(sig_count);
          req_nxt      = regular(gt1_ctx(((sb_r == '0 || chroma_r) ? 2'd0 : 2'd2) + 2'(c1_r == '0), 2'd1));
          state_nxt    = P_GT1;
        end
      end

      P_GT1: begin
        if (ack) begin
          gt1_nxt[pos_r] = bin;
          c1_nxt         = g_after;
          gt1_left_nxt   = gt1_left_r - 4'd1;
          if (bin && !g1_found_r) begin
            g1_found_nxt = 1'b1;
            g1_pos_nxt   = pos_r;
          end
          if (gt1_left_r > 4'd1) begin
            pos_nxt = sig_next;
            req_nxt = regular(gt1_ctx(ctx_set_r, g_after));
          end else if (bin || g1_found_r) begin
            req_nxt   = regular(CTX_IDX_W'(CTX_GREATER2) + CTX_IDX_W'({chroma_r, ctx_set_r}));
            state_nxt = P_GT2;
          end else begin
            hidden_nxt    = hide;
            signs_nxt     = '0;
            sign_left_nxt = sig_count - 5'(hide);
            req_nxt       = bypass(BIN_BYPASS, at_most_four(sig_count - 5'(hide)));
            state_nxt     = P_SIGN;
          end
        end
      end

      // the sign flags follow straight on, one request per four of them
      P_GT2: begin
        if (ack) begin
          gt2_nxt = bin;
          hidden_nxt    = hide;
          signs_nxt     = '0;
          sign_left_nxt = sig_count - 5'(hide);
          req_nxt       = bypass(BIN_BYPASS, at_most_four(sig_count - 5'(hide)));
          state_nxt     = P_SIGN;
        end
      end

      P_SIGN: begin
        if (ack) begin
          signs_nxt     = 16'((signs_r << i_bin_count) | 16'(i_bin_value[3:0]));
          sign_left_nxt = sign_left_r - i_bin_count;
          if (sign_left_r > i_bin_count) begin
            req_nxt = bypass(BIN_BYPASS, at_most_four(sign_left_r - i_bin_count));
          end else begin
            // base levels and the levels that carry coeff_abs_level_remaining are known from registers
            abs_nxt  = rem_base;
            need_nxt = rem_need;
            rice_nxt = '0;
            if (rem_need == '0) begin
              state_nxt = P_GROUP_END;
            end else begin
              pos_nxt    = need_first;
              prefix_nxt = '0;
              req_nxt    = bypass(BIN_BYPASS_UNARY, 5'd4);
              state_nxt  = P_REM_PREFIX;
            end
          end
        end
      end

      P_REM_PREFIX: begin
        if (ack) begin
          prefix_nxt = total;
          suffix_nxt = '0;
          if (!bin && prefix_r == '0) begin
            // a prefix of at most three ones takes exactly cRiceParam suffix bits
            if (short_suffix_len == '0) begin
              commit_nxt        = 1'b1;
              commit_pos_nxt    = pos_r;
              commit_prefix_nxt = total;
              commit_suffix_nxt = '0;
              commit_sat_nxt    = 1'b0;
              pos_nxt           = need_next[3:0];
              prefix_nxt        = '0;
              req_nxt           = after_level_req;
              state_nxt         = after_level_state;
            end else begin
              left_nxt  = short_suffix_len;
              req_nxt   = bypass(BIN_BYPASS, at_most_four(short_suffix_len));
              state_nxt = P_REM_SUFFIX;
            end
          end else if (!bin) begin
            state_nxt = P_REM_SETUP;
          end else if (total >= 5'(PREFIX_MAX)) begin
            // no legal level has this many prefix ones; the level saturates and the parse goes on
            if (!err_seen_r) begin
              err_seen_nxt    = 1'b1;
              err_valid_nxt   = 1'b1;
              err_class_nxt   = ERR_SYNTAX_RANGE;
              err_detail_nxt  = DETAIL_LEVEL_PREFIX;
              err_bit_pos_nxt = i_bin_bit_pos;
            end
            commit_nxt        = 1'b1;
            commit_pos_nxt    = pos_r;
            commit_prefix_nxt = '0;
            commit_suffix_nxt = '0;
            commit_sat_nxt    = 1'b1;
            pos_nxt           = need_next[3:0];
            prefix_nxt        = '0;
            req_nxt           = after_level_req;
            state_nxt         = after_level_state;
          end else begin
            req_nxt = bypass(BIN_BYPASS_UNARY, 5'd4);
          end
        end
      end

      P_REM_SETUP: begin
        left_nxt = rem_suffix_len;
        if (rem_suffix_len == '0) begin
          commit_nxt        = 1'b1;
          commit_pos_nxt    = pos_r;
          commit_prefix_nxt = prefix_r;
          commit_suffix_nxt = '0;
          commit_sat_nxt    = 1'b0;
          pos_nxt           = need_next[3:0];
          prefix_nxt        = '0;
          req_nxt           = after_level_req;
          state_nxt         = after_level_state;
        end else begin
          req_nxt   = bypass(BIN_BYPASS, at_most_four(rem_suffix_len));
          state_nxt = P_REM_SUFFIX;
        end
      end

      P_REM_SUFFIX: begin
        if (ack) begin
          suffix_nxt = SUFFIX_W'((suffix_r << i_bin_count) | SUFFIX_W'(i_bin_value[3:0]));
          left_nxt   = left_r - i_bin_count;
          if (left_r > i_bin_count) begin
            req_nxt = bypass(BIN_BYPASS, at_most_four(left_r - i_bin_count));
          end else begin
            commit_nxt        = 1'b1;
            commit_pos_nxt    = pos_r;
            commit_prefix_nxt = prefix_r;
            commit_suffix_nxt = SUFFIX_W'((suffix_r << i_bin_count) | SUFFIX_W'(i_bin_value[3:0]));
            commit_sat_nxt    = 1'b0;
            pos_nxt           = need_next[3:0];
            prefix_nxt        = '0;
            req_nxt           = after_level_req;
            state_nxt         = after_level_state;
          end
        end
      end

      P_REM_DRAIN: begin
        state_nxt = P_GROUP_END;
      end

      P_GROUP_END: begin
        o_group_we = 1'b1;
        groups_nxt = groups_r + 1'b1;
        if (group_range_error && !err_seen_r) begin
          err_seen_nxt    = 1'b1;
          err_valid_nxt   = 1'b1;
          err_class_nxt   = ERR_SYNTAX_RANGE;
          err_detail_nxt  = DETAIL_LEVEL_RANGE;
          err_bit_pos_nxt = bit_pos_r;
        end
        if (sb_r == '0 && i_space) begin
          o_rec_valid     = 1'b1;
          o_rec.kind      = K_DATA;
          o_rec.beat_kind = TU_HEADER;
          o_rec.payload   = TU_PAYLOAD_W'(header);
          o_done          = 1'b1;
          state_nxt       = P_IDLE;
        end else if (sb_r == '0) begin
          state_nxt = P_TU_END;
        end else begin
          sb_nxt    = sb_r - 6'd1;
          state_nxt = P_SB_START;
        end
      end

      P_TU_END: begin
        if (i_space) begin
          o_rec_valid     = 1'b1;
          o_rec.kind      = K_DATA;
          o_rec.beat_kind = TU_HEADER;
          o_rec.payload   = TU_PAYLOAD_W'(header);
          o_done          = 1'b1;
          state_nxt       = P_IDLE;
        end
      end

      default: begin
        state_nxt = P_IDLE;
      end
    endcase
  end

  // the block's last bin: no state that follows reads the ring
  logic bins_end;

  assign bins_end    = state_nxt == P_TU_END || state_nxt == P_IDLE ||
                       (state_nxt inside {P_GROUP_END, P_REM_DRAIN} && sb_nxt == '0);
  assign o_bins_done = state_r != P_IDLE && !bins_done_r && bins_end;

  assign o_idle        = state_r == P_IDLE;
  assign o_bin_req     = req_r;
  assign o_group_addr  = {bank_r, groups_r[GROUP_IDX_W-1:0]};
  assign o_group       = group;
  assign o_rec_groups  = groups_out;
  assign o_rec_bank    = bank_r;
  assign o_err_valid   = err_valid_r;
  assign o_err_detail  = err_detail_r;
  assign o_err_class   = err_class_r;
  assign o_err_bit_pos = err_bit_pos_r;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= P_IDLE;
      req_r       <= '0;
      commit_r    <= 1'b0;
      err_valid_r <= 1'b0;
      err_seen_r  <= 1'b0;
      bins_done_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      req_r       <= req_nxt;
      commit_r    <= commit_nxt;
      err_valid_r <= err_valid_nxt;
      err_seen_r  <= err_seen_nxt;
      bins_done_r <= bins_done_nxt || o_bins_done;
    end
  end

  // datapath: every field is written before it is read within a block
  always_ff @(posedge i_clk) begin
    cmd_r         <= cmd_nxt;
    bank_r        <= bank_nxt;
    chroma_r      <= chroma_nxt;
    scan_r        <= scan_nxt;
    ts_r          <= ts_nxt;
    bin_idx_r     <= bin_idx_nxt;
    prefix_x_r    <= prefix_x_nxt;
    prefix_y_r    <= prefix_y_nxt;
    suffix_x_r    <= suffix_x_nxt;
    suffix_y_r    <= suffix_y_nxt;
    sb_r          <= sb_nxt;
    csbf_r        <= csbf_nxt;
    n_r           <= n_nxt;
    sig_r         <= sig_nxt;
    infer_dc_r    <= infer_dc_nxt;
    c1_r          <= c1_nxt;
    ctx_set_r     <= ctx_set_nxt;
    gt1_left_r    <= gt1_left_nxt;
    pos_r         <= pos_nxt;
    gt1_r         <= gt1_nxt;
    g1_found_r    <= g1_found_nxt;
    g1_pos_r      <= g1_pos_nxt;
    gt2_r         <= gt2_nxt;
    hidden_r      <= hidden_nxt;
    signs_r       <= signs_nxt;
    sign_left_r   <= sign_left_nxt;
    need_r        <= need_nxt;
    abs_r         <= abs_nxt;
    rice_r        <= rice_nxt;
    prefix_r      <= prefix_nxt;
    suffix_r      <= suffix_nxt;
    left_r        <= left_nxt;
    commit_pos_r  <= commit_pos_nxt;
    commit_prefix_r <= commit_prefix_nxt;
    commit_suffix_r <= commit_suffix_nxt;
    commit_sat_r  <= commit_sat_nxt;
    groups_r      <= groups_nxt;
    err_detail_r  <= err_detail_nxt;
    err_class_r   <= err_class_nxt;
    err_bit_pos_r <= err_bit_pos_nxt;
    bit_pos_r     <= bit_pos_nxt;
  end

`ifndef SYNTHESIS
  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n) (req_r.valid && !i_bin_ack) |=> $stable(req_r);
  endproperty
  assert property (p_request_held);

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == P_IDLE;
  endproperty
  assert property (p_start_when_idle);

  property p_push_with_space;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> i_space;
  endproperty
  assert property (p_push_with_space);

  property p_group_count;
    @(posedge i_clk) disable iff (!i_rst_n) o_group_we |-> groups_r < 7'(MAX_GROUPS);
  endproperty
  assert property (p_group_count);
`endif

endmodule
