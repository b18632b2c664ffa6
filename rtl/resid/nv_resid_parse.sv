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
  // first request of the next block, formed by nv_ctu in the cycle it pushes the header
  input  logic                  i_arm,
  input  bin_req_t              i_arm_req,
  output logic                  o_idle,
  output logic                  o_bins_done,
  output logic                  o_done,
  output logic                  o_ending,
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

  parse_t parse_r;
  parse_t parse_src;
  parse_t parse_base;
  parse_t parse_nxt;
  parse_t next_head;
  parse_t next_flags;
  parse_t next_level;

  // bin response
  logic ack;

  assign ack = parse_r.req.valid && i_bin_ack;

  logic [2:0] log2_size;

  assign log2_size = block_log2(parse_r.cmd.log2_size);

  // last position and the group that holds it
  logic                 last_outside;
  logic [5:0]           locate_sb;
  logic [3:0]           locate_pos;
  logic [5:0]           locate_yx;
  logic [CTX_IDX_W-1:0] locate_sig_ctx;

  nv_resid_last u_last (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_used(parse_r.state == P_LOCATE),
    .i_log2_size(log2_size),
    .i_chroma(parse_r.chroma),
    .i_scan(parse_r.scan),
    .i_prefix_x(parse_r.prefix_x),
    .i_prefix_y(parse_r.prefix_y),
    .i_suffix_x(parse_r.suffix_x),
    .i_suffix_y(parse_r.suffix_y),
    .o_outside(last_outside),
    .o_sb(locate_sb),
    .o_pos(locate_pos),
    .o_yx(locate_yx),
    .o_sig_ctx(locate_sig_ctx)
  );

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
    .i_used(parse_r.state inside {P_SB_START, P_CSBF, P_SIG, P_GT1_START, P_GT1, P_GT2, P_SIGN, P_GROUP_END}),
    .i_log2_size(log2_size),
    .i_chroma(parse_r.chroma),
    .i_scan(parse_r.scan),
    .i_sb(parse_r.sb),
    .i_csbf(parse_r.csbf),
    .i_sig(parse_r.sig),
    .i_n(parse_r.n),
    .i_infer_dc(parse_r.infer_dc),
    .i_pos(parse_r.pos),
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

  // levels, Rice parameter and the signed group
  logic [15:0]               rem_need;
  logic [15:0][LEVEL_W-1:0]  rem_base;
  logic [LEVEL_W-1:0]        rem_level_sat;
  logic [2:0]                rice_commit;
  logic [2:0]                rice_cur;
  logic [4:0]                rem_suffix_len;
  group_t                    group;
  logic                      group_range_error;

  nv_resid_level #(
    .SUFFIX_W(REM_SUFFIX_W)
  ) u_level (
    .i_scan(parse_r.scan),
    .i_group_x(group_yx[2:0]),
    .i_group_y(group_yx[5:3]),
    .i_sig(parse_r.sig),
    .i_gt1(parse_r.gt1),
    .i_g1_found(parse_r.g1_found),
    .i_g1_pos(parse_r.g1_pos),
    .i_gt2(parse_r.gt2),
    .i_hidden(parse_r.hidden),
    .i_signs(parse_r.signs),
    .i_abs(parse_r.abs),
    .i_commit(parse_r.commit),
    .i_commit_pos(parse_r.commit_pos),
    .i_commit_prefix(parse_r.commit_prefix),
    .i_commit_suffix(parse_r.commit_suffix),
    .i_commit_sat(parse_r.commit_sat),
    .i_rice(parse_r.rice),
    .i_prefix(parse_r.prefix),
    .o_rem_need(rem_need),
    .o_rem_base(rem_base),
    .o_level(rem_level_sat),
    .o_rice_commit(rice_commit),
    .o_rice_cur(rice_cur),
    .o_suffix_len(rem_suffix_len),
    .o_group(group),
    .o_range_error(group_range_error)
  );

  // the first level of a group outside -32768..32767 is reported at its own last bin: the bit position is taken
  // when the level commits, with the sign it will get, and the group end raises the error
  logic                range_found_r;
  logic [BITPOS_W-1:0] range_pos_r;
  logic                commit_negative;
  logic                commit_outside;

  always_comb begin
    logic [15:0] above;
    logic [4:0]  coded;
    logic [4:0]  order;
    logic        parity;
    above  = parse_r.sig & ~((16'd2 << parse_r.commit_pos) - 16'd1);
    coded  = count_ones(parse_r.sig) - 5'(parse_r.hidden);
    order  = count_ones(above);
    parity = rem_level_sat[0];
    for (int p = 0; p < 16; p++) begin
      if (4'(p) != parse_r.commit_pos) begin
        parity = parity ^ (parse_r.sig[p] & parse_r.abs[p][0]);
      end
    end
    if (parse_r.hidden && parse_r.commit_pos == lowest_index(parse_r.sig)) begin
      commit_negative = parity;
    end else begin
      commit_negative = parse_r.signs[4'(coded - order - 5'd1)];
    end
    commit_outside = rem_level_sat > LEVEL_W'(32768) || (rem_level_sat == LEVEL_W'(32768) && !commit_negative);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || parse_r.state inside {P_IDLE, P_GROUP_END}) begin
      range_found_r <= 1'b0;
    end else if (parse_r.commit && commit_outside && !range_found_r) begin
      range_found_r <= 1'b1;
    end
    if (parse_r.commit && commit_outside && !range_found_r) begin
      range_pos_r <= parse_r.bit_pos;
    end
  end

  // an armed block starts and takes its first bin in one cycle: the request has been presented since the edge
  // that armed it, and the command arrives with it
  logic armed_start;

  assign armed_start = i_start && parse_r.state == P_IDLE && parse_r.req.valid;

  always_comb begin
    parse_src = parse_r;
    if (armed_start) begin
      parse_src     = block_start(parse_r, i_cmd, i_bank, i_ts_enabled);
      parse_src.req = parse_r.req;
    end
  end

  // updates of every state: request taken, level committed, truncation seen
  always_comb begin
    parse_base            = parse_src;
    parse_base.commit     = 1'b0;
    parse_base.commit_sat = 1'b0;
    parse_base.err_valid  = 1'b0;
    parse_base.bit_pos    = ack ? i_bin_bit_pos : parse_src.bit_pos;

    if (ack) begin
      parse_base.req.valid = 1'b0;
    end

    if (parse_r.commit) begin
      parse_base.abs[parse_r.commit_pos] = rem_level_sat;
      parse_base.rice = rice_commit;
    end

    // the NAL unit ended inside one of this block's reads
    if (ack && i_bin_error && !parse_src.err_seen) begin
      parse_base.err_seen    = 1'b1;
      parse_base.err_valid   = 1'b1;
      parse_base.err_class   = ERR_TRUNCATED;
      parse_base.err_detail  = '0;
      parse_base.err_bit_pos = i_bin_bit_pos;
    end
  end

  // transform_skip_flag and the last position
  nv_resid_step_head u_head (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_err_seen(parse_src.err_seen),
    .i_bit_pos(parse_src.bit_pos),
    .i_base(parse_base),
    .i_start(i_start),
    .i_cmd(i_cmd),
    .i_bank(i_bank),
    .i_ts_enabled(i_ts_enabled),
    .i_ack(ack),
    .i_bin_value(i_bin_value),
    .i_last_outside(last_outside),
    .i_locate_sb(locate_sb),
    .i_locate_pos(locate_pos),
    .i_locate_yx(locate_yx),
    .i_locate_sig_ctx(locate_sig_ctx),
    .o_state(next_head)
  );

  // sub-block flags, signs, the group store and the record
  logic                 flags_group_we;
  logic                 flags_rec_valid;
  tu_rec_t              flags_rec;
  logic                 flags_done;

  nv_resid_step_flags u_flags (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_err_seen(parse_r.err_seen),
    .i_base(parse_base),
    .i_sdh_enabled(i_sdh_enabled),
    .i_start(i_start),
    .i_cmd(i_cmd),
    .i_bank(i_bank),
    .i_ts_enabled(i_ts_enabled),
    .i_ack(ack),
    .i_bin_value(i_bin_value),
    .i_bin_count(i_bin_count),
    .i_space(i_space),
    .i_group_yx(group_yx),
    .i_csbf_ctx(csbf_ctx),
    .i_sig_ctx_first(sig_ctx_first),
    .i_sig_ctx_next(sig_ctx_next),
    .i_sig_high(sig_high),
    .i_sig_low(sig_low),
    .i_sig_count(sig_count),
    .i_sig_next(sig_next),
    .i_sig_end_zero(sig_end_zero),
    .i_sig_end_one(sig_end_one),
    .i_sig_high_zero(sig_high_zero),
    .i_sig_high_one(sig_high_one),
    .i_sig_count_zero(sig_count_zero),
    .i_sig_count_one(sig_count_one),
    .i_rem_need(rem_need),
    .i_rem_base(rem_base),
    .i_group_range_error(group_range_error),
    .i_range_bit_pos(range_pos_r),
    .o_state(next_flags),
    .o_group_we(flags_group_we),
    .o_rec_valid(flags_rec_valid),
    .o_rec(flags_rec),
    .o_rec_groups(o_rec_groups),
    .o_done(flags_done)
  );

  // coeff_abs_level_remaining
  nv_resid_step_level u_rem (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_err_seen(parse_r.err_seen),
    .i_base(parse_base),
    .i_ack(ack),
    .i_bin_value(i_bin_value),
    .i_bin_count(i_bin_count),
    .i_bin_bit_pos(i_bin_bit_pos),
    .i_rice_cur(rice_cur),
    .i_suffix_len(rem_suffix_len),
    .o_state(next_level)
  );

  // the step of the current state
  logic in_head;
  logic in_flags;
  logic in_level;

  assign in_head  = parse_r.state inside {P_IDLE, P_TS, P_LAST_X, P_LAST_Y, P_SUFFIX_X, P_SUFFIX_Y, P_LOCATE};
  assign in_flags = parse_r.state inside {P_SB_START, P_CSBF, P_SIG, P_GT1_START, P_GT1, P_GT2, P_SIGN, P_GROUP_END,
                                          P_TU_END};
  assign in_level = parse_r.state inside {P_REM_PREFIX, P_REM_SETUP, P_REM_SUFFIX, P_REM_DRAIN};

  always_comb begin
    if (in_head) begin
      parse_nxt = next_head;
    end else if (in_flags) begin
      parse_nxt = next_flags;
    end else if (in_level) begin
      parse_nxt = next_level;
    end else begin
      parse_nxt       = parse_base;
      parse_nxt.state = P_IDLE;
    end
  end

  assign o_group_we  = in_flags && flags_group_we;
  assign o_rec_valid = in_flags && flags_rec_valid;
  assign o_rec       = flags_rec;
  assign o_done      = in_flags && flags_done;

  // the header goes out in this cycle, from registers only, so a start can depend on it
  assign o_ending    = ((parse_r.state == P_GROUP_END && parse_r.sb == '0) || parse_r.state == P_TU_END) && i_space;

  // the block's last bin: no state that follows reads the ring
  logic bins_end;

  assign bins_end    = parse_nxt.state == P_TU_END || parse_nxt.state == P_IDLE ||
                       (parse_nxt.state inside {P_GROUP_END, P_REM_DRAIN} && parse_nxt.sb == '0);
  assign o_bins_done = parse_r.state != P_IDLE && !parse_r.bins_done && bins_end;

  assign o_idle        = parse_r.state == P_IDLE;
  assign o_bin_req     = parse_r.req;
  assign o_group_addr  = {parse_r.bank, parse_r.groups[GROUP_IDX_W-1:0]};
  assign o_group       = group;
  assign o_rec_bank    = parse_r.bank;
  assign o_err_valid   = parse_r.err_valid;
  assign o_err_detail  = parse_r.err_detail;
  assign o_err_class   = parse_r.err_class;
  assign o_err_bit_pos = parse_r.err_bit_pos;

  // control fields are reset, the datapath fields are written before they are read within a block
  always_ff @(posedge i_clk) begin
    parse_r           <= parse_nxt;
    parse_r.bins_done <= parse_nxt.bins_done || o_bins_done;
    if (i_arm) begin
      parse_r.req <= i_arm_req;
    end
    if (!i_rst_n) begin
      parse_r.state     <= P_IDLE;
      parse_r.req       <= '0;
      parse_r.commit    <= 1'b0;
      parse_r.err_valid <= 1'b0;
      parse_r.err_seen  <= 1'b0;
      parse_r.bins_done <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n) (parse_r.req.valid && !i_bin_ack) |=> $stable(parse_r.req);
  endproperty
  assert property (p_request_held);

  // nv_ctu forms the first request with the same rule as the block start
  property p_armed_request;
    @(posedge i_clk) disable iff (!i_rst_n)
      armed_start |-> parse_r.req == block_start(parse_r, i_cmd, i_bank, i_ts_enabled).req;
  endproperty
  assert property (p_armed_request);

  property p_armed_started;
    @(posedge i_clk) disable iff (!i_rst_n) (parse_r.state == P_IDLE && parse_r.req.valid) |-> i_start;
  endproperty
  assert property (p_armed_started);

  property p_arm_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_arm |-> ((parse_r.state == P_IDLE || o_ending) && !parse_r.req.valid && !i_start);
  endproperty
  assert property (p_arm_when_idle);

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (parse_r.state == P_IDLE || o_ending);
  endproperty
  assert property (p_start_when_idle);

  property p_push_with_space;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> i_space;
  endproperty
  assert property (p_push_with_space);

  property p_group_count;
    @(posedge i_clk) disable iff (!i_rst_n) o_group_we |-> parse_r.groups < 7'(MAX_GROUPS);
  endproperty
  assert property (p_group_count);

  property p_ending;
    @(posedge i_clk) disable iff (!i_rst_n) o_ending == o_done;
  endproperty
  assert property (p_ending);

  // the group's range error and the level that was taken for it agree
  property p_range_level_found;
    @(posedge i_clk) disable iff (!i_rst_n)
      (parse_r.state == P_GROUP_END && group_range_error) |-> range_found_r;
  endproperty
  assert property (p_range_level_found);

  property p_one_step;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot({in_head, in_flags, in_level});
  endproperty
  assert property (p_one_step);
`endif

endmodule
